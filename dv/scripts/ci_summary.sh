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
awk '{p += $2; f += $3} END {printf "%d passed, %d failed\n", p, f; exit (f > 0)}' "$counts"
