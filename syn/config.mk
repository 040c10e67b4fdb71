ABT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ABT_MACROS := fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x34

export PLATFORM = asap7
export DESIGN_NAME = abt_top
export DESIGN_NICKNAME = abt_top

export VERILOG_FILES = $(addprefix $(ABT_ROOT)/,$(filter %.sv,$(shell sed -e 's@//.*@@' $(ABT_ROOT)/rtl/abt.f)))
export VERILOG_INCLUDE_DIRS = $(ABT_ROOT)/rtl/include
export SDC_FILE = $(ABT_ROOT)/syn/abt_top.sdc

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(ABT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# With 2 um the router left spacing faults and shorts at the pin edge of a register file.
export MACRO_PLACE_HALO = 4 4
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
# The register file's ports outnumber the pin slots on every second track of its die.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The router leaves shorts and spacing faults on M4 along the pins of the canceller sum's register
# files on a dense die, and where the macro placer sets two of them with their pin edges facing
# one channel, so they are placed by hand with their pins towards the core. The stack needs a
# core over 118 um high.
ifeq ($(DESIGN_NAME),abt_ecsum)
export MACRO_PLACE_HALO = 8 8
export CORE_UTILIZATION = 24
export MACRO_PLACEMENT_TCL = $(ABT_ROOT)/syn/ecsum_macros.tcl
endif

# TIMING REPAIR
# Hold is repaired with 10 ps in hand, because detailed routing can take a few ps back after
# the last repair.
export HOLD_SLACK_MARGIN = 10
# Detailed routing took more ps back in some units. With 10 ps the transform unit kept 1.7 ps,
# into a word of a TX window, and the receive equalizer missed by 3.1 ps between two registers
# of a DFE delay line.
ifneq ($(filter $(DESIGN_NAME),abt_xform abt_rxeq),)
export HOLD_SLACK_MARGIN = 15
endif
# With 15 ps the filter bank kept 3.1 ps between two of its registers at the fast corner, and
# the snapshot store was 0.3 ps short on a register to res_o.
ifneq ($(filter $(DESIGN_NAME),abt_fbank abt_snap),)
export HOLD_SLACK_MARGIN = 20
endif
# Hold buffers on the filter bank's shared register-file address nets broke the slew limit.
# With the 18-bit output spectra, global routing of the filter bank found 1,531 nets to cross
# one edge of the core beside its ports with 1,101 tracks there at 40 % utilization.
ifeq ($(DESIGN_NAME),abt_fbank)
export POST_GLOBAL_ROUTE_TCL = $(ABT_ROOT)/syn/post_grt.tcl
export CORE_UTILIZATION = 35
endif
export POST_CTS_TCL = $(ABT_ROOT)/syn/post_cts.tcl
