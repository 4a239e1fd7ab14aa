#!/usr/bin/env python3
# =============================================================================
# gate_blocks.py : Verilator hierarchy blocks of a kept-hierarchy netlist
# =============================================================================
"""Write a Verilator configuration that marks the repeated modules of a netlist
as hierarchy blocks, so that each is verilated and compiled once.

usage: gate_blocks.py NETLIST TOP OUT.vlt [--min-mb MB]

From the top down, a module that stands more than once in the elaborated
design and holds at least MB megabytes of netlist text, its submodules
included, becomes a block; the modules below a block are not searched.
"""

import argparse
import re
import sys
from collections import Counter, defaultdict
from functools import lru_cache

MODULE = re.compile(r"module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"\s+(\S+)\s+(?:\\\S+\s|[A-Za-z_]\w*)\s*\(")


def read(path):
    own = Counter()
    children = defaultdict(Counter)
    lines = defaultdict(list)
    current = None
    with open(path) as netlist:
        for line in netlist:
            found = MODULE.match(line)
            if found:
                current = found.group(1)
                own[current] += len(line)
                continue
            if current is None:
                continue
            own[current] += len(line)
            if line.startswith("  ") and line.rstrip().endswith("("):
                lines[current].append(line)
    for parent, candidates in lines.items():
        for line in candidates:
            found = INSTANCE.match(line)
            if found and found.group(1) in own:
                children[parent][found.group(1)] += 1
    return own, children


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("netlist")
    ap.add_argument("top")
    ap.add_argument("out")
    ap.add_argument("--min-mb", type=float, default=0.3)
    args = ap.parse_args()

    own, children = read(args.netlist)
    if args.top not in own:
        sys.exit(f"gate_blocks: no module {args.top} in {args.netlist}")

    @lru_cache(maxsize=None)
    def size(module):
        return own[module] + sum(n * size(child) for child, n in children[module].items())

    places = Counter({args.top: 1})

    def count(module, times):
        for child, n in children[module].items():
            places[child] += times * n
            count(child, times * n)

    count(args.top, 1)

    blocks = []
    seen = set()

    def search(module):
        for child in children[module]:
            if child in seen:
                continue
            seen.add(child)
            if places[child] > 1 and size(child) >= args.min_mb * 1e6:
                blocks.append(child)
            else:
                search(child)

    search(args.top)

    total = size(args.top)
    inside = sum(size(block) * places[block] for block in blocks)
    with open(args.out, "w") as out:
        out.write("`verilator_config\n")
        out.write("// written by dv/scripts/gate_blocks.py\n")
        for block in blocks:
            out.write(f'hier_block -module "{block}"\n')
    print(f"gate_blocks: {len(blocks)} blocks hold {inside / total:.0%} of the "
          f"{total / 1e6:.1f} MB elaborated netlist; verilated once they are "
          f"{sum(size(block) for block in blocks) / 1e6:.1f} MB")
    for block in blocks:
        print(f"  {block}: {places[block]} places, {size(block) / 1e6:.2f} MB")


if __name__ == "__main__":
    main()
