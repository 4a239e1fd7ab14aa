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
parser.add_argument("--expect-wrong", action="store_true",
                    help="a planted fault: pass only when some command has wrong coefficients outside the band")
parser.add_argument("results", nargs="+")
args = parser.parse_args()

BUILD_NAMES = {"w64_exact": "W64", "w32_exact": "W32"}

passed = failed = 0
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


print(f"{'build':<10} {'set':<5} {'Q+P':>6} {'command':<8} {'coefficients':>12} {'inside':>6} {'off by 1':>8} "
      f"{'wrong':>5} {'cycles':>11} {'cycles/s':>9} {'load at start':>14}  result, target")
for row in rows:
    print(f"{row['build']:<10} 2^{row['set']:<3} {row['q']:>3}+{row['p']:<2} {row['command']:<8} "
          f"{row['coefficients']:>12,} {row['inside']:>6} {row['off_by_one']:>8} {row['wrong']:>5} "
          f"{number(row['cycles']):>11} {number(rate(row)):>9} {row['load'] or '-':>14}  "
          + ("pass" if not row["failure"] else f"FAIL ({row['failure']})") + f", make {row['target']}")
for line in notes:
    print(line)
if args.expect_wrong:
    wrong = sum(row["wrong"] for row in rows)
    print(f"{wrong} coefficients wrong outside the guard band in all, the fault "
          + ("was found" if wrong else "was not found"))
    passed, failed = (1, 0) if wrong and not notes else (0, 1)
print(f"{passed} passed, {failed} failed")

if args.rst:
    lines = []
    for row in rows:
        state = "pass" if not row["failure"] else f"fail, {row['failure']}"
        lines += [f"   * - {BUILD_NAMES.get(row['build'], row['build'])}, 2^{row['set']}, {row['q']} + {row['p']}",
                  f"     - {row['command']}",
                  f"     - {row['coefficients']:,}",
                  f"     - {row['wrong']}",
                  f"     - {row['off_by_one']} of {row['inside']}",
                  f"     - {number(row['cycles'])}",
                  f"     - {number(rate(row))} (load {row['load'] or '-'})",
                  f"     - {state}",
                  f"     - ``make {row['target']}``"]
    Path(args.rst).write_text("\n".join(lines) + "\n")
