# Guava-NTB layout settings for ASAP7

# One config for every unit of syn/layout_units.txt: GVA_TOP names the unit's top module and
# GVA_LABEL the build, for units that are built twice with different parameters.
export PLATFORM = asap7
ifeq ($(strip $(GVA_TOP)),)
  $(error GVA_TOP must name the top module of the unit to lay out)
endif
export DESIGN_NAME = $(GVA_TOP)
export DESIGN_NICKNAME = $(if $(strip $(GVA_LABEL)),$(GVA_LABEL),$(GVA_TOP))

# Netlist from synthesis and constraints
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
ifeq ($(strip $(GVA_NETLIST)),)
  $(error GVA_NETLIST must name the synthesized netlist of the unit)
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
# At 40 % the hold repair of gva_seal, which holds 137 macros, found the rows packed where 2,905 of
# its fixes wanted cells, and left -16.4 ps at BC; at 30 % it met hold.
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pins on every track of M4 and M6 (horizontal) and M5 and M7 (vertical)
# A unit laid out alone has many ports for its size, and those of a small unit need not fit on
# every second track of M4 and M5 around a die of its area.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The platform bars every cell of under one unit of drive (*xp*), which bars its hold buffers
# HB1xp67 to HB4xp67 too. These are allowed back, so that a hold path takes one slow buffer where
# it would take several BUFx2. The other weak cells stay barred.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* \
  X*xp*_ASAP7* HAxp*_ASAP7* SDF* ICG*

# Hold repair may insert buffers up to this share of the cells, in percent (layout_hook.tcl)
export HOLD_BUFFER_PERCENT ?= 100
export LAYOUT_HOOK_TCL = $(LAYOUT_DIR)/layout_hook.tcl

# Hold repair aims 10 ps above zero slack
# Detailed routing changes the parasitics after the last repair, which left reg-to-reg hold paths
# 1.7 ps short at the fast corner without the margin.
export HOLD_SLACK_MARGIN ?= 10

# Timing repair keeps the logic and pin order of synthesis, so that the routed netlist stays
# close to the synthesized one for the equivalence check
export SKIP_PIN_SWAP = 1

# Sign-off figures after the final report, and the slacks of each corner timed alone
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
export SIGNOFF_CORNER_TCL = $(LAYOUT_DIR)/signoff_corner.tcl
