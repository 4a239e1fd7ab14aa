#!/usr/bin/env bash
# =============================================================================
# rp_pnr.sh : place and route of one netlist with the router
# =============================================================================
# usage: tools/rp_pnr.sh CONFIG TOP NETLIST WORKDIR [FLOW_TARGET]
# The flow starts from the given netlist: its synthesis step is skipped by
# marking 1_2_yosys.v and 1_2_yosys.sdc as made (make -o). Every run starts
# in an empty folder, because make would take a step whose log is left from a
# failed run as done.
set -euo pipefail
command -v laypnr > /dev/null || { echo "missing tool: laypnr"; exit 2; }
config=$1; top=$2; netlist=$3; work=$4; target=${5:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
[ -f "$flow/Makefile" ] || { echo "rp_pnr: no flow at $flow"; exit 2; }
[ -f "$netlist" ] || { echo "rp_pnr: no netlist $netlist"; exit 2; }
rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
results=$work/results/asap7/$top/base
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$root/syn/rp_clock.sdc" "$results/1_2_yosys.sdc"

export RP_TOP=$top RP_NETLIST=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist") RP_ROOT=$root
export TMPDIR=/tmp

# The floorplan hook of syn/pnr sources the router's own settings. The flow
# variable PNR_ALIGN_VIRTUAL_CLOCKS was seen to leave the virtual clock at 0.
export RP_ROUTER_FLOORPLAN_TCL=$root/tools/rp_pnr_floorplan.tcl
make -f "$flow/Makefile" DESIGN_CONFIG="$root/$config" WORK_HOME="$work" FLOW_HOME="$flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${PNR_THREADS:-4}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$target" > "$work/flow.log" 2>&1 \
  || { tail -30 "$work/flow.log"; exit 1; }

# a hook that fails ends its step with an error line but not always the flow
if grep -l -E "^Error:|\[ERROR " "$work"/logs/asap7/"$top"/base/*.log; then
  echo "rp_pnr: errors in the logs above"
  exit 1
fi
