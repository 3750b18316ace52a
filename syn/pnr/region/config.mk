# Matrix region, hardened as the macro of the slice
export DESIGN_NAME = sgr_region
export DESIGN_NICKNAME = region
export VERILOG_TOP_PARAMS = BUFFER_DEPTH 12 MAX_LATENCY 511

include $(dir $(DESIGN_CONFIG))../common.mk

export SGR_ASYNC_INPUTS = i_disc*

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
