# LAYOUT
# Each unit of syn/units.mk is synthesized alone at the layout size, then
# placed and routed by the flow scripts of $(FLOW_HOME) with laypnr, and
# checked by syn/pnr_check.tcl. A unit's folder is $(PNR_DIR)/<unit>. The
# databases of the steps before the last are deleted once the unit is checked,
# because the larger units leave several gigabytes of them.
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CONFIG := $(CURDIR)/syn/config.mk
PNR_CHECK := $(CURDIR)/syn/pnr_check.tcl
PNR_ROUTER ?= $(shell command -v laypnr)
# Two units at a time, each on half of the cores, as far as 24 GiB holds
PNR_JOBS ?= 2
PNR_CORES ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))

include syn/units.mk

# The flow scripts' makefile is written for one job, and stops at its first
# failure, whatever the call of make pnr asked for.
PNR_FLOW = $(MAKE) --no-print-directory -j 1 --no-keep-going -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_HOME=$(CURDIR) DESIGN_NAME=$(PNR_MODULE_$*) \
  FLOW_VARIANT=$* WORK_HOME=$(PNR_DIR)/$*/flow OPENROAD_EXE=$(PNR_ROUTER) \
  NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_DIR)/$*/flow/results/asap7/$(PNR_MODULE_$*)/$*

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# Every unit runs even after a failure, and the table at the end names the
# units that did not pass.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_ROUTER)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	@failed=0; echo; echo "Layout of $(words $(PNR_UNITS)) units"; \
	for unit in $(PNR_UNITS); do \
	  report=$(PNR_DIR)/$$unit/pnr_check.txt; \
	  if [ -s $$report ] && grep -qx 'result           pass' $$report; then \
	    echo "  $$unit: pass"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "  $$unit: FAIL $$(grep '^result' $$report 2>/dev/null || echo '(no check report)')"; \
	  fi; \
	done; \
	echo "$$failed of $(words $(PNR_UNITS)) units failed"; test $$failed -eq 0

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(PNR_MODULE_$*)" || { echo "pnr: unit $* has no module"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	$(PYTHON) $(TOOLS_DIR)/synth.py --top $(PNR_MODULE_$*) \
	  --filelist $(DESIGN_LIST_2h) --exclude-list $(SIM_LIST) \
	  --sdc $(SYNTH_SDC) --out-dir $(PNR_DIR)/$*/synth --lib-dir $(SYNTH_LIB_DIR) \
	  $(addprefix --macro ,$(SYNTH_MACROS)) $(addprefix --param ,$(PNR_PARAMS_$*)) \
	  --threads $(PNR_CORES) --effort $(SYNTH_EFFORT) --timeout $(SYNTH_TIMEOUT) \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 5 $(PNR_DIR)/$*/synth.log; exit 1; }
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_DIR)/$*/synth/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) SYNTH_NETLIST_FILES=$(PNR_RESULTS)/1_2_yosys.v \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(PNR_FLOW) RUN_SCRIPT=$(PNR_CHECK) RUN_LOG_NAME_STEM=pnr_check run \
	  > $(PNR_DIR)/$*/check.log 2>&1; status=$$?; \
	cp $(PNR_DIR)/$*/flow/reports/asap7/$(PNR_MODULE_$*)/$*/pnr_check.txt $(PNR_DIR)/$*/ 2>/dev/null; \
	if [ -s $(PNR_DIR)/$*/pnr_check.txt ]; then cat $(PNR_DIR)/$*/pnr_check.txt; \
	else tail -n 20 $(PNR_DIR)/$*/check.log; fi; \
	find $(PNR_RESULTS) -name '[1-5]_*.odb' -delete; exit $$status
