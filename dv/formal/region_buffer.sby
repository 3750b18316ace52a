# Region buffer, BUFFER_DEPTH=4, MAX_LATENCY=63, FINE_W=4
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL --top sgr_formal_region_buffer sgr_pkg.sv assertions_on.sv sgr_region_buffer.sv sgr_formal_region_buffer.sv
memory_map
prep -top sgr_formal_region_buffer

[files]
rtl/pkg/sgr_pkg.sv
dv/formal/assertions_on.sv
rtl/matrix/sgr_region_buffer.sv
dv/formal/sgr_formal_region_buffer.sv
