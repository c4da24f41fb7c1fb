# SIMULATOR
# dv/run_tests.py calls a hook once per design to build it and once per test
# module to run it. BACKEND=verilator picks Verilator, which also counts line
# and branch coverage.
SIM_HOOK_default := $(TOOLS_DIR)/cocotb_sim.sh
SIM_HOOK_verilator := $(TOOLS_DIR)/verilator_sim.sh
COVERAGE_HOOK := $(SIM_HOOK_verilator)

# Self-checking SystemVerilog benches without cocotb
SV_SIM_HOOK := $(TOOLS_DIR)/sv_sim.sh

# SYNTHESIS LINT
# Arguments: top, file list, output folder. Macro models are read as trusted
# black boxes because the design lists leave them out.
define synthesis_lint
$(PYTHON) $(TOOLS_DIR)/elab_check.py --top $(1) --filelist $(2) \
  --out-dir $(3) --threads $(ELAB_THREADS) \
  $(foreach model,$(MACRO_MODELS),--model $(model) --blackbox $(basename $(notdir $(model))))
endef

ELAB_THREADS ?= 2

# COVERAGE MERGE
# Argument: coverage folder. coverage_clean drops the counts of earlier runs,
# so that the figures belong to one run.
define coverage_clean
find $(1) -name coverage.dat -delete 2> /dev/null || true
endef

# Argument: coverage folder. Joins every job's coverage.dat into merged.dat
# and an lcov file, merged.info, for dv/coverage_report.py.
define coverage_merge
command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not on PATH"; exit 1; }; \
files=$$(find $(1) -name coverage.dat | sort); \
test -n "$$files" || { echo "coverage: no coverage.dat under $(1)"; exit 1; }; \
verilator_coverage --write $(1)/merged.dat $$files && \
verilator_coverage --write-info $(1)/merged.info $(1)/merged.dat
endef
