rtl/pkg/sgr_pkg.sv
rtl/periphery/sgr_timing.sv
dv/unit/timing/tb_timing.sv
