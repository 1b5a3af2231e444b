#!/usr/bin/env bash
# Fail unless every tool of the per-landing checks is present
set -u
missing=0
for tool in verilator slang gatesyn poppy sby yosys eqy python3 make; do
  if command -v "$tool" >/dev/null; then
    echo "tool: $tool: $(command -v "$tool")"
  else
    echo "tool: $tool: missing" >&2
    missing=1
  fi
done
if ! python3 -c 'import numpy, yaml' 2>/dev/null; then
  echo "tool: python3 lacks numpy or yaml" >&2
  missing=1
fi
exit $missing
