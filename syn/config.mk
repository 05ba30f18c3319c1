# Layout settings for OpenROAD-flow-scripts on ASAP7
#
# One unit is laid out at a time from the synthesized netlist. The caller sets
# DESIGN_NAME and SYNTH_NETLIST_FILES.

export PLATFORM = asap7
export DESIGN_NAME ?= pnp_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))pnp_top.sdc

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros behind the RAM wrappers; their Liberty has one corner, used at both
MACROS = fakeram_256x128 fakeram_256x64 fakeram7_256x256 fakeram7_64x256 \
         fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair at the fast corner leaves a small margin
export HOLD_SLACK_MARGIN = 5

# Settings of one unit (floorplan, macro placement, density), where it has any
-include $(dir $(DESIGN_CONFIG))$(DESIGN_NAME).mk
