# Command decoder, no parameters
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 180

[engines]
prove: smtbmc yices
cover: btor btormc

[script]
prove: read_slang --single-unit -D FORMAL --top sgr_formal_decoder sgr_pkg.sv sgr_symbol_pkg.sv assertions_on.sv sgr_cmd_decoder.sv sgr_formal_decoder.sv
cover: read_slang --single-unit -D FORMAL -D COVER --top sgr_formal_decoder sgr_pkg.sv sgr_symbol_pkg.sv assertions_on.sv sgr_cmd_decoder.sv sgr_formal_decoder.sv
prep -top sgr_formal_decoder

[files]
rtl/pkg/sgr_pkg.sv
rtl/pkg/sgr_symbol_pkg.sv
dv/formal/assertions_on.sv
rtl/periphery/sgr_cmd_decoder.sv
dv/formal/sgr_formal_decoder.sv
