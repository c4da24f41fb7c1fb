BUILD_DIR ?= $(CURDIR)/build
PYTHON ?= python3
SEED ?= 1
# One job a core, as far as the available memory holds a full-size module run
# (JOB_MIB) for each.
JOB_MIB ?= 2048
JOBS ?= $(shell awk -v cores=$$(nproc) -v job=$(JOB_MIB) '/^MemAvailable:/ { \
  jobs = int($$2 / 1024 / job); print (jobs < 1 ? 1 : jobs < cores ? jobs : cores) }' /proc/meminfo)
TESTS ?=
BACKEND ?= default

TOOLS_DIR := tools
BUILDS := 1h 2h
TOP_1h := ak_dcoh_1h
TOP_2h := ak_dcoh_2h
DESIGN_LIST_1h := rtl/ak_dcoh_1h.f
DESIGN_LIST_2h := rtl/ak_dcoh_2h.f
SIM_LIST := rtl/sim.f
MACRO_MODELS = $(sort $(wildcard rtl/macros/*.sv))
VERILATOR_WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers.slang
MODEL_SCRIPT := formal/protocol/run.sh
FORMAL_SCRIPT := formal/run.sh

include $(TOOLS_DIR)/tools.mk
include $(TOOLS_DIR)/synth.mk
include $(TOOLS_DIR)/pnr.mk

BUILD_THREADS ?= 2
TIMEOUT_SCALE ?= 1
SIM_HOOK := $(SIM_HOOK_$(BACKEND))
ifeq ($(SIM_HOOK),)
$(error BACKEND=$(BACKEND) names no simulator hook)
endif
RUNNER_BACKEND := --backend hook --sim-hook $(SIM_HOOK)
TEST_DIR := $(BUILD_DIR)/test$(if $(filter default,$(BACKEND)),,-$(BACKEND))

.PHONY: all lint elab test coverage unit-sv mutants model formal clean lint-waivers
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

all: lint elab test

# LINT
lint: lint-waivers $(addprefix lint-,$(BUILDS))

# Every waiver line needs a reason, on the line itself or in a comment
# directly above it.
lint-waivers:
	@for file in $(VERILATOR_WAIVERS) $(SLANG_WAIVERS); do \
	  test -f $$file || { echo "lint: $$file is missing"; exit 1; }; \
	  awk -v file=$$file ' \
	    /lint_off|^[ \t]*-W|--suppress/ && !/\/\/.*[A-Za-z]/ && !reason { \
	      print file ":" NR ": waiver without a reason"; bad = 1 } \
	    { reason = ($$0 ~ /^[ \t]*(\/\/|#)/) } \
	    END { exit bad }' $$file || exit 1; \
	done

$(addprefix lint-,$(BUILDS)): lint-%: lint-verilator-% lint-slang-%

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@command -v verilator > /dev/null || { echo "lint: verilator is not on PATH"; exit 1; }
	verilator --lint-only -Wall --timing --top-module $(TOP_$*) \
	  $(VERILATOR_WAIVERS) -f $(DESIGN_LIST_$*) -f $(SIM_LIST)
	@echo "lint $(TOP_$*): Verilator pass"

# slang exits 0 with warnings, so its closing line is read as well
$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@command -v slang > /dev/null || { echo "lint: slang is not on PATH"; exit 1; }
	@mkdir -p $(BUILD_DIR)/lint/$*
	@slang --top $(TOP_$*) --error-limit=0 -f $(SLANG_WAIVERS) \
	  -f $(DESIGN_LIST_$*) -f $(SIM_LIST) > $(BUILD_DIR)/lint/$*/slang.log 2>&1; \
	status=$$?; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(BUILD_DIR)/lint/$*/slang.log | \
	    grep -qx 'Build succeeded: 0 errors, 0 warnings'; then \
	  cat $(BUILD_DIR)/lint/$*/slang.log; \
	  echo "lint $(TOP_$*): slang failed (exit $$status)"; exit 1; \
	fi; \
	echo "lint $(TOP_$*): slang pass"

# SYNTHESIS ELABORATION
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call synthesis_lint,$(TOP_$*),$(DESIGN_LIST_$*),$(BUILD_DIR)/elab/$*)

# SIMULATION
test:
	$(PYTHON) dv/run_tests.py --build-dir $(TEST_DIR) --sim-hook $(SIM_HOOK) \
	  --build-threads $(BUILD_THREADS) --timeout-scale $(TIMEOUT_SCALE) \
	  --seed $(SEED) --jobs $(JOBS) --tests "$(TESTS)"

# COVERAGE
# The same tests with line and branch coverage, then the merged figures and
# the test plan's cover points against their minimums. The tops are built at
# the reduced sizes, which have the same lines and branches, and with the
# cover points of the test plan bound in.
COVERAGE_MIN ?= 90
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_SIZES := TRACKERS=64 FILTER_SETS=512

coverage:
	@rm -f $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/sampled.xml
	@$(call coverage_clean,$(COVERAGE_DIR))
	$(PYTHON) dv/run_tests.py --build-dir $(COVERAGE_DIR) --sim-hook $(COVERAGE_HOOK) \
	  --coverage --top-parameters "$(COVERAGE_SIZES)" --top-files dv/cover/cover.f --build-threads $(BUILD_THREADS) \
	  --timeout-scale $(TIMEOUT_SCALE) --seed $(SEED) --jobs $(JOBS) --tests "$(TESTS)"; status=$$?; \
	$(call coverage_merge,$(COVERAGE_DIR)) && \
	$(PYTHON) dv/coverage_report.py --build-dir $(COVERAGE_DIR) \
	  --exclusions dv/coverage_exclusions.tsv --test-plan doc/test_plan.rst \
	  --minimum $(COVERAGE_MIN) || exit 1; \
	exit $$status

# SYSTEMVERILOG UNIT BENCHES
unit-sv:
	SIM_SV=$(SV_SIM_HOOK) SIM_SEED=$(SEED) bash dv/unit/common/run.sh

# MUTANTS
# Units whose own tests pass have their rows of the mutant table run in CI.
MUTANT_UNITS ?= amo mem buffer regs tracker ingress egress filter snoop bias accel core

mutants:
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants $(RUNNER_BACKEND) \
	  --seed $(SEED) --jobs $(JOBS) --units "$(MUTANT_UNITS)"

# PROTOCOL MODEL
model:
	@test -f $(MODEL_SCRIPT) || { echo "model: $(MODEL_SCRIPT) is missing"; exit 1; }
	MODEL_BUILD_DIR=$(BUILD_DIR)/model bash $(MODEL_SCRIPT)

# FORMAL PROOFS
formal:
	@test -f $(FORMAL_SCRIPT) || { echo "formal: $(FORMAL_SCRIPT) is missing"; exit 1; }
	BUILD_DIR=$(BUILD_DIR)/formal JOBS=$(JOBS) bash $(FORMAL_SCRIPT)

clean:
	rm -rf $(BUILD_DIR)
