#!/usr/bin/env bash
# =============================================================================
# rp_eqcheck.sh : equivalence of a routed netlist and its RTL
# =============================================================================
# usage: tools/rp_eqcheck.sh TOP NETLIST STAGES OUTDIR -F FILELIST [-F ...] [-G NAME=VALUE ...] [SOURCE ...]
# STAGES is the --stages folder of the synthesis run that made the netlist.
# Only exit status 0 of the checker passes; no answer (2) fails like a difference.
set -euo pipefail
command -v eqcheck > /dev/null || { echo "missing tool: eqcheck"; exit 2; }
top=$1; netlist=$2; stages=$3; out=$4; shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/tools/rp_libs.sh"
[ -f "$netlist" ] || { echo "rp_eqcheck: no netlist $netlist"; exit 2; }
[ -d "$stages" ] || { echo "rp_eqcheck: no stages folder $stages"; exit 2; }
files=(); params=()
while [ $# -gt 0 ]; do
  case $1 in
    -f|-F) files+=(-F "$2"); shift 2 ;;
    -G) params+=(-G "$2"); shift 2 ;;
    *) files+=("$1"); shift ;;
  esac
done

# The checker refuses inputs in its working folder and paths through links.
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/st"
boxes=()
for macro in "${RP_MACROS[@]}"; do boxes+=(--blackbox "$macro"); done
export TMPDIR=/tmp
gatesyn ref --top "$top" "${rp_lib_args[@]}" "${boxes[@]}" -I "$root/rtl" "${params[@]}" "${files[@]}" \
  -o "$out/in/ref.v" --findings "$out/findings.txt" > "$out/ref.log" 2>&1 || { tail -20 "$out/ref.log"; exit 1; }

# x values of the reference
# Every job runs under golden_x: free, so the netlist has to agree with the
# RTL whatever an x of the reference holds, and an x that a run can reach
# fails the check. The findings that name x are listed for the log only.
grep -E "^(x|undriven|full_case|parallel_case) " "$out/findings.txt" > "$out/x_findings.txt" || true
if [ -s "$out/x_findings.txt" ]; then
  echo "rp_eqcheck: the reference holds x ($(wc -l < "$out/x_findings.txt") findings in $out/x_findings.txt), to be matched"
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${rp_libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/st']"
  echo "budget_wall_s: ${EQ_WALL:-3600}"
  echo "threads: ${EQ_THREADS:-4}"
  echo "report_json: 'report.json'"
} > "$out/job.yaml"

status=0
(cd "$out" && /usr/bin/time -f "wall %e s, cpu %U s + %S s, peak %M kB" -o eqcheck.usage \
  eqcheck --config job.yaml) > "$out/eqcheck.log" 2>&1 || status=$?
tail -5 "$out/eqcheck.log"

# verdict, compare points, time and memory from the report
python3 - "$out/report.json" "$out/eqcheck.usage" <<'PY' | tee "$out/summary.txt"
import json, sys
try:
    report = json.load(open(sys.argv[1]))
    points = report["designs"][1]["compare_points"]
except (OSError, ValueError, KeyError, IndexError) as error:
    print(f"rp_eqcheck: no report ({error!r})")
    sys.exit(0)
comparison = report.get("comparison", {})
resources = report.get("resources", {})
print(f"rp_eqcheck: verdict {report['verdict']}, {points['collected']} compare points of the netlist "
      f"({points['top_outputs']} outputs, {points['sequential_inputs']} register inputs, "
      f"{points['other']} macro pins), {comparison.get('compare_points_compared', 0)} compared, "
      f"{comparison.get('differences_found', 0)} differences")
print(f"rp_eqcheck: wall {resources.get('wall_s', 0):.0f} s, cpu {resources.get('cpu_s', 0):.0f} s, "
      f"peak {resources.get('peak_rss_mb', 0)} MB, restarts {len(report.get('restarts', []))}")
for line in open(sys.argv[2]).read().splitlines():
    print(f"rp_eqcheck: time of the run: {line}")
PY
case $status in
  0) echo "rp_eqcheck: $top equivalent" ;;
  1) echo "rp_eqcheck: $top NOT equivalent" ;;
  2) echo "rp_eqcheck: $top undecided (no answer), counted as a failure" ;;
  *) echo "rp_eqcheck: $top could not be checked (status $status)" ;;
esac
exit $status
