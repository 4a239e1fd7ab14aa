#!/usr/bin/env python3
# =============================================================================
# check_rule.py : the runner's assertion rule on its own testbench
# =============================================================================
"""Run the rule testbench through each runner command and check its judgement.

A runner passes only when it fails the case whose assertion fired, exits
non-zero on it, and keeps an assertion failure inside the listed known failure
as part of that failure.
"""

import argparse
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# case, test filter, exit status expected, lines that must appear, lines that must not
CASES = [
    ("fire", "", "non-zero",
     [r"^rp_sim: FAILED test_simrule\.test_fire\b", r"^rp_sim: known failure test_simrule\.test_listed:",
      r"^1 passed, 1 failed$"],
     [r"^rp_sim: FAILED test_simrule\.test_(quiet|listed)\b"]),
    ("listed", r"\.test_(quiet|listed)$", "zero",
     [r"^rp_sim: known failure test_simrule\.test_listed:",
      r"^rp_sim: 1 assertion failure\(s\) or \$error\(s\) reported: 1 in test_simrule\.test_listed \(known failure\)$",
      r"^1 passed, 0 failed$"],
     [r"^rp_sim: FAILED"]),
]


def check(label, command, build, case):
    name, selection, status, wanted, unwanted = case
    cmd = shlex.split(command) + [
        "--top", "tb_simrule", "--module", "test_simrule", "--source", str(HERE / "tb_simrule.sv"),
        "--pythonpath", str(HERE), "--known", str(HERE / "known_failures.txt"),
        "--build", str(build / f"{label}_{name}")]
    # The cases are chosen through cocotb's own filter, because the runner's --testcase
    # takes a regular expression on one simulator and a list of names on the other.
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if selection:
        env["COCOTB_TEST_FILTER"] = selection
    run = subprocess.run(cmd, capture_output=True, text=True, errors="replace", env=env)
    output = run.stdout + run.stderr
    (build / f"{label}_{name}.log").write_text(output)
    lines = output.splitlines()
    faults = []
    if (run.returncode == 0) != (status == "zero"):
        faults.append(f"exit status {run.returncode}, expected {status}")
    faults += [f"no line matching {pattern}" for pattern in wanted
               if not any(re.search(pattern, line) for line in lines)]
    faults += [f"a line matching {pattern}" for pattern in unwanted
               if any(re.search(pattern, line) for line in lines)]
    print(f"{'FAIL' if faults else 'PASS'} {label} {name}: exit status {run.returncode}")
    for line in lines:
        if line.startswith("rp_sim:") or re.match(r"\d+ passed, \d+ failed$", line):
            print(f"    {line}")
    for fault in faults:
        print(f"    {fault}")
    return not faults


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--runner", action="append", required=True, metavar="LABEL=COMMAND",
                    help="a label and the runner command that the testbench's options are added to")
    ap.add_argument("--build", required=True)
    args = ap.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    passed = failed = 0
    for runner in args.runner:
        label, _, command = runner.partition("=")
        for case in CASES:
            if check(label, command, build, case):
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
