rtl/pkg/sgr_pkg.sv
rtl/periphery/sgr_inject.sv
dv/unit/inject/tb_inject.sv
