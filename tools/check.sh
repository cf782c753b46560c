#!/usr/bin/env bash
# Fails unless every tool that the checks call is on PATH
set -u
status=0
for tool in poppy gatesyn verilator verilator_coverage slang python3 sby yosys gcc make; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; status=1; }
done
exit $status
