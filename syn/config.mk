# Layout of one build at reduced size (64 trackers, 512 filter sets) on
# ASAP7. The caller sets DESIGN_NAME, SYNTH_NETLIST_FILES (the synthesized
# netlist of the same sizes) and DESIGN_HOME (the repository root).
export PLATFORM = asap7
export DESIGN_NAME ?= ak_dcoh_1h
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_TOP_PARAMS = TRACKERS 64 FILTER_SETS 512

export SDC_FILE = $(DESIGN_HOME)/syn/ak_dcoh.sdc

# RAM MACROS
# Every macro that the RAM wrappers can choose. Unused ones cost nothing.
RAM_MACROS = fakeram_32x46 fakeram7_64x256 fakeram7_128x64 fakeram_256x64 \
  fakeram_256x128 fakeram7_256x256 fakeram7_2048x39 fakeregfile_32x46 \
  fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup is closed at the slow corner and hold at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100
