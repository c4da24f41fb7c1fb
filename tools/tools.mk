# SIMULATOR
# dv/run_tests.py calls the hook once per test module.
SIM_HOOK := $(TOOLS_DIR)/cocotb_sim.sh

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
