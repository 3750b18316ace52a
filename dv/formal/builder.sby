# Event builder, REGION_COLS=4, FINE_W=4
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
read_slang --single-unit -D FORMAL --top sgr_formal_builder sgr_pkg.sv sgr_fifo.sv assertions_on.sv sgr_builder_sum.sv sgr_builder_rr.sv sgr_builder_merge.sv sgr_event_builder.sv sgr_formal_builder.sv
prep -top sgr_formal_builder

[files]
rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
dv/formal/assertions_on.sv
rtl/periphery/sgr_builder_sum.sv
rtl/periphery/sgr_builder_rr.sv
rtl/periphery/sgr_builder_merge.sv
rtl/periphery/sgr_event_builder.sv
dv/formal/sgr_formal_builder.sv
