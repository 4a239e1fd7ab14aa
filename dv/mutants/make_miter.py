#!/usr/bin/env python3
# =============================================================================
# make_miter.py : miter of an original and a mutated module
# =============================================================================
"""Write a formal top that drives the original and the mutated copy alike.

The two modules come from prove_equivalent.sh --miter with every register
exposed as an output. The top holds reset in the first cycle and leaves it
free after that. Every port and every register is asserted equal in every
cycle, so the registers carry the induction. The register of the mutated line
is compared only while the --while condition holds, when one is given.
"""

import argparse
import json
import re
import sys


def module_ports(path, name):
    return json.load(open(path))["modules"][name]["ports"]


def flat(name):
    return re.sub(r"\W", "_", name)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def span(port):
    width = len(port["bits"])
    return "" if width == 1 else f"[{width - 1}:0] "


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--gold", required=True, help="JSON of the original")
    ap.add_argument("--gate", required=True, help="JSON of the mutated copy")
    ap.add_argument("--pins", required=True, help="ports before the registers were exposed")
    ap.add_argument("--register", default="", help="register that the mutated line assigns")
    ap.add_argument("--while", dest="condition", default="",
                    help="condition on the original's registers under which --register is compared")
    ap.add_argument("--reset", default="rst_ni")
    ap.add_argument("-o", "--output", required=True)
    args = ap.parse_args()

    gold = module_ports(args.gold, "gold")
    gate = module_ports(args.gate, "gate")
    shape = {name: (port["direction"], len(port["bits"])) for name, port in gold.items()}
    if shape != {name: (port["direction"], len(port["bits"])) for name, port in gate.items()}:
        sys.exit("make_miter: the two copies differ in their ports or registers")
    if args.reset not in gold or gold[args.reset]["direction"] != "input":
        sys.exit(f"make_miter: no reset input {args.reset}")

    if len({flat(name) for name in gold}) != len(gold):
        sys.exit("make_miter: two ports or registers take the same plain name")
    pins = {line.strip().split("/", 1)[1] for line in open(args.pins) if line.strip()}
    inputs = [name for name, port in gold.items() if port["direction"] == "input"]
    outputs = [name for name, port in gold.items() if port["direction"] == "output"]
    registers = [name for name in outputs if name not in pins]

    # the register of the mutated line, by its name or its name inside an instance
    special = ""
    if args.condition:
        base = re.match(r"\w+", args.register).group(0) if args.register else ""
        found = [name for name in registers if name == base or name.endswith("." + base)]
        if len(found) != 1:
            sys.exit(f"make_miter: register {args.register!r} found {len(found)} times")
        special = found[0]
    condition = args.condition
    for name in sorted(registers, key=len, reverse=True):
        condition = re.sub(rf"(?<![\w.]){re.escape(name)}(?![\w.])", f"gold_{flat(name)}", condition)

    text = ["module rp_miter ("]
    text.append(",\n".join(f"    input {span(gold[name])}{flat(name)}" for name in inputs))
    text.append(");")
    text.append("")

    for side in ("gold", "gate"):
        for name in outputs:
            text.append(f"  wire {span(gold[name])}{side}_{flat(name)};")
        links = [f"      .{escaped(name)}({flat(name)})" for name in inputs]
        links += [f"      .{escaped(name)}({side}_{flat(name)})" for name in outputs]
        text.append(f"  {side} u_{side} (")
        text.append(",\n".join(links))
        text.append("  );")
        text.append("")

    # Registers without a reset power up alike in both copies. The mutated
    # register keeps its own start, because its reset value may differ.
    text.append("  always @* begin")
    text.append("    if ($initstate) begin")
    text.append(f"      assume (!{flat(args.reset)});")
    for name in registers:
        if name != special:
            text.append(f"      assume (gold_{flat(name)} == gate_{flat(name)});")
    text.append("    end")
    text.append("")
    for name in outputs:
        check = f"assert (gold_{flat(name)} == gate_{flat(name)});"
        text.append(f"    if ({condition}) {check}" if name == special else f"    {check}")
    text.append("    cover (!$initstate);")
    text.append("  end")
    text.append("")
    text.append("endmodule")
    open(args.output, "w").write("\n".join(text) + "\n")
    print(f"make_miter: {len(inputs)} inputs, {len(outputs) - len(registers)} ports and pins, "
          f"{len(registers)} registers" + (f", {special} compared while {args.condition}" if special else ""))


if __name__ == "__main__":
    main()
