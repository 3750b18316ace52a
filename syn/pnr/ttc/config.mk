# Timing and trigger control
export DESIGN_NAME = sgr_ttc
export DESIGN_NICKNAME = ttc
export VERILOG_TOP_PARAMS = MAX_LATENCY 511

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
