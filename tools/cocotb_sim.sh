#!/usr/bin/env bash
set -euo pipefail

# Poppy compiles and runs in one step, so there is nothing to build ahead.
if [[ ${SIM_STEP:-run} == build ]]; then
  exit 0
fi

for name in SIM_PYTHON SIM_FILELIST SIM_TOPLEVEL SIM_WORKDIR SIM_SEED; do
  if [[ -z "${!name:-}" ]]; then
    echo "cocotb_sim.sh: $name is not set" >&2
    exit 2
  fi
done

if ! command -v poppy > /dev/null; then
  echo "cocotb_sim.sh: poppy is not on PATH" >&2
  exit 2
fi

# COCOTB LIBRARIES
# Poppy loads cocotb through the Icarus flavour of its VPI library.
vpi_library=$("$SIM_PYTHON" -m cocotb_tools.config --lib-name-path vpi icarus)
libpython=$("$SIM_PYTHON" -m cocotb_tools.config --libpython)
entry_point=$("$SIM_PYTHON" -m cocotb_tools.config --pygpi-entry-point)
export PYGPI_PYTHON_BIN="$SIM_PYTHON"
export GPI_USERS="${libpython};${entry_point}"

# COMMAND LINE
arguments=(sim -f "$SIM_FILELIST" --top "$SIM_TOPLEVEL" --seed "$SIM_SEED"
  --timescale 1ns/1ps -vpi "$vpi_library")
if [[ -n "${SIM_COVERAGE:-}" ]]; then
  echo "cocotb_sim.sh: poppy counts no line or branch coverage" >&2
  exit 2
fi
# Registers of the design start from values drawn from the seed, not from X.
if [[ -n "${SIM_RANDOM_START:-}" ]]; then
  arguments+=(--two-state="random:$SIM_SEED" --two-state-module "$SIM_RANDOM_START")
fi
for define in ${SIM_DEFINES:-}; do
  arguments+=(-D "$define")
done
for parameter in ${SIM_PARAMETERS:-}; do
  arguments+=(-G "$parameter")
done

cd "$SIM_WORKDIR"
echo "poppy ${arguments[*]}"
exec poppy "${arguments[@]}"
