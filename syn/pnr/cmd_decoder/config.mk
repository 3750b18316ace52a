# Command decoder
export DESIGN_NAME = sgr_cmd_decoder
export DESIGN_NICKNAME = cmd_decoder

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
