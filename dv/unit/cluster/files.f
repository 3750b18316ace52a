rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
rtl/common/sgr_ram_1r1w.sv
rtl/periphery/sgr_cluster_rows.sv
rtl/periphery/sgr_cluster_table.sv
rtl/periphery/sgr_cluster_store.sv
rtl/periphery/sgr_cluster_builder.sv
dv/unit/cluster/tb_cluster.sv
