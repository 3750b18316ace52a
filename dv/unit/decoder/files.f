rtl/pkg/sgr_pkg.sv
rtl/pkg/sgr_symbol_pkg.sv
rtl/periphery/sgr_cmd_decoder.sv
dv/unit/decoder/tb_decoder.sv
