#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines once and append them to the table
# =============================================================================
"""Draw one-line RTL faults across the units and append them to the table.

Candidate lines of each unit are listed, split into control and data lines,
and drawn with shuf from a fixed random source so a draw can be repeated. Each
drawn line gets the first operator of the fixed list that applies to it. Rows
already in the table are kept; a new draw only adds rows.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("drop_not", r"!(?!=)(?=[A-Za-z_(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<![+\s])\s\+\s(?!\+)", " - "),
    ("minus_to_plus", r"\s-\s(?!1:)", " + "),
    ("xor_to_or", r"\^(?!\s*\()", "|"),
    ("inc_off", r"\+\s*1'?(b1|d1)?\b", "+ 2"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|credit|busy|done|gnt|grant|pend|full|empty|last|"
    r"ptr|head|tail|idle|halt|skip|poison|hazard|wait|stall|err|retire|issue|ctx"
)

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"logic|typedef|assert|assume|cover|\w+\s*:\s*assert|property|endproperty|end|begin|"
                  r"always|function|endfunction|case|endcase|default|genvar|for\s*\()")


def candidates(path: Path):
    lines = path.read_text().splitlines()
    in_assert = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if "ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or SKIP.match(text):
            continue
        # reset conditions and parameter connections make mutants that fail to build
        # or break every test at once, so they are not drawn
        if "rst_ni" in text or re.match(r"^\s*\.\w+\s*\(", text):
            continue
        body = text.split("//")[0]
        for name, pattern, repl in OPERATORS:
            if re.search(pattern, body):
                new_body = re.sub(pattern, repl, body, count=1)
                if new_body != body:
                    kind = "control" if CONTROL_WORDS.search(body) else "data"
                    yield number, kind, name, text, new_body + text[len(body):]
                    break


def changed_lines(rel, since):
    """Line numbers of rel that differ from its text at commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", rel], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(start), int(length) if length else 1
        lines.update(range(first, first + count))
    if not diff:
        # a file that the commit did not hold is new in every line
        known = subprocess.run(["git", "cat-file", "-e", f"{since}:{rel}"], cwd=ROOT).returncode == 0
        if not known:
            lines.update(range(1, len((ROOT / rel).read_text().splitlines()) + 1))
    return lines


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = ROOT / "build" / f"shuf_source_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed.encode() * 4096)[:65536])
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--table", default="dv/mutants/mutants.csv")
    ap.add_argument("--unit", action="append", required=True,
                    help="UNIT=TEST_TARGET=FILE[,FILE...]=COUNT")
    ap.add_argument("--seed", default="redpoll")
    ap.add_argument("--since", default="",
                    help="draw only from lines added or changed since this commit")
    args = ap.parse_args()

    table = ROOT / args.table
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1

    for spec in args.unit:
        unit, target, files, count = spec.split("=")
        count = int(count)
        control, data = [], []
        for rel in files.split(","):
            fresh = changed_lines(rel, args.since) if args.since else None
            for number, kind, op, old, new in candidates(ROOT / rel):
                if (rel, str(number)) in taken or (fresh is not None and number not in fresh):
                    continue
                entry = (rel, number, kind, op, old, new)
                (control if kind == "control" else data).append(entry)
        half = (count + 1) // 2
        picks = shuf(control, half, args.seed + unit + "c")
        picks += shuf(data, count - len(picks), args.seed + unit + "d")
        for rel, number, kind, op, old, new in picks:
            rows.append({
                "id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": str(number),
                "kind": kind, "operator": op, "old": old.strip(), "new": new.strip(),
                "test": target,
            })
            next_id += 1

    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {args.table}")


if __name__ == "__main__":
    main()
