# Layout of one unit at the layout size on ASAP7. The caller sets
# DESIGN_NAME (the unit's module), FLOW_VARIANT (the unit's name in
# syn/units.mk), SYNTH_NETLIST_FILES (the unit synthesized alone) and
# DESIGN_HOME (the repository root).
export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SDC_FILE = $(DESIGN_HOME)/syn/ak_dcoh.sdc

# RAM MACROS
# Every macro that the RAM wrappers can choose. Unused ones cost nothing.
RAM_MACROS = fakeram_32x46 fakeram7_64x256 fakeram7_128x64 fakeram_256x64 \
  fakeram_256x128 fakeram7_256x256 fakeram7_2048x39 fakeregfile_32x46 \
  fakeregfile_64x64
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
export POST_CTS_TCL = $(DESIGN_HOME)/syn/hold_repair.tcl

# UNIT FLOORPLANS
# A unit with far more ports than cells needs a larger outline for its pins.
ifeq ($(FLOW_VARIANT),bias_split)
export CORE_UTILIZATION = 25
endif
