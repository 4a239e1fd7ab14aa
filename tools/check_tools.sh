#!/usr/bin/env bash
# =============================================================================
# check_tools.sh : the simulator and synthesis tools are on PATH
# =============================================================================
status=0
for tool in poppy gatesyn; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; status=1; }
done
exit $status
