# Layout settings for every unit run: the make target sets PNR_TOP (the RTL
# module), PNR_NAME (the run's name), PNR_NETLIST and PNR_MACROS and calls the
# flow with this file.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(or $(PNR_NAME),$(PNR_TOP))

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(SYN_DIR)mk_engine.sdc)

# Two corners, every step and report at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the unit, by name
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. The units have thousands of ports, so the die is
# sized for pins on every track rather than for cell area.
export CORE_UTILIZATION ?= 30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The route of datapath 0 is mostly selects between its 21,927 ports and has
# 2,102 um2 of cells. At 30 % its die offers 7,188 pin places on M4 and M5.
# With those two layers alone its die needed 3 % and a side of 269 um, and
# the select trees of the route copies that crossed it missed setup by
# 4.5 ps at WC. Pins on M6 and M7 as well let it take 8 %.
ifeq ($(PNR_TOP),mk_dp_route)
export CORE_UTILIZATION = 8
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Datapath 1's feed and the store select are small for their ports as well.
# The store select's 3,085 pins found 1,964 places on M4 and M5 of its die at
# 30 %, so both take pins on M6 and M7 and 20 %.
ifneq ($(filter $(PNR_TOP),mk_dp1_route mk_store_select),)
export CORE_UTILIZATION = 20
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# The margin keeps hold met at the fast corner after extraction
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0

# The scratchpad's clock tree drives 36 RAM macros and reaches its registers
# after about 290 ps at the slow corner, twice the delay of the other units,
# so each of its 3,137 registered inputs needs close to 200 ps of hold buffers
# against the 100 ps early input delay. The stock repair stops at 20 % added
# buffers, well short of that, so the scratchpad repairs hold once more after
# the clock tree and after global routing with the cap lifted.
#
# The DMA's write path is in the same position. Its tree reaches the sinks
# after 175 to 397 ps at the slow corner, and the point FIFO's macros and the
# AXI handshake registers take their data straight from the ports. With the
# stock cap the repair stopped at 7,655 buffers after the clock tree and
# 9,186 after global routing and left hold short by 78 ps at WC.
#
# The DMA's read path reaches its registers after 570 ps on average at the
# slow corner, down a tree among 96 macros. With the stock cap both repairs
# stopped and left its input registers short of hold by 76 ps at WC.
#
# The route of datapath 0 registers 4,168 bits straight from its ports, and
# its tree crosses the die that its pins need, reaching them after 264 to
# 269 ps at the slow corner. With the stock cap the repair after the tree
# stopped at 7,650 buffers with hold 159 ps short, and a layout on the larger
# die with the stock repairs alone ended 180 ps short at WC and 72 ps at BC.
#
# Datapath 1's feed is the same: 2,120 registers loaded from its ports, a tree
# of about 146 ps, and with the stock repairs alone hold 7.2 ps short at WC
# after the repair reached its cap.
ifneq ($(filter $(PNR_TOP),mk_spm mk_dma_wr mk_dma_rd mk_dp_route mk_dp1_route),)
export HOLD_BUFFER_PERCENT = 100
export HOLD_CTS_TCL = $(abspath $(SYN_DIR)hold_cts.tcl)
export POST_GLOBAL_ROUTE_TCL = $(abspath $(SYN_DIR)hold_grt.tcl)
endif

# The twiddle generator repairs hold after the tree only once the port clock
# follows it, or the route's late inputs look early and get hold buffers on
# their long paths. The setup margin is for the slack that detailed routing
# takes, which it does not fully cover on this unit.
ifeq ($(PNR_TOP),mk_twg)
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_BUFFER_PERCENT = 20
export HOLD_CTS_TCL = $(abspath $(SYN_DIR)hold_cts.tcl)
export SETUP_SLACK_MARGIN = 50
endif

# The late port delays follow the clock tree once it is built, and the extra
# hold repair above runs from the same step
export POST_CTS_TCL = $(abspath $(SYN_DIR)io_latency.tcl)

# Sign-off figures read by the report script
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)signoff.tcl)
