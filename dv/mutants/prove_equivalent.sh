#!/usr/bin/env bash
# =============================================================================
# prove_equivalent.sh : prove a surviving mutant equal to the original RTL
# =============================================================================
# usage: dv/mutants/prove_equivalent.sh MUTANT_ID MODULE
# Builds the module from rtl/ and from a mutated copy, matches their registers
# by name and proves every output and next state equal (Yosys equiv_*).
set -euo pipefail
id=$1; module=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/equiv/$id
rm -rf "$work"; mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"; cp -r "$root/rtl" "$work/gate"
python3 - "$root/dv/mutants/mutants.csv" "$id" "$work/gate" <<'PY'
import csv, sys
table, ident, gate = sys.argv[1:]
row = next(r for r in csv.DictReader(open(table)) if r["id"] == ident)
path = f"{gate}/{row['file'][len('rtl/'):]}"
lines = open(path).read().split("\n")
matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
assert len(matches) == 1, f"{ident}: line not found once"
text = lines[matches[0]]
lines[matches[0]] = text[: len(text) - len(text.lstrip())] + row["new"]
open(path, "w").write("\n".join(lines))
PY
files="$(grep -v '^+incdir' "$root/rtl/rp_top.f" | tr '\n' ' ') $(grep -v '^//' "$root/rtl/sim/rp_macros.f" | sed 's|^|sim/|' | tr '\n' ' ')"
cat > "$work/prove.ys" <<YS
read_slang --top $module -I $work/gold $(for f in $files; do printf '%s ' "$work/gold/$f"; done)
hierarchy -top $module; proc; flatten; memory; async2sync; opt_clean; rename $module gold; design -stash gold
read_slang --top $module -I $work/gate $(for f in $files; do printf '%s ' "$work/gate/$f"; done)
hierarchy -top $module; proc; flatten; memory; async2sync; opt_clean; rename $module gate; design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS
cd "$work" && yosys -q -l prove.log prove.ys > /dev/null 2>&1 && { echo "$id: equivalent"; exit 0; }
tail -5 "$work/prove.log"; echo "$id: not proved"; exit 1
