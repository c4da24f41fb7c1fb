#!/usr/bin/env bash
set -euo pipefail

# The simulator, synthesis and the formal tools come with the machine image and cannot be installed by CI.
missing=0
for tool in verilator slang sby yosys poppy gatesyn; do
  if ! command -v "$tool" > /dev/null; then
    echo "check_tools.sh: $tool is not on PATH" >&2
    missing=1
  fi
done
exit $missing
