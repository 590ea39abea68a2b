#!/usr/bin/env bash
# fail early when a tool that the build calls is missing
status=0
for tool in poppy gatesyn sby verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
