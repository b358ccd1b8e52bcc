#!/usr/bin/env bash
# Fails when a tool that CI calls is missing.
set -u
status=0
for tool in poppy gatesyn verilator slang verible-verilog-format; do
  if command -v "$tool" >/dev/null; then
    printf '%-24s %s\n' "$tool" "$("$tool" --version 2>&1 | head -n 1)"
  else
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
