# Column grant arbiter at the full 80 rows
export DESIGN_NAME = sgr_column_arbiter
export DESIGN_NICKNAME = column_arbiter
export VERILOG_TOP_PARAMS = REGION_ROWS 80 GROUP_ROWS 16

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45

# Hold repair to 2 ps
# Most of this block is request flops fed straight from the ports, and the
# extracted wires of the routed block take up to a picosecond off the hold
# slack that repair saw on estimated parasitics (i_load to busy_r ended at
# -0.2 ps). A margin of 10 ps would need more hold buffers than repair
# allows, a fifth of the cells.
export HOLD_SLACK_MARGIN = 2
