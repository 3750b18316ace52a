# Configuration registers and counters
export DESIGN_NAME = sgr_config
export DESIGN_NICKNAME = config
export VERILOG_TOP_PARAMS = REGION_COLS 96 REGION_ROWS 80 N_LANES 4 MAX_LATENCY 511

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
