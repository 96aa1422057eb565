# ASAP7 synthesis of abt_top or of one unit
export PLATFORM            = asap7
export DESIGN_NAME        ?= abt_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)

SYN_DIR                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR                  := $(abspath $(SYN_DIR)/..)

# run_synth.sh points these at its copy of the sources
SOURCE_DIR                ?= $(REPO_DIR)
FILE_LIST                 ?= $(SOURCE_DIR)/rtl/abt_top.f

export VERILOG_FILES       = $(addprefix $(SOURCE_DIR)/,$(shell grep -v '^\s*\(#\|$$\)' $(FILE_LIST)))
export SDC_FILE            = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export SYNTH_HIERARCHICAL  = 0

# Macros
MACROS                     = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO    = 2 2

# Hold repair runs on estimated parasitics. Paths into flops and ports came out
# up to 12 ps worse after extraction, so repair aims 25 ps over zero.
export HOLD_SLACK_MARGIN   = 25

# Macro hold margin
# CTS balances the macro clock branch against a register clock latency that
# the estimate puts about 50 ps too high, so hold into macro pins came out 40
# to 62 ps worse after extraction than the repair saw. The repairs after CTS
# and after global routing therefore aim 50 ps higher at macro pins.
export MACRO_HOLD_MARGIN     = 50
export PRE_CTS_TCL           = $(SYN_DIR)/macro_hold_on.tcl
export POST_CTS_TCL          = $(SYN_DIR)/macro_hold_off.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/macro_hold_on.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/macro_hold_off.tcl

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.5

# Layout build (make pnr)
# The full block is far past what the flow can place and route on this
# machine, so make pnr lays out abt_top with fewer cells and streams.
# Slang sets only the parameters that the top has, so a submodule with
# NumCells (abt_egate_queue) gets the layout size as well.
DESIGN_WORDS               = $(subst _, ,$(DESIGN_NAME))
DESIGN_UNIT                = $(word 1,$(DESIGN_WORDS))_$(word 2,$(DESIGN_WORDS))

ifeq ($(LAYOUT_SIZES),1)
export VERILOG_TOP_PARAMS  = NumCells 512 NumSlots 2048 NumStreams 16
# seq keeps all 256 streams: its state RAM then maps onto macros, and
# at 16 streams the same state in flops makes the unit larger.
ifeq ($(DESIGN_UNIT),abt_seq)
export VERILOG_TOP_PARAMS  = NumStreams 256
endif
# Every laid-out unit keeps 40%, which is tall enough for the 167 um
# 2048x39 macro where the unit holds several of them or has a tall core.
# abt_top and abt_egate whole, which make pnr does not lay out, hold many
# macros and take 12%. At 12% a unit's die was 300 to 540 um wide, its
# register clock arrived up to 670 ps after the clk port, and the hold
# chains behind its input ports ran past the repair's buffer limit.
LOW_UTILIZATION_DESIGNS    = abt_top abt_egate
ifneq ($(filter $(DESIGN_NAME),$(LOW_UTILIZATION_DESIGNS)),)
export CORE_UTILIZATION    = 12
endif
# abt_egate_queue is nearly all macro area. A core of aspect ratio 1.2
# (153 by 183 um) is taller than its macros, and its clock reaches the
# root buffer in 13 ps, against 92 ps on the 304 um die it had at 12%.
ifeq ($(DESIGN_NAME),abt_egate_queue)
export CORE_ASPECT_RATIO   = 1.2
endif
# csr's first layout under the slew check left 14 pins up to 6 ps past the
# 320 ps slew limit after extraction, so its repair aims 10% inside the
# slew and load limits.
ifeq ($(DESIGN_NAME),abt_csr)
export SLEW_MARGIN         = 10
export CAP_MARGIN          = 10
endif
# With a 2 um halo the macro placer leaves a 1 um channel between bufm's
# macros that the power grid cannot fill, and the floorplan stops.
ifeq ($(DESIGN_NAME),abt_bufm)
export MACRO_PLACE_HALO    = 5 5
# At 12% bufm's clock tree spans a 536 um die, every input port and rst_n
# needs about 800 ps of hold delay, and the repair stops at its buffer
# limit. Its ten macros fit a core at 40%. The pin placer put clk in a
# corner of the die, so we fix it at the middle of the bottom edge, nearer
# the root of the register tree. Its repair after CTS still adds about
# 15,400 hold buffers, past the default limit of 20% of the instances.
export IO_CONSTRAINTS      = $(SYN_DIR)/clock_pin_bottom.tcl
export HOLD_BUFFER_PERCENT = 50
export PRE_CTS_TCL         = $(SYN_DIR)/hold_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffer_limit.tcl
endif
# Nearly every flop of abt_egate_select loads a port through one or two
# gates, and the ports' 56 ps minimum delay is taken from the ideal clock,
# while the flops' clock comes about 160 ps later at WC. Its hold repair
# needs about 2,600 buffers, past the default limit of 20% of the instances,
# so the hook raises that limit to 40%. Clusters of 70 sinks take one branch
# level out of the clock tree, which saves about 15 ps of insertion delay
# and some 400 of those buffers.
ifeq ($(DESIGN_NAME),abt_egate_select)
export CTS_CLUSTER_SIZE      = 70
export CTS_CLUSTER_DIAMETER  = 100
export HOLD_BUFFER_PERCENT   = 40
export PRE_CTS_TCL           = $(SYN_DIR)/hold_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/hold_buffer_limit.tcl
endif
# hold's five 2048x39 macros fit its 232 um core at 40%. The clock still
# reaches the registers 250 to 300 ps after the port at the fast corner,
# against the 56 ps minimum input delay. Padding every input path takes
# about 10,000 buffers after CTS, more than the default limit of 20% of the
# instances, so repair may add up to 40%.
ifeq ($(DESIGN_NAME),abt_hold)
export HOLD_BUFFER_PERCENT   = 40
export PRE_CTS_TCL           = $(SYN_DIR)/hold_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/hold_buffer_limit.tcl
endif
# stamp's one macro sets only the core height, so its core is tall and
# narrow. The square core of 12% made detailed routing take close to 9 GB.
ifeq ($(DESIGN_NAME),abt_stamp)
export CORE_ASPECT_RATIO   = 3
endif
endif
