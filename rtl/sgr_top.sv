// Suttungr-ROC top level. The periphery decodes commands, runs the trigger
// table and builds events, the matrix buffers and matches hits, the cluster
// builder groups each event's touching records, and the framer sends events
// over one to four lanes. Every unit runs on i_clk, and the synchronized
// reset reaches each of them through its own pipe of RESET_DELAY stages.
module sgr_top
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96,
    parameter int unsigned REGION_ROWS = 80,
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned N_LANES = 4,
    parameter int unsigned MAX_LATENCY = 511,
    parameter int unsigned FINE_W = 4
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_bx_strobe,
    input  logic [                                             3:0] i_cmd_data,
    input  logic                                                    i_cmd_valid,
    input  logic [       REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_disc,
    input  logic [       REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_tdc_hit,
    input  logic [REGION_COLS*REGION_ROWS*REGION_PIXELS*FINE_W-1:0] i_tdc_code,
    output logic [       REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] o_inject,
    output logic [                                   N_LANES*8-1:0] o_lane_data
);

  // Matrix share of the reset depth, ahead of its own stages
  localparam int unsigned MATRIX_RESET_STAGES = RESET_DELAY - FANOUT_DELAY;

  logic sync_rst_n;
  logic timing_rst_n;
  logic decoder_rst_n;
  logic ttc_rst_n;
  logic inject_rst_n;
  logic config_rst_n;
  logic matrix_rst_n;
  logic builder_rst_n;
  logic cluster_rst_n;
  logic encoder_rst_n;
  logic framer_rst_n;

  timing_t timing;
  logic strobe_error;

  logic frame_valid;
  frame_cmd_t frame;
  reg_cmd_t reg_cmd;
  logic gpulse_valid;
  logic [GPULSE_TARGETS_W-1:0] gpulse_targets;
  logic locked;
  logic cmd_error;
  logic lock_loss;

  latency_t latency;
  logic latency_wr_valid;
  latency_t latency_wr_data;
  logic latency_wr_accept;
  logic latency_wr_reject;
  ctrl_reg_t ctrl;
  logic [REG_DATA_W-1:0] service_ratio;
  inj_conf_t inj_conf;
  logic [SELFTRIG_TABLE_W-1:0] selftrig_table;
  logic reply_valid;
  reply_t reply;
  logic reply_drop;
  logic [N_COUNTERS-1:0][COUNTER_W-1:0] counters;

  logic ttc_bx_start;
  stamp_t ttc_stamp;
  bcast_t bcast;
  logic clear;
  logic clear_busy;
  logic event_valid;
  event_entry_t event_entry;
  logic event_ready;
  logic slot_release_valid;
  slot_t slot_release;
  logic cnt_trigger;
  logic cnt_dropped;
  logic cnt_lost;
  logic cnt_incomplete;

  logic inject_strobe;
  logic int_trig_valid;
  stamp_t int_trig_stamp;

  logic cfg_shift;
  logic cfg_recirculate;
  logic cfg_din;
  logic cfg_load;
  logic cfg_capture;
  logic cfg_all;
  logic [COL_W-1:0] cfg_col;
  logic [REGION_COLS-1:0] cfg_dout;

  matrix_ctrl_t matrix_ctrl;
  logic [REGION_COLS-1:0] col_valid;
  col_record_t [REGION_COLS-1:0] col_record;
  logic [REGION_COLS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] col_fine;
  logic [REGION_COLS-1:0] col_next_valid;
  slot_t [REGION_COLS-1:0] col_next_slot;
  logic [REGION_COLS-1:0] col_ready;
  slot_ptr_t [REGION_COLS-1:0] col_passed;
  logic col_count_valid;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] col_count;
  logic summary_valid;
  matrix_summary_t summary;

  logic item_valid;
  enc_item_t item;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] item_fine;
  logic item_ready;
  logic cnt_truncated;
  logic cnt_internal_error;

  logic cluster_valid;
  enc_item_t cluster_item;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] cluster_fine;
  cluster_mark_t cluster_mark;
  logic cluster_ready;
  logic cnt_cluster_error;

  logic word_valid;
  link_word_t word;
  logic word_ready;

  if (FINE_W < 1 || FINE_W > FINE_W_MAX) begin : g_bad_fine
    $error("sgr_top: FINE_W %0d is outside 1 to %0d", FINE_W, FINE_W_MAX);
  end

  // Reset synchronizer
  sgr_reset_sync u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(sync_rst_n)
  );

  // Reset distribution
  // Each unit takes the reset from a pipe of its own, so that the last stage
  // can sit next to the unit and the stages in between cross the periphery.
  // Every path from the synchronizer to a flop has RESET_DELAY stages, so
  // every flop of the block leaves reset in the same cycle.
  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_timing_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(timing_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_decoder_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(decoder_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_ttc_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(ttc_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_inject_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(inject_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_config_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(config_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_builder_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(builder_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_cluster_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(cluster_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_encoder_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(encoder_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(RESET_DELAY)
  ) u_framer_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(framer_rst_n)
  );

  // The matrix takes its first stage here, beside the registers that launch
  // the control bundle, and pads the rest itself up to every region.
  sgr_reset_pipe #(
      .STAGES(MATRIX_RESET_STAGES)
  ) u_matrix_reset (
      .i_clk  (i_clk),
      .i_rst_n(sync_rst_n),
      .o_rst_n(matrix_rst_n)
  );

  // Crossing timing
  sgr_timing u_timing (
      .i_clk         (i_clk),
      .i_rst_n       (timing_rst_n),
      .i_bx_strobe   (i_bx_strobe),
      .o_timing      (timing),
      .o_strobe_error(strobe_error)
  );

  // Command decoder
  sgr_cmd_decoder u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (decoder_rst_n),
      .i_cmd_data      (i_cmd_data),
      .i_cmd_valid     (i_cmd_valid),
      .i_timing        (timing),
      .o_frame_valid   (frame_valid),
      .o_frame         (frame),
      .o_reg_cmd       (reg_cmd),
      .o_gpulse_valid  (gpulse_valid),
      .o_gpulse_targets(gpulse_targets),
      .o_locked        (locked),
      .o_cmd_error     (cmd_error),
      .o_lock_loss     (lock_loss)
  );

  // Trigger table, event queue and broadcast bus
  sgr_ttc #(
      .MAX_LATENCY(MAX_LATENCY)
  ) u_ttc (
      .i_clk               (i_clk),
      .i_rst_n             (ttc_rst_n),
      .i_timing            (timing),
      .i_locked            (locked),
      .i_frame_valid       (frame_valid),
      .i_frame             (frame),
      .i_latency           (latency),
      .i_latency_wr_valid  (latency_wr_valid),
      .i_latency_wr_data   (latency_wr_data),
      .o_latency_wr_accept (latency_wr_accept),
      .o_latency_wr_reject (latency_wr_reject),
      .i_int_trig_valid    (int_trig_valid),
      .i_int_trig_stamp    (int_trig_stamp),
      .i_summary_valid     (summary_valid),
      .i_summary           (summary),
      .o_bx_start          (ttc_bx_start),
      .o_stamp             (ttc_stamp),
      .o_bcast             (bcast),
      .o_clear             (clear),
      .o_clear_busy        (clear_busy),
      .o_event_valid       (event_valid),
      .o_event             (event_entry),
      .i_event_ready       (event_ready),
      .i_slot_release_valid(slot_release_valid),
      .i_slot_release      (slot_release),
      .o_cnt_trigger       (cnt_trigger),
      .o_cnt_dropped       (cnt_dropped),
      .o_cnt_lost          (cnt_lost),
      .o_cnt_incomplete    (cnt_incomplete)
  );

  // Injection and self-trigger
  sgr_inject u_inject (
      .i_clk           (i_clk),
      .i_rst_n         (inject_rst_n),
      .i_timing        (timing),
      .i_frame_valid   (frame_valid),
      .i_frame         (frame),
      .i_clear         (clear),
      .i_inj_conf      (inj_conf),
      .i_ctrl          (ctrl),
      .i_selftrig_table(selftrig_table),
      .i_summary_valid (summary_valid),
      .i_summary       (summary),
      .o_inject        (inject_strobe),
      .o_int_trig_valid(int_trig_valid),
      .o_int_trig_stamp(int_trig_stamp)
  );

  // Registers, counters and pixel configuration
  sgr_config #(
      .REGION_COLS(REGION_COLS),
      .REGION_ROWS(REGION_ROWS),
      .N_LANES    (N_LANES),
      .MAX_LATENCY(MAX_LATENCY)
  ) u_config (
      .i_clk               (i_clk),
      .i_rst_n             (config_rst_n),
      .i_reg_cmd           (reg_cmd),
      .i_gpulse_valid      (gpulse_valid),
      .i_gpulse_targets    (gpulse_targets),
      .i_locked            (locked),
      .i_clear_busy        (clear_busy),
      .o_latency           (latency),
      .o_latency_wr_valid  (latency_wr_valid),
      .o_latency_wr_data   (latency_wr_data),
      .i_latency_wr_accept (latency_wr_accept),
      .i_latency_wr_reject (latency_wr_reject),
      .o_ctrl              (ctrl),
      .o_service_ratio     (service_ratio),
      .o_inj_conf          (inj_conf),
      .o_selftrig_table    (selftrig_table),
      .o_cfg_shift         (cfg_shift),
      .o_cfg_recirculate   (cfg_recirculate),
      .o_cfg_din           (cfg_din),
      .o_cfg_load          (cfg_load),
      .o_cfg_capture       (cfg_capture),
      .o_cfg_all           (cfg_all),
      .o_cfg_col           (cfg_col),
      .i_cfg_dout          (cfg_dout),
      .o_reply_valid       (reply_valid),
      .o_reply             (reply),
      .i_reply_drop        (reply_drop),
      .i_cnt_cmd_error     (cmd_error),
      .i_cnt_lock_loss     (lock_loss),
      .i_cnt_strobe_error  (strobe_error),
      .i_cnt_trigger       (cnt_trigger),
      .i_cnt_dropped       (cnt_dropped),
      .i_cnt_lost          (cnt_lost),
      .i_cnt_incomplete    (cnt_incomplete),
      .i_cnt_truncated     (cnt_truncated),
      .i_cnt_internal_error(cnt_internal_error),
      .i_cnt_cluster_error (cnt_cluster_error),
      .i_summary_valid     (summary_valid),
      .i_summary           (summary),
      .o_counters          (counters)
  );

  // Matrix control bundle
  always_comb begin
    matrix_ctrl = '0;
    matrix_ctrl.bx_start = ttc_bx_start;
    matrix_ctrl.stamp = ttc_stamp;
    matrix_ctrl.bcast = bcast;
    matrix_ctrl.inject = inject_strobe;
    matrix_ctrl.clear = clear;
    matrix_ctrl.cfg_shift = cfg_shift;
    matrix_ctrl.cfg_recirculate = cfg_recirculate;
    matrix_ctrl.cfg_din = cfg_din;
    matrix_ctrl.cfg_load = cfg_load;
    matrix_ctrl.cfg_capture = cfg_capture;
    matrix_ctrl.cfg_all = cfg_all;
    matrix_ctrl.cfg_col = cfg_col;
  end

  // Pixel matrix
  sgr_matrix #(
      .REGION_COLS (REGION_COLS),
      .REGION_ROWS (REGION_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .MAX_LATENCY (MAX_LATENCY),
      .FINE_W      (FINE_W)
  ) u_matrix (
      .i_clk           (i_clk),
      .i_rst_n         (matrix_rst_n),
      .i_ctrl          (matrix_ctrl),
      .i_disc          (i_disc),
      .i_tdc_hit       (i_tdc_hit),
      .i_tdc_code      (i_tdc_code),
      .o_inject        (o_inject),
      .o_cfg_dout      (cfg_dout),
      .o_col_valid     (col_valid),
      .o_col_record    (col_record),
      .o_col_fine      (col_fine),
      .o_col_next_valid(col_next_valid),
      .o_col_next_slot (col_next_slot),
      .i_col_ready     (col_ready),
      .o_col_passed    (col_passed),
      .o_count_valid   (col_count_valid),
      .o_col_count     (col_count),
      .o_summary_valid (summary_valid),
      .o_summary       (summary)
  );

  // Event builder
  sgr_event_builder #(
      .REGION_COLS(REGION_COLS),
      .FINE_W     (FINE_W)
  ) u_builder (
      .i_clk               (i_clk),
      .i_rst_n             (builder_rst_n),
      .i_clear             (clear),
      .i_hold              (ctrl.prbs_enable),
      .i_cluster_enable    (ctrl.cluster_enable),
      .i_event_valid       (event_valid),
      .i_event             (event_entry),
      .o_event_ready       (event_ready),
      .i_col_valid         (col_valid),
      .i_col_record        (col_record),
      .i_col_fine          (col_fine),
      .i_col_next_valid    (col_next_valid),
      .i_col_next_slot     (col_next_slot),
      .o_col_ready         (col_ready),
      .i_col_passed        (col_passed),
      .i_count_valid       (col_count_valid),
      .i_col_count         (col_count),
      .o_slot_release_valid(slot_release_valid),
      .o_slot_release      (slot_release),
      .o_item_valid        (item_valid),
      .o_item              (item),
      .o_item_fine         (item_fine),
      .i_item_ready        (item_ready),
      .o_cnt_truncated     (cnt_truncated),
      .o_cnt_internal_error(cnt_internal_error)
  );

  // Cluster builder
  sgr_cluster_builder #(
      .FINE_W     (FINE_W),
      .REGION_ROWS(REGION_ROWS)
  ) u_cluster (
      .i_clk               (i_clk),
      .i_rst_n             (cluster_rst_n),
      .i_clear             (clear),
      .i_item_valid        (item_valid),
      .i_item              (item),
      .i_item_fine         (item_fine),
      .o_item_ready        (item_ready),
      .o_item_valid        (cluster_valid),
      .o_item              (cluster_item),
      .o_item_fine         (cluster_fine),
      .o_item_mark         (cluster_mark),
      .i_item_ready        (cluster_ready),
      .o_cnt_internal_error(cnt_cluster_error)
  );

  // Hit encoder
  sgr_hit_encoder #(
      .FINE_W(FINE_W)
  ) u_encoder (
      .i_clk        (i_clk),
      .i_rst_n      (encoder_rst_n),
      .i_item_valid (cluster_valid),
      .i_item       (cluster_item),
      .i_item_fine  (cluster_fine),
      .i_item_mark  (cluster_mark),
      .i_fine_enable(ctrl.fine_enable),
      .o_item_ready (cluster_ready),
      .o_word_valid (word_valid),
      .o_word       (word),
      .i_word_ready (word_ready)
  );

  // Output framer
  sgr_framer #(
      .N_LANES(N_LANES)
  ) u_framer (
      .i_clk          (i_clk),
      .i_rst_n        (framer_rst_n),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .o_word_ready   (word_ready),
      .i_reply_valid  (reply_valid),
      .i_reply        (reply),
      .o_reply_drop   (reply_drop),
      .i_counters     (counters),
      .i_ctrl         (ctrl),
      .i_service_ratio(service_ratio),
      .o_lane_data    (o_lane_data)
  );

  // Assertions
`ifndef SYNTHESIS
  // Region reset, FANOUT_DELAY stages into the matrix
  logic [FANOUT_DELAY-1:0] region_reset_r;

  always_ff @(posedge i_clk) begin
    region_reset_r <= {region_reset_r[FANOUT_DELAY-2:0], matrix_rst_n};
  end

  a_lanes_quiet_in_reset :
  assert property (@(posedge i_clk) !framer_rst_n |=> !framer_rst_n |-> o_lane_data == '0);
  a_no_inject_in_reset :
  assert property (@(posedge i_clk)
    !region_reset_r[FANOUT_DELAY-1] |=> !region_reset_r[FANOUT_DELAY-1] |-> !(|o_inject));
`endif

endmodule
