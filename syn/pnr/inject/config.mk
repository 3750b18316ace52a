# Injection and self-trigger
export DESIGN_NAME = sgr_inject
export DESIGN_NICKNAME = inject

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
