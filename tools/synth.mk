# SYNTHESIS
# Full-size synthesis of each build at the slow corner, with the RAMs as
# platform macros. Reports go to $(SYNTH_DIR)/<build>/summary.txt.
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_SDC ?= syn/ak_dcoh.sdc
SYNTH_PARAMS ?= TRACKERS=256 FILTER_SETS=4096
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium
SYNTH_TIMEOUT ?= 3600
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS = $(basename $(notdir $(MACRO_MODELS)))

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(PYTHON) $(TOOLS_DIR)/synth.py --top $(TOP_$*) \
	  --filelist $(DESIGN_LIST_$*) --exclude-list $(SIM_LIST) \
	  --sdc $(SYNTH_SDC) --out-dir $(SYNTH_DIR)/$* --lib-dir $(SYNTH_LIB_DIR) \
	  $(addprefix --macro ,$(SYNTH_MACROS)) $(addprefix --param ,$(SYNTH_PARAMS)) \
	  --threads $(SYNTH_THREADS) --effort $(SYNTH_EFFORT) --timeout $(SYNTH_TIMEOUT)
