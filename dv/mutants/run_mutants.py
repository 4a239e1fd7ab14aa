#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run every mutant of the table against the test named in its row.

Each mutant is applied to a copy of rtl/ under build/mutants/<id>/ and never
to the product. A mutant is killed when its test reports a failure (a failed
check or the testbench's cycle watchdog). A build error or a wall-clock
time-out is not a kill and counts as a failed check of this run.
Units listed in dv/mutants/pending.txt have not passed their own tests yet;
their rows are reported and not run.
"""

import argparse
import ctypes
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PR_SET_CHILD_SUBREAPER = 36


def adopt_orphans():
    # A killed row leaves the simulator and its runner without their parent. Adopting them keeps
    # their CPU time in this process's children, where the step timing reads it.
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        raise OSError(ctypes.get_errno(), "cannot adopt the processes of a killed row")


def reap_orphans():
    while True:
        try:
            os.waitpid(-1, 0)
        except ChildProcessError:
            return


def run_one(row, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved: take its one exact match in the file
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "gone", "line no longer in the file"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    log = work / "test.log"
    cmd = ["make", "--no-print-directory", row["test"], f"RTL_DIR={work / 'rtl'}",
           f"BUILD_DIR={work / 'build'}", "STEP=dv/scripts/plain_step.sh"]
    # the first failed test (a check or the cycle watchdog) is enough to kill the mutant, but a
    # test listed in dv/known_failures.txt fails on the product too and kills nothing
    failed_test = re.compile(r"cocotb\.regression\s+(\S+) failed|rp_sim: FAILED|ProcAssertFail")
    known = set()
    known_file = ROOT / "dv" / "known_failures.txt"
    if known_file.exists():
        for entry in known_file.read_text().splitlines():
            # an entry tagged with a build ([w32_layout]) fails on that build only
            if entry.strip() and not entry.startswith("#") and "[" not in entry.split()[0]:
                known.add(entry.split()[0])
    expired = threading.Event()
    with log.open("w") as handle:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", start_new_session=True)

        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            for line in proc.stdout:
                handle.write(line)
                match = failed_test.search(line)
                if match and match.group(1) in known:
                    continue
                if match and not expired.is_set():
                    os.killpg(proc.pid, signal.SIGKILL)
                    proc.wait()
                    return row["id"], "killed", "at the first failed test"
            proc.wait()
        finally:
            timer.cancel()
    if expired.is_set():
        return row["id"], "timeout", "wall-clock limit, not a kill"
    text = log.read_text(errors="replace")
    if "no results file" in text or "ran no test" in text:
        return row["id"], "build-error", "the mutant did not build or run, not a kill"
    if proc.returncode != 0:
        return row["id"], "killed", ""
    return row["id"], "survived", ""


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--table", default="dv/mutants/mutants.csv")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--timeout", type=int, default=3600)
    ap.add_argument("--only", action="append", default=[])
    args = ap.parse_args()

    with (ROOT / args.table).open() as handle:
        rows = list(csv.DictReader(handle))
    pending_file = ROOT / "dv" / "mutants" / "pending.txt"
    pending = set()
    if pending_file.exists():
        pending = {l.split("#")[0].strip() for l in pending_file.read_text().splitlines()} - {""}
    waived_file = ROOT / "dv" / "mutants" / "waived.txt"
    waived = {}
    if waived_file.exists():
        for line in waived_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waived[key] = reason.strip()

    run_rows = [r for r in rows if r["unit"] not in pending and (not args.only or r["id"] in args.only)]
    for r in rows:
        if r["unit"] in pending:
            print(f"{r['id']} {r['unit']}: not run, the unit's own tests do not pass yet")

    adopt_orphans()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, args.timeout), run_rows))
    reap_orphans()

    passed = failed = 0
    for (ident, outcome, note), row in zip(results, run_rows):
        ok = outcome == "killed" or (outcome == "survived" and ident in waived)
        label = outcome if outcome != "survived" or ident not in waived else f"survived, waived: {waived[ident]}"
        print(f"{ident} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {label} {note}".rstrip())
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
