#!/usr/bin/env bash
# =============================================================================
# rp_synth.sh : synthesis of one module at the slow corner
# =============================================================================
# usage: tools/rp_synth.sh TOP OUTDIR -F FILELIST [-F ...] [-G NAME=VALUE ...] [SOURCE ...]
# File lists are read relative to their own folder. SYNTH_STAGES=1 also writes
# the inner stages (OUTDIR/stages) that guide the equivalence checker.
# SYNTH_MEM_GB stops the synthesizer at that much virtual memory.
# SYNTH_THREADS sets its threads (all cores by default).
# OUTDIR/TOP.cells.v holds a model of each standard cell, written from the
# function of its liberty entry, for simulators that cannot read the kit's
# cell models. SYNTH_FLAT=1 also writes OUTDIR/TOP.flat.sv: the netlist with
# those functions in place of its cells, as one flat two-state module whose
# RAM macros stay instances. SYNTH_HIER=1 keeps every module of the RTL with
# its ports, each built once for all its instances, and writes the two-state
# form as OUTDIR/TOP.hier.sv with the same modules.
set -euo pipefail
top=$1; out=$2; shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || { echo "rp_synth: no cell library at $lib_dir"; exit 2; }
mkdir -p "$out"
files=(); params=()
while [ $# -gt 0 ]; do
  case $1 in
    -f|-F) files+=(-F "$2"); shift 2 ;;
    -G) params+=(-G "$2"); shift 2 ;;
    *) files+=("$1"); shift ;;
  esac
done
libs=()
for lib in "$lib_dir"/asap7sc7p5t_*_RVT_SS_nldm_*.lib*; do libs+=(--lib "$lib"); done
cell_libs=("${libs[@]}")
# RAM macros last: the first library sets the time unit
for lib in "$lib_dir"/fakeram*.lib* "$lib_dir"/fakeregfile*.lib*; do
  [ -e "$lib" ] && libs+=(--lib "$lib")
done
[ -n "${SYNTH_MEM_GB:-}" ] && ulimit -v $((SYNTH_MEM_GB * 1024 * 1024))
stages=()
[ "${SYNTH_STAGES:-0}" = 1 ] && stages=(--stages "$out/stages")
hier=()
[ "${SYNTH_HIER:-0}" = 1 ] && hier=(--hierarchical --keep-ports)
export TMPDIR=/tmp
# A RAM macro that nothing reads stays, as in the reference of the equivalence
# checker, which keeps every macro of the RTL.
# wall time and peak memory of the run go to OUTDIR/TOP.usage
/usr/bin/time -f "wall %e s, peak %M kB, exit %x" -o "$out/$top.usage" \
  gatesyn --top "$top" "${libs[@]}" --sdc "$root/syn/rp_clock.sdc" --same-polarity --keep-macros --threads "${SYNTH_THREADS:-$(nproc)}" "${stages[@]}" "${hier[@]}" \
  -I "$root/rtl" "${params[@]}" "${files[@]}" -o "$out/$top.v" --stat "$out/$top.stat" \
  > "$out/$top.log" 2>&1 || { tail -20 "$out/$top.log"; cat "$out/$top.usage"; exit 1; }
cat "$out/$top.usage"
# A constraint that the synthesizer could not run is only a warning there.
if grep -E "\[SDC-00[0-9]\]" "$out/$top.log"; then
  echo "rp_synth: a line of the constraints did not run"
  exit 1
fi
# The kit's sequential models clock through the delayed pins of their specify
# blocks, which Verilator leaves undriven, so the gate-level run under Verilator
# takes these models instead. Multi-bit registers and clock gates get none.
gatesyn models "${cell_libs[@]}" -o "$out/$top.cells.v" > "$out/$top.cells.log" 2>&1 ||
  { cat "$out/$top.cells.log"; exit 1; }
# A whole netlist with a million cells takes Verilator over 15 GB as instances,
# and far less as expressions.
boxes=()
for lib in "$lib_dir"/fakeram*.lib* "$lib_dir"/fakeregfile*.lib*; do
  [ -e "$lib" ] && boxes+=("$lib")
done
if [ "${SYNTH_FLAT:-0}" = 1 ]; then
  box_libs=()
  for lib in "${boxes[@]}"; do box_libs+=(--lib "$lib"); done
  /usr/bin/time -f "wall %e s, peak %M kB, exit %x" -o "$out/$top.flat.usage" \
    gatesyn elab --top "$top" --form two-state "${box_libs[@]}" --threads "${SYNTH_THREADS:-$(nproc)}" \
    -o "$out/$top.flat.sv" "$out/$top.v" "$out/$top.cells.v" > "$out/$top.flat.log" 2>&1 ||
    { tail -20 "$out/$top.flat.log"; exit 1; }
  cat "$out/$top.flat.usage"
fi
# elab --keep-hier would keep the cells as instances too, so the modules of the
# netlist are kept by name and the cells are flattened into their modules.
if [ "${SYNTH_HIER:-0}" = 1 ]; then
  modules=$(sed -n 's/^module \([^ (]*\).*/\1/p' "$out/$top.v" | tr '\n' ' ')
  /usr/bin/time -f "wall %e s, peak %M kB, exit %x" -o "$out/$top.hier.usage" \
    gatesyn -e "set_thread_count ${SYNTH_THREADS:-$(nproc)}" "read_liberty ${boxes[*]}" \
    "read_verilog $out/$top.v $out/$top.cells.v" "set_keep_hierarchy -ports $modules" "link_design $top" \
    "write_elaborated_rtl -form two-state -keep_hier $out/$top.hier.sv" > "$out/$top.hier.log" 2>&1 ||
    { tail -20 "$out/$top.hier.log"; exit 1; }
  cat "$out/$top.hier.usage"
fi
gatesyn -e "read_liberty ${libs[*]//--lib/}" "read_verilog $out/$top.v" "link_design -as_written $top" \
  "read_sdc $root/syn/rp_clock.sdc" "report_checks -path_count 3 -format end" "report_checks" \
  > "$out/$top.timing" 2>&1 || { tail -20 "$out/$top.timing"; exit 1; }
# a kept hierarchy gives the stat one section per module; the top's sums come last
grep -iE "slack" "$out/$top.timing" | head -4 || true
grep -iE "area for top module|of which" "$out/$top.stat" | tail -2
# the netlist leaves high-fanout nets to layout; FLOW-040 times the design with that buffering estimated
grep -E "FLOW-04[06]" "$out/$top.log" | tee "$out/$top.estimate"
