# Matrix slice of 4 x 8 regions, each region placed as the hardened macro
export DESIGN_NAME = sgr_matrix
export DESIGN_NICKNAME = slice
export VERILOG_TOP_PARAMS = REGION_COLS 4 REGION_ROWS 8 BUFFER_DEPTH 12 MAX_LATENCY 511

include $(dir $(DESIGN_CONFIG))../common.mk

# Region abstract from the region run
# The region is not in ADDITIONAL_LIBS because synthesis would then read its
# timing model before the RTL, and the parameters that the columns pass to
# each region instance have no place on a liberty cell. Synthesis instead
# blackboxes the region from its RTL, and region_macro.tcl drops the
# parameters and links the instances to the timing model.
REGION_RESULTS = $(SGR_ROOT)/build/pnr/region/results/asap7/region/base
export SGR_REGION_LIB = $(REGION_RESULTS)/sgr_region_WC.lib
export SYNTH_BLACKBOXES = sgr_region
export SYNTH_CANONICALIZE_TCL = $(SGR_ROOT)/syn/pnr/slice/region_macro.tcl
export ADDITIONAL_LEFS = $(REGION_RESULTS)/sgr_region.lef
export ADDITIONAL_GDS = $(REGION_RESULTS)/6_final.gds
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_BC.lib

# Power grid over the region macros, which bring their power out on M5
# That grid puts an M5 and M6 ring around the core, about 1.7 um wide, so the
# core starts 2 um inside the die.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

export SGR_ASYNC_INPUTS = i_disc*

# Region placement
# Each column's regions are stacked in row order, with channels between the
# stacks for the columns' own logic and the matrix logic below them. Left to
# the macro placer on a die sized by utilization, the regions of one column
# were packed 4 um apart in clusters up to 530 um from each other. That gave
# the record select and the clock tree wires of a millimetre, and global
# routing overflow at the edge of a cluster where its column logic sat.
export MACRO_PLACEMENT_TCL = $(SGR_ROOT)/syn/pnr/slice/region_place.tcl
export SGR_COLUMN_CHANNEL = 24
export SGR_REGION_GAP = 10
export SGR_BASE_HEIGHT = 40
# The die fits four stacks of the 72.5 um region macro of FINE_W 4.
export DIE_AREA = 0 0 408 706
export CORE_AREA = 2 2 406 704
export PLACE_DENSITY = 0.60

# Clock tree
# The column flops sit in the channels and gaps between the region stacks,
# away from the even grid of branch points that the H-tree assumes. With
# sink clustering, a branch buffer moved to a macro edge drove up to 27
# cluster buffers spread over more than 100 um, and the slower of those wires
# clocked two flops of one column 461 ps apart at BC. We build the tree on the
# flops themselves, so that its last branches stay short and next to their
# flops, and let the branch buffers land on the macros so that detailed
# placement moves each one only to the nearest free site.
export CTS_ARGS = -repair_clock_nets -no_obstruction_aware

# Hold margin
# The clock tree reaches the region macros' clock pins ahead of the column
# flops, so the slice's hold paths from a region output to a column flop rely
# on repair buffers. Repairing them to 10 ps keeps them positive after
# detailed routing changes their wires.
export HOLD_SLACK_MARGIN = 10
