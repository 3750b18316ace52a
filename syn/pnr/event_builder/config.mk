# Event builder at 16 columns (two merge groups). At the full 96 columns it
# synthesizes to about 50,000 cells in make synth, more than we lay out whole.
export DESIGN_NAME = sgr_event_builder
export DESIGN_NICKNAME = event_builder
export VERILOG_TOP_PARAMS = REGION_COLS 16

include $(dir $(DESIGN_CONFIG))../common.mk

# The 16 column ports make 4,335 pins at FINE_W 4, so the die is sized for
# its pin perimeter (about 416 um at two tracks a pin) rather than for its
# cells.
export CORE_UTILIZATION = 15
