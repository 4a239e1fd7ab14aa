#!/usr/bin/env python3
# =============================================================================
# exact_summary.py : summary table of the exactness runs
# =============================================================================
import argparse
import json
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--coefficients", type=int, required=True)
parser.add_argument("--known", help="known-failures list; a listed test_exact.test_exactness fails as known")
parser.add_argument("results", nargs="+")
args = parser.parse_args()

known = ""
if args.known and Path(args.known).exists():
    for line in Path(args.known).read_text().splitlines():
        if line.startswith("test_exact.test_exactness"):
            known = line.partition(" ")[2].strip()

passed = failed = known_failed = not_run = 0


def tally(good, why=""):
    global passed, failed, known_failed
    if good:
        passed += 1
    elif known:
        known_failed += 1
    else:
        failed += 1
    return "pass" if good else ("known failure" if known else "FAIL") + (f" ({why})" if why else "")


# Runs of one set with other seeds (result files named after the set with a suffix) add their
# counts to its rows; each run's own stop or failure is still counted on its own line.
totals = {}
notes = []
for name in args.results:
    path = Path(name)
    if not path.exists():
        notes.append(f"{path.stem:<36} no result file, the run did not finish: {tally(False)}")
        continue
    data = json.loads(path.read_text())
    for row in data["rows"]:
        key = (row["build"], row["set"], row["command"])
        total = totals.setdefault(key, dict(row, coefficients=0, inside=0, wrong=0, off_by_one=0, runs=0))
        for field in ("coefficients", "inside", "wrong"):
            total[field] += row[field]
        # the older top-level results count the band as a whole, without the off-by-ones
        if "off_by_one" in row and total["off_by_one"] is not None:
            total["off_by_one"] += row["off_by_one"]
        else:
            total["off_by_one"] = None
        total["runs"] += 1
    for row in data.get("not_run", []):
        not_run += 1
        notes.append(f"  {path.stem}: {row['command']} not run: {row['reason']}")
    if data.get("failure"):
        # a run that stopped early or failed on a status counts as failed, whatever its rows
        notes.append(f"  {path.stem}: " + data["failure"].splitlines()[0] + f": {tally(False)}")
    if "seconds" in data:
        notes.append(f"  {path.stem}: {data['cycles']} cycles in all, {data['seconds']} s from the first command")

print(f"{'build':<11} {'set':<8} {'log2 Q':>6} {'Q+P':>6} {'command':<10} {'coefficients':>12} "
      f"{'inside band':>11} {'off by one':>10} {'wrong':>7} {'runs':>4}  result")
for row in totals.values():
    good = row["wrong"] == 0 and row["coefficients"] >= args.coefficients
    why = "wrong coefficients" if row["wrong"] else (
        "" if good else f"fewer than {args.coefficients} coefficients")
    off = "-" if row["off_by_one"] is None else row["off_by_one"]
    print(f"{row['build']:<11} {row['set']:<8} {row['log_q']:>6} {row['q']:>3}+{row['p']:<2} "
          f"{row['command']:<10} {row['coefficients']:>12} {row['inside']:>11} {off:>10} {row['wrong']:>7} "
          f"{row['runs']:>4}  {tally(good, why)}")
for line in notes:
    print(line)
if known_failed:
    print(f"{known_failed} rows fail as known: {known}")
print(f"{passed} passed, {failed} failed" + (f", {not_run} not run (reasons above)" if not_run else ""))
