# Layout of one unit top under the stock flow. The top, its synthesized netlist and the
# SDC are given on the make line (PNR_TOP, PNR_NETLIST, PNR_SDC).
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export SDC_FILE = $(PNR_SDC)
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

# timing at the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros of the RAM wrapper; their Liberty has one corner, which serves both
PNR_MACROS = fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram_256x64 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_512x8 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired to 20 ps of slack, not 0, because a path into a macro pin that met hold
# at repair missed it at BC once the routed wires were extracted.
export HOLD_SLACK_MARGIN = 20

# the derandomizer macro is 84 um tall, more than the side of a square core at 50 percent
ifeq ($(PNR_TOP),gt_rin)
  export CORE_UTILIZATION = 40
  export CORE_ASPECT_RATIO = 1.6
endif

# A smaller die shortens the clock tree, whose latency the input ports' hold has to cover. Once
# synthesis took the unit's own port delays, global routing stopped on congestion at a density
# of 0.65, and at 55 percent the hold repair ran out of buffers, so the cells are spread more
# thinly on the same die.
ifeq ($(PNR_TOP),gt_evb)
  export CORE_UTILIZATION = 60
  export PLACE_DENSITY = 0.60
endif

# A builder's write data into a block FIFO macro met hold by 20 ps at repair and missed it
# by 5.6 ps at BC once the routed wires were extracted. With the timed blocks the repair
# reached its buffer limit at 40 ps and the same path missed by 20.2 ps, so the repair aims
# at 60 ps and a second repair after the clock tree may use more buffers.
ifeq ($(PNR_TOP),gt_evb)
  export HOLD_SLACK_MARGIN = 60
  export HOLD_BUFFER_PERCENT = 40
endif

# The latency buffer's input ports need hold buffers for a clock tree of up to 615 ps at WC,
# and at 20 ps the repair reached its buffer limit with paths still short. With the
# registered descriptor, the read data of an L1A FIFO macro into the descriptor register
# then missed hold at WC by 13.4 ps at a margin of 10 ps, so the repair aims at 30 ps and
# a second repair after the clock tree may use more buffers.
ifeq ($(PNR_TOP),gt_l1b)
  export HOLD_SLACK_MARGIN = 30
  export HOLD_BUFFER_PERCENT = 40
endif

# the strip map and the FIR engines need more room for wires than 50 percent leaves
ifeq ($(PNR_TOP),gt_tpg)
  export CORE_UTILIZATION = 35
  export PLACE_DENSITY = 0.50
endif

# The timing unit is small, and its held outputs need more hold buffers than the repair's
# default share of 20 percent of the cells, so a second repair after the clock tree may add
# as many buffers as there are cells.
ifeq ($(PNR_TOP),gt_tcd)
  export HOLD_BUFFER_PERCENT = 100
endif

# The energies from gt_tpg enter gt_met straight into registers at the chip's minimum input
# delay, and their hold buffers outnumber the repair's default share of the cells.
ifeq ($(PNR_TOP),gt_met)
  export HOLD_BUFFER_PERCENT = 40
endif

# hooks
PNR_SCRIPTS := $(dir $(lastword $(MAKEFILE_LIST)))
export POST_CTS_TCL = $(PNR_SCRIPTS)post_cts.tcl
export PRE_FLOORPLAN_TCL = $(PNR_SCRIPTS)data_pins.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_SCRIPTS)data_pins.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SCRIPTS)signoff.tcl
