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

# The placement halo of 10 um (the platform default) leaves the router room
# to reach the macros' M4 pins. The rows, and so the M1 and M2 supply rails
# with their stacked vias up to the M5 stripes, stop at the same distance, so
# no supply via stands in the channel in front of the pins.
export MACRO_PLACE_HALO = 10 10
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 10
# After macro placement every macro is shifted so that no M5 stripe runs
# along its pin edge, and the power grid is checked for metal there
LAYOUT_DIR := $(dir $(abspath $(DESIGN_CONFIG)))
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)macro_place.tcl
export POST_PDN_TCL = $(LAYOUT_DIR)pdn_check.tcl
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Hold repair works on the worst corner, BC, with the parasitics of global
# routing, and detailed routing took up to 14 ps off that on clean nets.
# With 40 ps a write-data pin of a wc_rx_dispatch register file, whose
# partner pins had router faults, still missed by 1.7 ps at BC. With 80 ps
# every clock keeps at least 67 ps at BC, at the cost of about 50,000 hold
# buffers and core setup slack going from 316 to 169 ps at WC.
export HOLD_SLACK_MARGIN ?= 80
export SETUP_SLACK_MARGIN ?= 0

# Detailed routing with the default seed left two end-of-line spacing faults
# on M5 between two nets of the time I/O unit. Seed 7 routes clean.
export OR_SEED ?= 7
