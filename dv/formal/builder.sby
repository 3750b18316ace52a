# Event builder, REGION_COLS=4
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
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
