rtl/pkg/sgr_pkg.sv
rtl/pkg/sgr_symbol_pkg.sv
rtl/common/sgr_fifo.sv
rtl/common/sgr_ram_1r1w.sv
rtl/common/sgr_reset_pipe.sv
rtl/common/sgr_reset_sync.sv
rtl/common/sgr_sync.sv
rtl/common/sgr_tmr_reg.sv
rtl/matrix/sgr_column.sv
rtl/matrix/sgr_column_arbiter.sv
rtl/matrix/sgr_column_base.sv
rtl/matrix/sgr_column_delay.sv
rtl/matrix/sgr_column_sum.sv
rtl/matrix/sgr_column_tally.sv
rtl/matrix/sgr_matrix.sv
rtl/matrix/sgr_region.sv
rtl/matrix/sgr_region_buffer.sv
rtl/matrix/sgr_region_front.sv
rtl/periphery/sgr_builder_merge.sv
rtl/periphery/sgr_builder_rr.sv
rtl/periphery/sgr_builder_sum.sv
rtl/periphery/sgr_cluster_builder.sv
rtl/periphery/sgr_cluster_rows.sv
rtl/periphery/sgr_cluster_store.sv
rtl/periphery/sgr_cluster_table.sv
rtl/periphery/sgr_cmd_decoder.sv
rtl/periphery/sgr_config.sv
rtl/periphery/sgr_config_counters.sv
rtl/periphery/sgr_config_pixcfg.sv
rtl/periphery/sgr_encoder_compact.sv
rtl/periphery/sgr_encoder_pack.sv
rtl/periphery/sgr_encoder_tree.sv
rtl/periphery/sgr_event_builder.sv
rtl/periphery/sgr_framer.sv
rtl/periphery/sgr_framer_gearbox.sv
rtl/periphery/sgr_framer_prbs.sv
rtl/periphery/sgr_framer_sched.sv
rtl/periphery/sgr_framer_scrambler.sv
rtl/periphery/sgr_hit_encoder.sv
rtl/periphery/sgr_inject.sv
rtl/periphery/sgr_timing.sv
rtl/periphery/sgr_ttc.sv
rtl/periphery/sgr_ttc_control.sv
rtl/periphery/sgr_ttc_events.sv
rtl/periphery/sgr_ttc_intake.sv
rtl/periphery/sgr_ttc_maps.sv
rtl/periphery/sgr_ttc_queue.sv
rtl/periphery/sgr_ttc_table.sv
rtl/sgr_top.sv
