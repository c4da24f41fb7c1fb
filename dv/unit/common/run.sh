#!/usr/bin/env bash
set -euo pipefail

if [[ -z "${SIM_SV:-}" ]]; then
  echo "run.sh: SIM_SV is not set. It must name the simulator wrapper (see tools/)," >&2
  echo "which reads SIM_FILELIST, SIM_TOPLEVEL, SIM_SEED and SIM_WORKDIR." >&2
  exit 2
fi

repo=$(cd "$(dirname "$0")/../../.." && pwd)
status=0

for top in tb_ak_fifo tb_ak_secded; do
  log=$(mktemp)
  if SIM_FILELIST="dv/unit/common/$top.f" SIM_TOPLEVEL="$top" SIM_SEED="${SIM_SEED:-1}" \
    SIM_WORKDIR="$repo" $SIM_SV > "$log" 2>&1 && grep -q "^$top: PASS" "$log"; then
    echo "PASS $top"
  else
    cat "$log"
    echo "FAIL $top"
    status=1
  fi
  rm -f "$log"
done

exit $status
