# Column match and overflow tally at the full 80 rows
export DESIGN_NAME = sgr_column_tally
export DESIGN_NICKNAME = column_tally
export VERILOG_TOP_PARAMS = REGION_ROWS 80 SEGMENT_ROWS 20

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
