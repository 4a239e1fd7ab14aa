#!/usr/bin/env python3
# =============================================================================
# cov_report.py : line, branch and cover-point figures from merged coverage
# =============================================================================
"""Report line and branch coverage of rtl/ per unit, and the cover points of the plan.

Reads one merged coverage.dat and the cover_points.json files that the cocotb
runs wrote, applies the exclusions and prints a table per part, ending with an
"N passed, N failed" line that counts one check per unit row and per cover point.
"""

import argparse
import fnmatch
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import rp_cover  # noqa: E402

TARGET = 90.0

# file name prefix to unit, first match wins
UNITS = [
    ("rp_cmd", "rp_cmd"),
    ("rp_csr", "rp_csr"),
    ("rp_dma", "rp_dma"),
    ("rp_spad", "rp_spad"),
    ("rp_ecc", "rp_spad"),
    ("rp_lane", "rp_lane"),
    ("rp_mont", "rp_lane"),
    ("rp_ntt", "rp_ntt"),
    ("rp_twf", "rp_twf"),
    ("rp_ew", "rp_ew"),
    ("rp_bconv", "rp_bconv"),
    ("rp_scale", "rp_scale"),
    ("rp_auto", "rp_auto"),
    ("rp_prng", "rp_prng"),
    ("rp_link", "rp_link"),
    ("rp_", "top/pkg"),
]
UNIT_ORDER = list(dict.fromkeys(unit for _, unit in UNITS))

# bound cover properties of dv/tb/rp_cov_bind.sv
BOUND_POINTS = {"fifo_full": "full", "queue_full": "full", "credits_zero": "credits 0",
                "credits_window": "credits w"}

# Testbenches that carry the bound points besides the top level: the block instance each holds,
# under which its hierarchy matches the top level's, and the runs named in the report.
BOUND_UNITS = {"tb_cmd": ("u_cmd", "rp_cmd unit runs (cov-test-cmd)"),
               "tb_dma": ("u_dma", "rp_dma unit runs (cov-test-dma)"),
               "tb_link": ("u_link", "rp_link unit runs (cov-test-link-<build>-t3)")}
TOP_RUNS = "top-level coverage runs"


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Coverage points of a Verilator coverage.dat: a dictionary of fields and a count."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in Path(path).read_text(errors="replace").splitlines():
        if not raw.startswith("C "):
            continue
        match = pattern.match(raw)
        if not match:
            raise ValueError(f"unparsed line in {path}: {raw[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def unit_of(name):
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return None


def expand_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

class Exclusions:
    """Lines 'rtl/FILE:LINES KIND reason' and 'point:PATTERN reason'; KIND is line, branch or all."""

    def __init__(self, path):
        self.ranges = []
        self.points = []
        self.used = set()
        if not path:
            return
        for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if words[0].startswith("point:"):
                reason = line.split(None, 1)[1] if len(words) > 1 else ""
                if not reason:
                    raise ValueError(f"{path}:{number}: exclusion without a reason")
                self.points.append((words[0][len("point:"):], reason, number))
                continue
            if len(words) < 3 or words[1] not in ("line", "branch", "all") or ":" not in words[0]:
                raise ValueError(f"{path}:{number}: expected 'rtl/FILE:LINES KIND reason'")
            name, _, spans = words[0].partition(":")
            self.ranges.append((Path(name).name, expand_lines(spans, 0), words[1], words[2], number))

    def covers(self, file_name, lines, kind):
        for name, excluded, which, _, number in self.ranges:
            if name == file_name and which in ("all", kind) and lines and lines <= excluded:
                self.used.add(number)
                return True
        return False

    def point(self, name):
        for pattern, reason, number in self.points:
            if fnmatch.fnmatchcase(name, pattern):
                self.used.add(number)
                return reason
        return None


# -----------------------------------------------------------------------------
# Line and branch figures
# -----------------------------------------------------------------------------

def code_coverage(points, exclusions):
    lines = defaultdict(lambda: defaultdict(bool))     # unit -> (file, line) -> hit
    branches = defaultdict(lambda: defaultdict(bool))  # unit -> (file, line, column, kind) -> hit
    excluded = defaultdict(int)
    user = defaultdict(bool)
    for fields, count in points:
        path = Path(fields.get("f", ""))
        kind = fields.get("t", "")
        page = fields.get("page", "")
        if page.startswith("v_user"):
            user[(fields.get("h", ""), fields.get("o", ""), path.name)] |= count > 0
            continue
        if path.parent.name != "rtl" or path.parent.parent != ROOT:
            continue
        unit = unit_of(path.name)
        if unit is None:
            continue
        first = int(fields.get("l", "0"))
        if kind == "line":
            span = expand_lines(fields.get("S"), first)
            if exclusions.covers(path.name, span, "line"):
                excluded[unit] += len(span)
                continue
            for number in span:
                lines[unit][(path.name, number)] |= count > 0
        elif kind == "branch":
            if exclusions.covers(path.name, {first}, "branch"):
                excluded[unit] += 1
                continue
            key = (path.name, first, fields.get("n", ""), fields.get("o", ""))
            branches[unit][key] |= count > 0
    return lines, branches, excluded, user


class KnownMisses:
    """Lines 'unit:NAME reason' and 'point:PATTERN reason' of targets known to be missed.

    A known miss is reported with its reason and counted neither as passed nor as failed, as a
    known failure of dv/known_failures.txt is; every other miss fails.
    """

    def __init__(self, path):
        self.units = {}
        self.points = []
        if not path or not Path(path).exists():
            return
        for line in Path(path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            target, _, reason = line.partition(" ")
            kind, _, name = target.partition(":")
            if kind == "unit":
                self.units[name] = reason.strip()
            elif kind == "point":
                self.points.append((name, reason.strip()))
            else:
                raise ValueError(f"{path}: cannot read '{line}'")

    def unit(self, name):
        return self.units.get(name)

    def point(self, name):
        for pattern, reason in self.points:
            if fnmatch.fnmatchcase(name, pattern):
                return reason
        return None


KNOWN = KnownMisses(None)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def code_table(lines, branches, excluded):
    rows, passed, failed = [], 0, 0
    total = [0, 0, 0, 0]
    header = f"{'Unit':<10} {'Lines':>15} {'Line %':>7} {'Branches':>15} {'Branch %':>8} {'Excl.':>6}  Result"
    rows.append(header)
    rows.append("-" * len(header))
    for unit in UNIT_ORDER:
        line_hit = sum(lines[unit].values())
        line_all = len(lines[unit])
        branch_hit = sum(branches[unit].values())
        branch_all = len(branches[unit])
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        if line_all + branch_all == 0:
            rows.append(f"{unit:<10} {'no data':>15} {'':>7} {'':>15} {'':>8} {'':>6}  FAIL (not measured)")
            failed += 1
            continue
        good = percent(line_hit, line_all) >= TARGET and percent(branch_hit, branch_all) >= TARGET
        result, passed, failed = judge(unit, good, passed, failed)
        rows.append(f"{unit:<10} {f'{line_hit}/{line_all}':>15} {percent(line_hit, line_all):>6.1f}% "
                    f"{f'{branch_hit}/{branch_all}':>15} {percent(branch_hit, branch_all):>7.1f}% "
                    f"{excluded[unit]:>6}  {result}")
    good = percent(total[0], total[1]) >= TARGET and percent(total[2], total[3]) >= TARGET
    result, passed, failed = judge("total", good, passed, failed)
    rows.append("-" * len(header))
    rows.append(f"{'total':<10} {f'{total[0]}/{total[1]}':>15} {percent(total[0], total[1]):>6.1f}% "
                f"{f'{total[2]}/{total[3]}':>15} {percent(total[2], total[3]):>7.1f}% "
                f"{sum(excluded.values()):>6}  {result}")
    return rows, passed, failed


def judge(unit, good, passed, failed):
    """Result text and counts of one unit row; a known miss counts neither way."""
    if good:
        return "pass", passed + 1, failed
    reason = KNOWN.unit(unit)
    if reason:
        return f"MISS (known: {reason})", passed, failed
    return "MISS", passed, failed + 1


def missed_lines(lines, branches, limit):
    out = []
    for unit in UNIT_ORDER:
        for kind, table in (("line", lines[unit]), ("branch", branches[unit])):
            misses = sorted(key for key, hit in table.items() if not hit)
            for key in misses[:limit]:
                out.append(f"{unit:<10} {kind:<7} {key[0]}:{key[1]}" + (f" {key[3]}" if kind == "branch" else ""))
            if len(misses) > limit:
                out.append(f"{unit:<10} {kind:<7} ... {len(misses) - limit} more")
    return out


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------

def plan_points(files, user, exclusions):
    hits = defaultdict(list)
    for path in files:
        data = json.loads(Path(path).read_text())
        for point in data["hits"]:
            hits[point].append(data["run"])
    rows, passed, failed = [], 0, 0
    for point in rp_cover.all_points():
        runs = sorted(set(hits.get(point, [])))
        reason = exclusions.point(point)
        if runs:
            passed += 1
            shown = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
            rows.append(f"{point:<48} hit    {shown}")
        elif reason:
            rows.append(f"{point:<48} waived {reason}")
        elif KNOWN.point(point):
            rows.append(f"{point:<48} UNHIT (known: {KNOWN.point(point)})")
        else:
            failed += 1
            rows.append(f"{point:<48} UNHIT")

    # bound points, one per instance of the top level, hit there or in a unit testbench
    top_points = set()
    sources = defaultdict(set)
    for (hier, name, _), hit in user.items():
        where = bound_point(hier, name)
        if where is None:
            continue
        point, runs = where
        if runs == TOP_RUNS:
            top_points.add(point)
        if hit:
            sources[point].add(runs)
    for point in sorted(top_points):
        hit = sorted(sources[point], key=lambda runs: runs != TOP_RUNS)
        reason = exclusions.point(point)
        if hit:
            passed += 1
            rows.append(f"{point:<48} hit    {', '.join(hit)}")
        elif reason:
            rows.append(f"{point:<48} waived {reason}")
        elif KNOWN.point(point):
            rows.append(f"{point:<48} UNHIT (known: {KNOWN.point(point)})")
        else:
            failed += 1
            rows.append(f"{point:<48} UNHIT")
    return rows, passed, failed


def bound_point(hier, name):
    """Plan name of a bound point and the runs it comes from, or None outside the design."""
    parts = [part for part in hier.split(".") if not part.startswith("u_cov_") and part != name]
    if "u_top" in parts:
        path, runs = parts[parts.index("u_top") + 1:], TOP_RUNS
    else:
        unit = next((BOUND_UNITS[part] for part in parts if part in BOUND_UNITS), None)
        if unit is None or unit[0] not in parts:
            return None
        path, runs = parts[parts.index(unit[0]):], unit[1]
    if not path:
        return None
    return f"instance/{'.'.join(path)}/{BOUND_POINTS.get(name, name)}", runs


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--coverage", required=True, help="merged coverage.dat")
    ap.add_argument("--points", nargs="*", default=[], help="cover_points.json files of the runs")
    ap.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    ap.add_argument("--known", default=str(ROOT / "dv" / "coverage" / "known_misses.txt"),
                    help="targets known to be missed, reported without failing")
    ap.add_argument("--missed", type=int, default=12, help="missed lines listed per unit and kind")
    ap.add_argument("--part", choices=["code", "points", "both"], default="both")
    args = ap.parse_args()

    if not Path(args.coverage).exists():
        print(f"cov_report: no coverage data in {args.coverage}")
        print("0 passed, 1 failed")
        return 1
    try:
        exclusions = Exclusions(args.exclusions)
        global KNOWN
        KNOWN = KnownMisses(args.known)
        points = read_points(args.coverage)
    except (OSError, ValueError) as error:
        print(f"cov_report: {error}")
        print("0 passed, 1 failed")
        return 1
    lines, branches, excluded, user = code_coverage(points, exclusions)

    passed = failed = 0
    if args.part in ("code", "both"):
        rows, good, bad = code_table(lines, branches, excluded)
        print(f"Line and branch coverage of rtl/ (target {TARGET:.0f}% per unit and in total)")
        print("\n".join(rows))
        print("\nMissed lines and branches (first of each unit)")
        print("\n".join(missed_lines(lines, branches, args.missed)) or "none")
        passed, failed = passed + good, failed + bad
    if args.part in ("points", "both"):
        if not args.points:
            print("cov_report: no cover_points.json from any run")
            failed += 1
        rows, good, bad = plan_points(args.points, user, exclusions)
        print("\nCover points")
        print("\n".join(rows))
        passed, failed = passed + good, failed + bad
    unused = [entry for entry in exclusions.ranges if entry[4] not in exclusions.used]
    for name, _, _, reason, number in unused:
        print(f"cov_report: exclusion on line {number} ({name}) matched nothing")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
