#!/usr/bin/env python3
# =============================================================================
# rp_floorplan.py : square die from cell area and port count
# =============================================================================
"""Print DIE_AREA and CORE_AREA of a square die for one synthesized netlist.

The core holds the cells at the given utilization (0.45 unless a second argument gives one). A unit with many ports gets a larger die, because
the pins need about one micrometre of edge for every PINS_PER_UM of them.
"""

import math
import re
import sys
from pathlib import Path

UTILIZATION = 0.45
PINS_PER_UM = 12
MARGIN = 2.0
GRID = 0.27


def main(netlist, utilization=UTILIZATION):
    netlist = Path(netlist)
    stat = netlist.with_suffix(".stat")
    match = re.search(r"Chip area for module '\\\S+': ([0-9.]+)", stat.read_text())
    if not match:
        sys.exit(f"rp_floorplan: no chip area in {stat}")
    area = float(match.group(1))
    header = netlist.read_text()[:2_000_000].split(";\n  wire", 1)[0]
    pins = 0
    for width in re.findall(r"^\s*(?:input|output|inout)\s*(\[(\d+):(\d+)\])?\s*\S+;", header, re.M):
        pins += abs(int(width[1]) - int(width[2])) + 1 if width[0] else 1
    if pins == 0:
        sys.exit(f"rp_floorplan: no ports in {netlist}")
    core = max(math.sqrt(area / utilization), pins / (4 * PINS_PER_UM) - 2 * MARGIN)
    core = math.ceil(core / GRID) * GRID
    die = core + 2 * MARGIN
    print(f"0 0 {die:.2f} {die:.2f} {MARGIN:.2f} {MARGIN:.2f} {MARGIN + core:.2f} {MARGIN + core:.2f}")


if __name__ == "__main__":
    main(sys.argv[1], *(float(value) for value in sys.argv[2:3]))
