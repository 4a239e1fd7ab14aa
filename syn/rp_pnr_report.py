#!/usr/bin/env python3
# =============================================================================
# rp_pnr_report.py : one summary line per layout run
# =============================================================================
"""Print cells, area, utilization, slack per corner, unrouted nets and DRC count of layout runs.

Each argument is a run folder (WORK_HOME of the flow). A missing report, a missing section or a line
that does not parse fails the run, as does a negative slack, an unrouted net or a DRC violation.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def only(paths, what):
    if len(paths) != 1:
        raise ReportError(f"expected one {what}, found {len(paths)}")
    return paths[0]


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    slacks = {}
    corner = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) == 2 and words[0] in ("cells", "unrouted"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] in ("area", "utilization"):
            figures[words[0]] = float(words[1])
        elif len(words) == 2 and words[0] == "corner":
            corner = words[1]
        elif len(words) == 4 and words[:2] == ["worst", "slack"] and words[2] in ("max", "min") and corner:
            slacks[(corner, words[2])] = float(words[3])
        else:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for key in ("cells", "area", "utilization", "unrouted"):
        if key not in figures:
            raise ReportError(f"{path.name}: no {key} line")
    for corner in CORNERS:
        for kind in ("max", "min"):
            if (corner, kind) not in slacks:
                raise ReportError(f"{path.name}: no {kind} slack at corner {corner}")
    return figures, slacks


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
    return count


def run_time(logs):
    seconds = 0.0
    peak = 0
    files = sorted(logs.glob("*.log"))
    if not files:
        raise ReportError(f"no logs in {logs}")
    for log in files:
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs, kb = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kb))
    return seconds, peak


def report(work):
    reports = only(sorted(work.glob("reports/asap7/*/base")), "report folder")
    logs = only(sorted(work.glob("logs/asap7/*/base")), "log folder")
    try:
        figures, slacks = read_summary(reports / "rp_summary.rpt")
    except ReportError as error:
        # the router's DRC count still tells how far a failed run got
        drc_file = reports / "5_route_drc.rpt"
        if drc_file.is_file():
            raise ReportError(f"{error} (DRC {drc_count(drc_file)})") from error
        raise
    drc = drc_count(reports / "5_route_drc.rpt")
    seconds, peak = run_time(logs)
    failed = [f"{corner} {kind} {value:+.1f} ps" for (corner, kind), value in slacks.items() if value < 0]
    if figures["unrouted"]:
        failed.append(f"{figures['unrouted']} unrouted")
    if drc:
        failed.append(f"{drc} DRC")
    slack_text = "  ".join(f"{corner} setup {slacks[(corner, 'max')]:+.1f} hold {slacks[(corner, 'min')]:+.1f}"
                           for corner in CORNERS)
    print(f"{work.resolve().parent.name:24s} cells {figures['cells']:,}  area {figures['area']:,.1f} um^2  "
          f"util {figures['utilization']:.1f}%  {slack_text} ps  unrouted {figures['unrouted']}  DRC {drc}  "
          f"{seconds / 60:.1f} min  {peak / 1e6:.1f} GB  {'FAIL ' + ', '.join(failed) if failed else 'PASS'}")
    return not failed


def main(argv):
    if not argv:
        print("usage: rp_pnr_report.py RUN_FOLDER ...")
        return 2
    passed = True
    for folder in argv:
        try:
            passed &= report(Path(folder))
        except (ReportError, ValueError) as error:
            print(f"{Path(folder).resolve().parent.name:24s} FAIL {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
