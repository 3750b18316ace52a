# Command decoder, no parameters
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 12
reach: mode bmc
reach: depth 140

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang --single-unit -D FORMAL --top sgr_formal_decoder sgr_pkg.sv sgr_symbol_pkg.sv assertions_on.sv sgr_cmd_decoder.sv sgr_formal_decoder.sv
reach: read_slang --single-unit -D FORMAL -D REACH_TRIGGER --top sgr_formal_decoder sgr_pkg.sv sgr_symbol_pkg.sv assertions_on.sv sgr_cmd_decoder.sv sgr_formal_decoder.sv
prep -top sgr_formal_decoder

[files]
rtl/pkg/sgr_pkg.sv
rtl/pkg/sgr_symbol_pkg.sv
dv/formal/assertions_on.sv
rtl/periphery/sgr_cmd_decoder.sv
dv/formal/sgr_formal_decoder.sv
