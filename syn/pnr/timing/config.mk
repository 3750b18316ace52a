# Phase counter and crossing stamps
export DESIGN_NAME = sgr_timing
export DESIGN_NICKNAME = timing

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
