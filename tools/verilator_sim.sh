#!/usr/bin/env bash
set -euo pipefail

for name in SIM_STEP SIM_PYTHON SIM_FILELIST SIM_TOPLEVEL SIM_BUILD SIM_WORKDIR SIM_SEED; do
  if [[ -z "${!name:-}" ]]; then
    echo "verilator_sim.sh: $name is not set" >&2
    exit 2
  fi
done

if ! command -v verilator > /dev/null; then
  echo "verilator_sim.sh: verilator is not on PATH" >&2
  exit 2
fi

config() {
  "$SIM_PYTHON" -m cocotb_tools.config "$@"
}

# BUILD
# One build serves every job with the same files, top, parameters and
# defines. The C++ is split into many files, which are not grouped again, and
# compiled at -O1 (-O0 for the code that runs once), because a full-size top
# at the default level took 28 minutes in one compiler process.
# -march=native is never used, since GCC 12.2 miscompiles under it on some
# hosts.
if [[ $SIM_STEP == build ]]; then
  library_dir=$(config --lib-dir)
  arguments=(--cc --exe --build -j "${SIM_BUILD_THREADS:-2}"
    --Mdir "$SIM_BUILD" --top-module "$SIM_TOPLEVEL" --prefix Vtop -o Vtop
    --vpi --public-flat-rw --timing --assert --timescale 1ns/1ps -Wno-fatal
    --x-assign unique --x-initial unique
    --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
    -LDFLAGS "-Wl,-rpath,$library_dir -L$library_dir -lcocotbvpi_verilator"
    -f "$SIM_FILELIST")
  if [[ -n "${SIM_COVERAGE:-}" ]]; then
    arguments+=(--coverage-line --coverage-user)
  fi
  for define in ${SIM_DEFINES:-}; do
    arguments+=("-D$define")
  done
  for parameter in ${SIM_PARAMETERS:-}; do
    arguments+=("-G$parameter")
  done
  arguments+=("$(config --share)/lib/verilator/verilator.cpp")
  mkdir -p "$SIM_BUILD"
  echo "verilator ${arguments[*]}"
  exec verilator "${arguments[@]}"
fi

# RUN
# Every register and memory starts from values drawn from the seed.
export PYGPI_PYTHON_BIN="$SIM_PYTHON"
export GPI_USERS="$(config --libpython);$(config --pygpi-entry-point)"
export COCOTB_TRUST_INERTIAL_WRITES=1
arguments=(+verilator+rand+reset+2 "+verilator+seed+$SIM_SEED")
if [[ -n "${SIM_COVERAGE:-}" ]]; then
  arguments+=("+verilator+coverage+file+$SIM_WORKDIR/coverage.dat")
fi
cd "$SIM_WORKDIR"
echo "$SIM_BUILD/Vtop ${arguments[*]}"
exec "$SIM_BUILD/Vtop" "${arguments[@]}"
