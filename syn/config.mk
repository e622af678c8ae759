# Layout of the product build on ASAP7, read by the OpenROAD flow scripts.
# The Makefile's pnr target sets PNR_TOP, PNR_NETLIST and PNR_SDC.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Slow corner for repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the wrappers in rtl/common
MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# The platform default of 10 um leaves the router room to reach the
# macros' M4 pins, with 2 um the pins at the edge of the register files
# could not be reached without spacing faults against their supply rails
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Hold is fixed at the fast corner with a small margin
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
