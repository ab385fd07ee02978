# Layout of klatovy_ldpc, or of one unit with DESIGN_NAME set, on ASAP7
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(SYN_DIR)macros.mk

export PLATFORM = asap7
export DESIGN_NAME ?= klatovy_ldpc
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)klatovy_ldpc.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export LAYER_PARASITICS_FILE = $(SYN_DIR)parasitics.tcl

# Macros and both corners, the slow one leading
export ADDITIONAL_LEFS = $(foreach macro,$(ASAP7_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ASAP7_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(SYN_DIR)macro_snap.tcl
export GDS_ALLOW_EMPTY = fake.*
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl

# The repair after the clock tree runs in the hook, once the port delays refer to the
# registers that the tree reaches first and last
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)port_reference.tcl

# Pins on every track, because kl_regs alone has more ports than a die of its
# area has places for at every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60

# Per-unit settings, each with its reason

# kl_layer_front has 20,961 pins, which need a die perimeter of about 1,010 um with a pin
# on every track. At 17 % its die has about 1,020 um.
ifeq ($(DESIGN_NAME),kl_layer_front)
export CORE_UTILIZATION = 15
endif

# kl_dma at 45 % ended with 3 router DRC violations. At 40 % the RTL without the
# write-port bubble left 3 violations at a slot RAM pin whose driver was placed across
# the macro, so we give the placer more room.
ifeq ($(DESIGN_NAME),kl_dma)
export CORE_UTILIZATION = 35
endif

# kl_ratematch at a 2 um halo put a staging tile's pin column 2 um from the next
# tile and ended with 23 router DRC violations at those pins. At 5 um and 45 % it
# still left 23 M4 shorts and end-of-line violations at the same pins, so we give the
# tiles a 10 um halo and the placer a larger die.
ifeq ($(DESIGN_NAME),kl_ratematch)
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 10 10
endif

# kl_regs at a 2 um halo left 17 router DRC violations at the pin columns of two
# entry RAM tiles, where M4 wires ended next to the tiles' supply rails
ifeq ($(DESIGN_NAME),kl_regs)
export MACRO_PLACE_HALO = 5 5
endif

# kl_layer_back has 29,635 pins, which need a die perimeter of 1,422 um with a pin on every
# track. At 13 % its die has 1,367 um.
ifeq ($(DESIGN_NAME),kl_layer_back)
export CORE_UTILIZATION = 11
endif

# Without a skew limit kl_layer_mem's 288 macros are clocked 330 ps before its registers,
# and every register-to-macro path then needs that much hold padding
ifeq ($(DESIGN_NAME),kl_layer_mem)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 40

# With message half C kl_layer_mem has 432 macros and 21,592 pins. At 45 % and a 2 um halo
# the macro columns along the die edge left fewer tracks than the nets crossing them needed,
# and global routing ended with 76,699 tracks of overflow.
export CORE_UTILIZATION = 35
export MACRO_PLACE_HALO = 5 5
endif

# kl_vnu_dec's last hold repair left one input at BC 0.2 ps short after detailed routing,
# with 21,629 hold buffers. The repairs aim 5 ps past zero so that routing keeps them met.
ifeq ($(DESIGN_NAME),kl_vnu_dec)
export HOLD_SLACK_MARGIN = 5
endif
