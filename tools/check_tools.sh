#!/usr/bin/env bash
# Fail unless every command the checks call is on PATH.
status=0
for tool in make python3 verilator verilator_coverage slang sby yosys poppy gatesyn "$@"; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
