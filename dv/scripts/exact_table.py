#!/usr/bin/env python3
# =============================================================================
# exact_table.py : summary table of the file-driven exactness count
# =============================================================================
import argparse
import json
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--coefficients", type=int, required=True)
parser.add_argument("--rst", help="also write the rows as an RST list-table to this file")
parser.add_argument("--rst-int", help="also write the rows of the int commands as an RST list-table to this file")
parser.add_argument("--expect-wrong", action="store_true",
                    help="a planted fault: pass only when some command has wrong coefficients outside the band")
parser.add_argument("results", nargs="+")
args = parser.parse_args()

BUILD_NAMES = {"w64_exact": "W64", "w32_exact": "W32"}
INT_KINDS   = ("modup_int", "tqscale_int")

passed = failed = skipped = 0
rows = []
notes = []
for name in args.results:
    path = Path(name)
    if not path.exists():
        notes.append(f"{path.stem}: no result file, the set did not run or its check did not finish: FAIL")
        failed += 1
        continue
    data = json.loads(path.read_text())
    if not data.get("rows"):
        notes.append(f"{path.stem}: no command in the result file: FAIL")
        failed += 1
    for row in data["rows"]:
        if row.get("not_run") and not row["failure"]:
            skipped += 1
            rows.append(row)
            continue
        good = not row["failure"] and row["coefficients"] >= args.coefficients
        if not row["failure"] and not good:
            row["failure"] = f"fewer than {args.coefficients} coefficients"
        passed += good
        failed += not good
        rows.append(row)


def rate(row):
    return row.get("rate")


def number(value):
    return "-" if value is None else f"{value:,}"


def result(row):
    if row["failure"]:
        return f"FAIL ({row['failure']})"
    return f"not run ({row['not_run']})" if row.get("not_run") else "pass"


def command_name(row):
    if row.get("drop", 1) > 1:
        return f"{row['command']}, d = {row['drop']}"
    return row["command"]


def spread(row):
    """How far the int result sits from the HPS one: c' = x_c +- Q_l counts, or the counts of u."""
    if row["command"] == "modup_int":
        return (f"x_c + Q_l {row.get('plus_q', 0)} ({row.get('shifted_directed', 0)} directed), "
                f"x_c - Q_l {row.get('minus_q', 0)}")
    counts = {int(u): count for u, count in row.get("u", {}).items() if u != "other"}
    other = row.get("u", {}).get("other", 0)
    total = sum(counts.values())
    if not total:
        return "no u counted"
    tail = f", {other} far from floor(t X / Q)" if other else ""
    if len(counts) <= 4:
        return "u = " + ", ".join(f"{u}: {100 * count / total:.1f}%" for u, count in sorted(counts.items())) + tail
    mean = sum(u * count for u, count in counts.items()) / total
    seen, low, high = 0, None, None
    for u in sorted(counts):
        seen += counts[u]
        if low is None and seen > 0.025 * total:
            low = u
        if high is None and seen >= 0.975 * total:
            high = u
    return f"u from {min(counts)} to {max(counts)}, mean {mean:.2f}, 95% in {low} to {high}" + tail


hps_rows = [row for row in rows if row["command"] not in INT_KINDS]
int_rows = [row for row in rows if row["command"] in INT_KINDS]

print(f"{'build':<10} {'set':<5} {'Q+P':>6} {'command':<17} {'coefficients':>12} {'inside':>6} {'off by 1':>8} "
      f"{'wrong':>5} {'cycles':>11} {'cycles/s':>9} {'load at start':>14}  result, target")
for row in hps_rows:
    print(f"{row['build']:<10} 2^{row['set']:<3} {row['q']:>3}+{row['p']:<2} {command_name(row):<17} "
          f"{row['coefficients']:>12,} {row['inside']:>6} {row['off_by_one']:>8} {row['wrong']:>5} "
          f"{number(row['cycles']):>11} {number(rate(row)):>9} {row['load'] or '-':>14}  "
          + result(row) + f", make {row['target']}")
if int_rows:
    print()
    print(f"{'build':<10} {'set':<5} {'Q+A':>6} {'command':<11} {'e':>2} {'coefficients':>12} {'formula':>7} "
          f"{'bound':>5} {'cycles':>11} {'cycles/s':>9}  result, target; c' off x_c or u of tqscale int")
    for row in int_rows:
        print(f"{row['build']:<10} 2^{row['set']:<3} {row['q']:>3}+{row['p']:<2} {row['command']:<11} "
              f"{row.get('lift_e') or '-':>2} {row['coefficients']:>12,} {row['wrong']:>7} {row.get('bound', 0):>5} "
              f"{number(row['cycles']):>11} {number(rate(row)):>9}  "
              + ("pass" if not row["failure"] else f"FAIL ({row['failure']})") + f", make {row['target']}; "
              + spread(row))
for line in notes:
    print(line)
if args.expect_wrong:
    wrong = sum(row["wrong"] for row in rows)
    print(f"{wrong} coefficients wrong outside the guard band in all, the fault "
          + ("was found" if wrong else "was not found"))
    passed, failed = (1, 0) if wrong and not notes else (0, 1)
print(f"{passed} passed, {failed} failed" + (f", {skipped} not run" if skipped else ""))

if args.rst:
    lines = []
    for row in hps_rows:
        state = (f"fail, {row['failure']}" if row["failure"] else
                 f"not run, {row['not_run']}" if row.get("not_run") else "pass")
        skipped_row = row.get("not_run") and not row["failure"]
        lines += [f"   * - {BUILD_NAMES.get(row['build'], row['build'])}, 2^{row['set']}, {row['q']} + {row['p']}",
                  f"     - {command_name(row)}",
                  "     - -" if skipped_row else f"     - {row['coefficients']:,}",
                  "     - -" if skipped_row else f"     - {row['wrong']}",
                  "     - -" if skipped_row else f"     - {row['off_by_one']} of {row['inside']}",
                  f"     - {number(row['cycles'])}",
                  "     - -" if skipped_row else f"     - {number(rate(row))} (load {row['load'] or '-'})",
                  f"     - {state}",
                  f"     - ``make {row['target']}``"]
    Path(args.rst).write_text("\n".join(lines) + "\n")

if args.rst_int:
    lines = []
    for row in int_rows:
        state = "pass" if not row["failure"] else f"fail, {row['failure']}"
        lines += [f"   * - {BUILD_NAMES.get(row['build'], row['build'])}, 2^{row['set']}, {row['q']} + {row['p']}",
                  f"     - {row['command'].replace('_', ' ')}" + (f", e = {row['lift_e']}" if row.get("lift_e") else ""),
                  f"     - {row['coefficients']:,}",
                  f"     - {row['wrong']}",
                  f"     - {row.get('bound', 0)}",
                  f"     - {spread(row)}",
                  f"     - {number(row['cycles'])}",
                  f"     - {row['seconds']} s" if row.get("seconds") is not None else "     - -",
                  f"     - {state}",
                  f"     - ``make {row['target']}``"]
    Path(args.rst_int).write_text("\n".join(lines) + "\n")
