# Matrix slice of 4 x 8 regions, assembled from the region and column base macros
export DESIGN_NAME = sgr_matrix
export DESIGN_NICKNAME = slice
export VERILOG_TOP_PARAMS = REGION_COLS 4 REGION_ROWS 8 BUFFER_DEPTH 12 MAX_LATENCY 511 FINE_W 4

include $(dir $(DESIGN_CONFIG))../common.mk

# Macros from their own runs
# The macros are not in ADDITIONAL_LIBS because synthesis would then read
# their timing models before the RTL, and the parameters that the columns
# pass to each instance have no place on a liberty cell. Synthesis instead
# blackboxes them from their RTL, and region_macro.tcl checks the instances'
# parameters against the macro runs, drops them and links the instances to
# the timing models.
REGION_PARAMS := $(shell sed -n 's/^export VERILOG_TOP_PARAMS = //p' $(SGR_ROOT)/syn/pnr/region/config.mk)
BASE_PARAMS := $(shell sed -n 's/^export VERILOG_TOP_PARAMS = //p' $(SGR_ROOT)/syn/pnr/column_base/config.mk)
REGION_RESULTS = $(SGR_ROOT)/build/pnr/region/results/asap7/region/base
BASE_RESULTS = $(SGR_ROOT)/build/pnr/column_base/results/asap7/column_base/base
export SYNTH_BLACKBOXES = sgr_region sgr_column_base
export SGR_MACRO_PARAMS = sgr_region {$(REGION_PARAMS)} sgr_column_base {$(BASE_PARAMS)}
export SGR_MACRO_LIBS = $(REGION_RESULTS)/sgr_region_WC.lib $(BASE_RESULTS)/sgr_column_base_WC.lib
export SYNTH_CANONICALIZE_TCL = $(SGR_ROOT)/syn/pnr/slice/region_macro.tcl
export ADDITIONAL_LEFS = $(REGION_RESULTS)/sgr_region.lef $(BASE_RESULTS)/sgr_column_base.lef
export ADDITIONAL_GDS = $(REGION_RESULTS)/6_final.gds $(BASE_RESULTS)/6_final.gds
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_WC.lib \
  $(BASE_RESULTS)/sgr_column_base_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_BC.lib \
  $(BASE_RESULTS)/sgr_column_base_BC.lib

# Power grid over the macros, which bring their power out on M5
# That grid puts an M5 and M6 ring around the core, about 1.7 um wide, so the
# core starts 2 um inside the die.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

export SGR_ASYNC_INPUTS = i_disc*

# The TDC inputs are launched on the region's own clock tree
export SGR_MACRO_INPUTS = i_tdc_*
export SGR_MACRO_INPUT_LIBS = $(REGION_RESULTS)/sgr_region_WC.lib $(REGION_RESULTS)/sgr_region_BC.lib

# Macro placement
# Each column's regions are stacked in row order above its base, with
# channels between the stacks for the segment stages and the matrix logic.
# Left to the macro placer on a die sized by utilization, the regions of one
# column were packed 4 um apart in clusters up to 530 um from each other,
# which gave the record select and the clock tree wires of a millimetre.
export MACRO_PLACEMENT_TCL = $(SGR_ROOT)/syn/pnr/slice/region_place.tcl
export SGR_MACRO_COUNT = 36
export SGR_COLUMN_CHANNEL = 24
export SGR_REGION_GAP = 10
export SGR_BASE_BOTTOM = 10
export DIE_AREA = 0 0 412 760
export CORE_AREA = 2 2 410 758
export PLACE_DENSITY = 0.60

# Clock tree
# The macro models carry the insertion delay of each macro's own tree as
# min and max clock tree paths (the region's is 158 to 194 ps at WC), which
# write_timing_model takes from the routed macro. CTS therefore builds the
# macros' tree apart from the flops' and delays the flops' tree by that
# insertion delay, so that the macros' internal flops and ours see the same
# edge. We keep that default (no -no_insertion_delay).
# The H-tree stops splitting at 15 sinks a leaf, so a leaf net of the macros'
# tree ran to eight regions across about 110 x 210 um of resistive wire. In a
# test with 32 region macros that clocked the regions up to 356 ps apart at
# WC. CTS takes a lower leaf limit only from the fanout limit of the design,
# so we set one of 4 for the clock tree step alone, which took the spread to
# 106 ps. The flops' tree gets the same limit, at the cost of more buffers.
# The column flops sit in the channels between the stacks, away from the
# even grid of branch points that the H-tree assumes, so the tree is built
# on the flops without sink clustering and its branch buffers may land on a
# macro, from where detailed placement moves each to the nearest free site.
export CTS_ARGS = -repair_clock_nets -no_obstruction_aware
export SGR_CTS_LEAF_SINKS = 4
export PRE_CTS_TCL = $(SGR_ROOT)/syn/pnr/slice/cts_leaf_limit.tcl
export POST_CTS_TCL = $(SGR_ROOT)/syn/pnr/slice/cts_leaf_limit_lift.tcl

# Hold margin
# Detailed routing moves the wires of paths that CTS repaired to a few ps, so
# repair aims 10 ps above zero.
export HOLD_SLACK_MARGIN = 10
