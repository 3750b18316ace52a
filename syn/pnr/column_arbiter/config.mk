# Column grant arbiter at the full 80 rows
export DESIGN_NAME = sgr_column_arbiter
export DESIGN_NICKNAME = column_arbiter
export VERILOG_TOP_PARAMS = REGION_ROWS 80 GROUP_ROWS 16

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
