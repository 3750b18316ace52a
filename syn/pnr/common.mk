# Settings shared by every layout run
SGR_ROOT := $(abspath $(dir $(DESIGN_CONFIG))../../..)

export PLATFORM = asap7
export WORK_HOME ?= $(SGR_ROOT)/build/pnr/$(DESIGN_NICKNAME)
export NUM_CORES ?= 3

# Sources
export VERILOG_FILES = $(addprefix $(SGR_ROOT)/,$(shell grep -v '^\#' $(SGR_ROOT)/rtl/sgr_top.f))
export SDC_FILE = $(SGR_ROOT)/syn/pnr/sgr.sdc
export SGR_PORT_DELAYS = $(SGR_ROOT)/syn/port_delays
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros and stream-out
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Per-corner slack and routing report, read by check_reports.py
export POST_FINAL_REPORT_TCL = $(SGR_ROOT)/syn/pnr/signoff_report.tcl
