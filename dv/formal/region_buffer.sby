# Region buffer, BUFFER_DEPTH=4, MAX_LATENCY=63
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL --top sgr_formal_region_buffer sgr_pkg.sv assertions_on.sv sgr_region_buffer.sv sgr_formal_region_buffer.sv
prep -top sgr_formal_region_buffer

[files]
rtl/pkg/sgr_pkg.sv
dv/formal/assertions_on.sv
rtl/matrix/sgr_region_buffer.sv
dv/formal/sgr_formal_region_buffer.sv
