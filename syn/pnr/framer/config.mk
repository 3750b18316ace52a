# Framer, four lanes
export DESIGN_NAME = sgr_framer
export DESIGN_NICKNAME = framer
export VERILOG_TOP_PARAMS = N_LANES 4

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
