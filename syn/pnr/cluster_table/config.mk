# Cluster table of the cluster builder, hardened as a macro of the cluster builder
export DESIGN_NAME = sgr_cluster_table
export DESIGN_NICKNAME = cluster_table
# Sixteen open cluster numbers and the two that closed clusters keep until
# the close queue takes them
export VERILOG_TOP_PARAMS = NUMBERS 18 NUMBER_W 5 MERGE_MAX 4

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Block power grid
# The cluster builder routes and straps its power on M6 and above over the
# table, so the table keeps to M5 and brings its power pins out on M5.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5

# Hold margin
# As in the region, repair aims 10 ps above zero so that the wires of
# detailed routing cannot take a repaired input path below zero.
export HOLD_SLACK_MARGIN = 10
