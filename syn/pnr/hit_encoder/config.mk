# Hit encoder
export DESIGN_NAME = sgr_hit_encoder
export DESIGN_NICKNAME = hit_encoder

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
