#!/usr/bin/env bash
# =============================================================================
# ci_step.sh : run one check, log it, record its counts
# =============================================================================
# usage: dv/scripts/ci_step.sh NAME COMMAND...
# A command that prints "N passed, N failed" is counted by those numbers;
# any other command counts as one check, passed on exit status 0.
# RP_STEP_TAG, when set, is appended to NAME to keep variants apart.
# A check still running after RP_STEP_LIMIT seconds (default 2400) is stopped
# and counted as failed.
# Each record holds the wall seconds and the CPU seconds (user and system) of
# the check's processes, as /usr/bin/time reports them for the waited ones.
set -u
name=$1${RP_STEP_TAG:+_$RP_STEP_TAG}; shift
root=$(cd "$(dirname "$0")/../.." && pwd)
logs=$root/build/logs
mkdir -p "$logs"
log=$logs/$name.log
usage=$logs/$name.cpu
start=$(date +%s)
limit=${RP_STEP_LIMIT:-2400}
rm -f "$usage"
/usr/bin/time -q -f "%U %S" -o "$usage" timeout --kill-after=30 "$limit" "$@" > "$log" 2>&1
status=$?
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "ci_step: stopped after ${limit} s" >> "$log"
fi
secs=$(( $(date +%s) - start ))

# CPU seconds; a missing figure is recorded as unknown, never as zero
cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {printf "%d", $1 + $2 + 0.5}' "$usage" 2> /dev/null)
cpu=${cpu:-unknown}

line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ -n "$line" ]; then
  passed=$(echo "$line" | awk '{print $1}')
  failed=$(echo "$line" | awk '{print $3}')
  if [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then failed=1; fi
else
  if [ "$status" -eq 0 ]; then passed=1; failed=0; else passed=0; failed=1; fi
fi
echo "$name $passed $failed ${secs}s ${cpu}s" >> "$root/build/ci_counts.txt"
if [ "$failed" -eq 0 ]; then
  echo "PASS $name ($passed, ${secs}s, ${cpu} s CPU)"
else
  echo "FAIL $name ($passed passed, $failed failed, ${secs}s, ${cpu} s CPU): see build/logs/$name.log"
  tail -15 "$log" | sed 's/^/    /'
fi
[ "$failed" -eq 0 ]
