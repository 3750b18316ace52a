# Column readout, REGION_ROWS=4 with stand-in regions
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL --top sgr_formal_column sgr_pkg.sv sgr_reset_pipe.sv sgr_column_delay.sv sgr_column_tally.sv sgr_formal_region.sv assertions_on.sv sgr_column_arbiter.sv sgr_column_base.sv sgr_column.sv sgr_formal_column.sv
prep -top sgr_formal_column

[files]
rtl/pkg/sgr_pkg.sv
rtl/common/sgr_reset_pipe.sv
rtl/matrix/sgr_column_delay.sv
rtl/matrix/sgr_column_tally.sv
dv/formal/sgr_formal_region.sv
dv/formal/assertions_on.sv
rtl/matrix/sgr_column_arbiter.sv
rtl/matrix/sgr_column_base.sv
rtl/matrix/sgr_column.sv
dv/formal/sgr_formal_column.sv
