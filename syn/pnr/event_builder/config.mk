# Event builder at 16 columns (two merge groups). At the full 96 columns it
# synthesizes to about 50,000 cells in make synth, more than we lay out whole.
export DESIGN_NAME = sgr_event_builder
export DESIGN_NICKNAME = event_builder
export VERILOG_TOP_PARAMS = REGION_COLS 16

include $(dir $(DESIGN_CONFIG))../common.mk

export CORE_UTILIZATION = 45
