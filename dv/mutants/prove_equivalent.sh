#!/usr/bin/env bash
# =============================================================================
# prove_equivalent.sh : prove a surviving mutant equal to the original RTL
# =============================================================================
# usage: dv/mutants/prove_equivalent.sh [-G NAME=VALUE ...] [--miter [--while EXPR]] MUTANT_ID MODULE
# Builds the module from rtl/ and from a mutated copy, matches their registers
# by name and proves every output and next state equal (Yosys equiv_*).
# --miter proves the two copies equal at their ports from reset instead, with
# reset a free input after the first cycle (SymbiYosys, 1-induction). Every
# register is exposed and compared, and the RAM wrappers are cut out: their
# pins are compared and their read data is one input shared by both copies.
# --while EXPR compares the register of the mutated line only while EXPR holds
# on the original's registers, as a changed reset value needs. -G sets a
# parameter of MODULE (-G CFG=rp_pkg::RP_CFG_W32_LAYOUT).
set -euo pipefail
method=equiv; condition=""; params=""
while [ $# -gt 2 ]; do
  case $1 in
    --miter) method=miter; shift ;;
    --while) condition=$2; shift 2 ;;
    -G) params="$params -G $2"; shift 2 ;;
    *) echo "prove_equivalent: unknown option $1"; exit 2 ;;
  esac
done
[ $# -eq 2 ] || { echo "usage: $0 [-G NAME=VALUE ...] [--miter [--while EXPR]] MUTANT_ID MODULE"; exit 2; }
id=$1; module=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/equiv/$id
rm -rf "$work"; mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"; cp -r "$root/rtl" "$work/gate"

# The row's line number locates its old text, as in run_mutants.py. Where the
# line has moved, the one line of the file that holds the text is taken.
register=$(python3 - "$root/dv/mutants/mutants.csv" "$id" "$work/gate" <<'PY'
import csv, re, sys
table, ident, gate = sys.argv[1:]
row = next(r for r in csv.DictReader(open(table)) if r["id"] == ident)
path = f"{gate}/{row['file'][len('rtl/'):]}"
lines = open(path).read().split("\n")
index = int(row["line"]) - 1
if index >= len(lines) or lines[index].strip() != row["old"]:
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    assert len(matches) == 1, f"{ident}: line not at {row['line']} and not found once"
    index = matches[0]
text = lines[index]
lines[index] = text[: len(text) - len(text.lstrip())] + row["new"]
open(path, "w").write("\n".join(lines))
target = re.match(r"\s*([\w.\[\]]+)\s*<=", row["old"])
print(target.group(1) if target else "")
PY
)
files="$(grep -v '^+incdir' "$root/rtl/rp_top.f" | tr '\n' ' ') $(grep -v '^//' "$root/rtl/sim/rp_macros.f" | sed 's|^|sim/|' | tr '\n' ' ')"

# -----------------------------------------------------------------------------
# Register pairing
# -----------------------------------------------------------------------------

if [ "$method" = equiv ]; then
  cat > "$work/prove.ys" <<YS
read_slang --top $module$params -I $work/gold $(for f in $files; do printf '%s ' "$work/gold/$f"; done)
hierarchy -top $module; proc; flatten; memory; async2sync; opt_clean; rename $module gold; design -stash gold
read_slang --top $module$params -I $work/gate $(for f in $files; do printf '%s ' "$work/gate/$f"; done)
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
fi

# -----------------------------------------------------------------------------
# Miter from reset
# -----------------------------------------------------------------------------

# Registers are exposed before any optimization, so that none that nothing
# reads is removed and leaves its exposed bit undriven.
for side in gold gate; do
  cat <<YS
read_slang --best-effort-hierarchy --top $module$params -D SYNTHESIS -I $work/$side $(for f in $files; do printf '%s ' "$work/$side/$f"; done)
hierarchy -top $module
blackbox rp_ram_1r1w* rp_ram_sp*
hierarchy -top $module
flatten
expose -evert $module/t:rp_ram_1r1w* $module/t:rp_ram_sp*
hierarchy -top $module
proc
select -write $work/$side.pins $module/x:*
expose -dff $module/w:*
memory; async2sync; opt_clean
rename $module $side
write_json $work/$side.json
design -stash $side
YS
done > "$work/pair.ys"
cat >> "$work/pair.ys" <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
write_rtlil $work/pair.il
YS
cd "$work"
yosys -q -l pair.log pair.ys > /dev/null 2>&1 || { tail -5 pair.log; echo "$id: not proved (no miter)"; exit 1; }
python3 "$root/dv/mutants/make_miter.py" --gold gold.json --gate gate.json --pins gold.pins \
  --register "$register" --while "$condition" -o miter.v || { echo "$id: not proved (no miter)"; exit 1; }

# The cover task shows that the start assumptions leave a first step, so the
# proof is not vacuous.
cat > miter.sby <<SBY
[tasks]
prove
start

[options]
prove: mode prove
prove: depth 1
start: mode cover
start: depth 2

[engines]
smtbmc yices

[script]
read_rtlil pair.il
read_verilog -formal miter.v
prep -top rp_miter

[files]
pair.il
miter.v
SBY
sby -f miter.sby > sby.log 2>&1 || true
if [ -f miter_prove/PASS ] && [ -f miter_start/PASS ]; then
  grep -h "summary: successful proof\|summary: Elapsed clock" miter_prove/logfile.txt | sed 's/^.*summary: /  /'
  echo "$id: equivalent"; exit 0
fi
grep -h "summary:\|DONE" miter_*/logfile.txt 2> /dev/null | tail -8
echo "$id: not proved"; exit 1
