# Guava-NTB layout settings for ASAP7

export PLATFORM = asap7
export DESIGN_NAME = gva_bridge
export DESIGN_NICKNAME = gva_bridge

# Netlist from synthesis and constraints
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
ifeq ($(strip $(GVA_NETLIST)),)
  $(error GVA_NETLIST must name the synthesized netlist of gva_bridge)
endif
export SYNTH_NETLIST_FILES = $(abspath $(GVA_NETLIST))
export SDC_FILE = $(LAYOUT_DIR)/gva.sdc

# RAM and register-file macros
LAYOUT_MACROS = fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Keep the platform's 10 um halo, because the register files carry about 200 M4 pins along one edge
# and a 2 um gap in front of them left the router no room. The lower utilization pays for the halos.
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, both with the macro libraries
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair aims 10 ps above zero slack
# Detailed routing changes the parasitics after the last repair, which left reg-to-reg hold paths
# 1.7 ps short at the fast corner without the margin.
export HOLD_SLACK_MARGIN ?= 10

# Timing repair keeps the logic and pin order of synthesis, so that the routed netlist stays
# close to the synthesized one for the equivalence check
export SKIP_PIN_SWAP = 1

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
