# Cluster builder, REGION_ROWS=4, 4 columns, FINE_W=1, full-size store and limits
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 15

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL --top sgr_formal_cluster sgr_pkg.sv sgr_fifo.sv sgr_ram_1r1w.sv sgr_cluster_builder.sv sgr_cluster_rows.sv sgr_cluster_table.sv sgr_cluster_store.sv assertions_on.sv sgr_formal_cluster.sv
prep -top sgr_formal_cluster

[files]
rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
rtl/common/sgr_ram_1r1w.sv
rtl/periphery/sgr_cluster_builder.sv
rtl/periphery/sgr_cluster_rows.sv
rtl/periphery/sgr_cluster_table.sv
rtl/periphery/sgr_cluster_store.sv
dv/formal/assertions_on.sv
dv/formal/sgr_formal_cluster.sv
