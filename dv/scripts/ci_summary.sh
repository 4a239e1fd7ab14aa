#!/usr/bin/env bash
# =============================================================================
# ci_summary.sh : closing count of every recorded check
# =============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
counts=$root/build/ci_counts.txt
if [ ! -s "$counts" ]; then
  echo "no check was recorded"
  echo "0 passed, 1 failed"
  exit 1
fi

# CPU time of the steps, and the ten costliest
awk '$5 ~ /^[0-9]+s$/ {total += $5} $5 !~ /^[0-9]+s$/ {unknown++}
     END {printf "CPU time of the steps: %.1f min", total / 60
          if (unknown) printf ", %d records without a figure", unknown
          printf "\n"}' "$counts"
echo "Costliest steps (CPU s, wall s, step):"
awk '$5 ~ /^[0-9]+s$/ {printf "%8d %8d  %s\n", $5, $4, $1}' "$counts" | sort -rn | head -10

awk '{p += $2; f += $3} END {printf "%d passed, %d failed\n", p, f; exit (f > 0)}' "$counts"
