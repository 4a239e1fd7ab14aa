#!/usr/bin/env bash
# =============================================================================
# formal_run.sh : run one SymbiYosys proof and pass only on PASS
# =============================================================================
# usage: dv/scripts/formal_run.sh PROOF
# Runs dv/formal/*/PROOF.sby in build/formal/PROOF. A missing or doubled .sby,
# an error, a counterexample, an undecided (UNKNOWN) result or a run past
# RP_FORMAL_LIMIT seconds (default 600) fails.
set -u
proof=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
limit=${RP_FORMAL_LIMIT:-600}
work=$root/build/formal/$proof

shopt -s nullglob
found=("$root"/dv/formal/*/"$proof".sby)
if [ "${#found[@]}" -ne 1 ]; then
  echo "formal_run: expected one dv/formal/*/$proof.sby, found ${#found[@]}"
  exit 1
fi
sby_file=${found[0]}

# every proof keeps its own build folder
rm -rf "$work"
mkdir -p "$(dirname "$work")"
cd "$(dirname "$sby_file")" || exit 1
timeout --kill-after=10 "$limit" sby -f -d "$work" "$(basename "$sby_file")"
status=$?
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "formal_run: $proof stopped after ${limit} s"
  exit 1
fi

# the verdict is read back from the run, not taken from the exit status alone
verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' "$work/logfile.txt" 2>/dev/null | tail -1)
if [ "$status" -ne 0 ] || [ "$verdict" != "PASS" ] || [ ! -e "$work/PASS" ]; then
  echo "formal_run: $proof ended ${verdict:-without a verdict} (exit $status)"
  exit 1
fi
echo "formal_run: $proof PASS"
