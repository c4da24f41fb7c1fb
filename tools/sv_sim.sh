#!/usr/bin/env bash
set -euo pipefail

for name in SIM_FILELIST SIM_TOPLEVEL SIM_WORKDIR SIM_SEED; do
  if [[ -z "${!name:-}" ]]; then
    echo "sv_sim.sh: $name is not set" >&2
    exit 2
  fi
done

if ! command -v poppy > /dev/null; then
  echo "sv_sim.sh: poppy is not on PATH" >&2
  exit 2
fi

cd "$SIM_WORKDIR"
exec poppy sim -f "$SIM_FILELIST" --top "$SIM_TOPLEVEL" --seed "$SIM_SEED"
