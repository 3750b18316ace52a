// Region matrix of REGION_COLS columns. Every column registers the control
// bundle at its own base, so the fan-out from the periphery is one register
// stage. The reset arrives one stage into its distribution and takes the same
// route, while a local pad brings it to the matrix's own flops at the same
// depth. The per-column overflow counts are summed through a pipelined adder
// tree and the hit-OR lines are ORed, giving one summary per crossing tagged
// with the stamp of the crossing it describes.
module sgr_matrix
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS  = 96,
    parameter int unsigned REGION_ROWS  = 80,
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned MAX_LATENCY  = 511,
    parameter int unsigned FINE_W       = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input matrix_ctrl_t i_ctrl,
    input logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_disc,
    input logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_tdc_hit,
    input logic [REGION_COLS*REGION_ROWS*REGION_PIXELS*FINE_W-1:0] i_tdc_code,
    output logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] o_inject,
    output logic [REGION_COLS-1:0] o_cfg_dout,
    output logic [REGION_COLS-1:0] o_col_valid,
    output col_record_t [REGION_COLS-1:0] o_col_record,
    output logic [REGION_COLS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] o_col_fine,
    output logic [REGION_COLS-1:0] o_col_next_valid,
    output slot_t [REGION_COLS-1:0] o_col_next_slot,
    input logic [REGION_COLS-1:0] i_col_ready,
    output slot_ptr_t [REGION_COLS-1:0] o_col_passed,
    output logic o_count_valid,
    output logic [REGION_COLS-1:0][COL_COUNT_W-1:0] o_col_count,
    output logic o_summary_valid,
    output matrix_summary_t o_summary
);

  // Summary timing, in cycles from the crossing marker at the matrix input
  localparam int unsigned COLUMN_SUMMARY_DELAY = 16;
  localparam int unsigned SUMMARY_DELAY = 20;
  localparam int unsigned SUM_LATENCY = SUMMARY_DELAY - COLUMN_SUMMARY_DELAY;
  localparam int unsigned COLUMN_PIXELS = REGION_ROWS * REGION_PIXELS;

  // Column code slice, never narrower than one bit per pixel, so that a
  // FINE_W 0 build stops on the columns' range check alone
  localparam int unsigned COLUMN_CODE_W = COLUMN_PIXELS * ((FINE_W > 0) ? FINE_W : 1);

  logic rst_n;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] column_overflows;
  logic [REGION_COLS-1:0][HITOR_LINES-1:0] column_hitor;
  logic [HITOR_LINES-1:0] hitor_any;
  logic [HITOR_LINES-1:0] hitor_r;
  logic [HITOR_LINES-1:0] hitor_aligned;
  logic [EVENT_COUNT_W-1:0] overflow_sum;
  logic marker_aligned;
  stamp_t stamp_aligned;

  // Reset of the matrix's own flops
  sgr_reset_pipe #(
      .STAGES(FANOUT_DELAY)
  ) u_reset_pad (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Columns
  for (genvar column = 0; column < REGION_COLS; column++) begin : g_column
    sgr_column #(
        .REGION_ROWS  (REGION_ROWS),
        .BUFFER_DEPTH (BUFFER_DEPTH),
        .MAX_LATENCY  (MAX_LATENCY),
        .COUNT_DELAY  (MATCH_COUNT_DELAY),
        .SUMMARY_DELAY(COLUMN_SUMMARY_DELAY),
        .FINE_W       (FINE_W)
    ) u_column (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_col_index  (COL_W'(column)),
        .i_ctrl       (i_ctrl),
        .i_disc       (i_disc[column*COLUMN_PIXELS+:COLUMN_PIXELS]),
        .i_tdc_hit    (i_tdc_hit[column*COLUMN_PIXELS+:COLUMN_PIXELS]),
        .i_tdc_code   (i_tdc_code[column*COLUMN_CODE_W+:COLUMN_CODE_W]),
        .o_inject     (o_inject[column*COLUMN_PIXELS+:COLUMN_PIXELS]),
        .o_cfg_dout   (o_cfg_dout[column]),
        .o_valid      (o_col_valid[column]),
        .o_record     (o_col_record[column]),
        .o_record_fine(o_col_fine[column]),
        .o_next_valid (o_col_next_valid[column]),
        .o_next_slot  (o_col_next_slot[column]),
        .i_ready      (i_col_ready[column]),
        .o_passed     (o_col_passed[column]),
        .o_count      (o_col_count[column]),
        .o_overflows  (column_overflows[column]),
        .o_hitor      (column_hitor[column])
    );
  end

  // Count valid
  sgr_column_delay #(
      .WIDTH (1),
      .STAGES(MATCH_COUNT_DELAY)
  ) u_count_valid (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (i_ctrl.bcast.kind == BCAST_TRIGGER),
      .o_data (o_count_valid)
  );

  // Overflow sum over the columns
  sgr_column_sum #(
      .N               (REGION_COLS),
      .IN_W            (COL_COUNT_W),
      .OUT_W           (EVENT_COUNT_W),
      .LEVELS_PER_STAGE(3),
      .LATENCY         (SUM_LATENCY)
  ) u_overflow_sum (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_values(column_overflows),
      .o_sum   (overflow_sum)
  );

  // Hit-OR over the columns
  always_comb begin
    hitor_any = '0;
    for (int unsigned column = 0; column < REGION_COLS; column++) begin
      hitor_any |= column_hitor[column];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hitor_r <= '0;
    end else begin
      hitor_r <= hitor_any;
    end
  end

  sgr_column_delay #(
      .WIDTH (HITOR_LINES),
      .STAGES(SUM_LATENCY - 1)
  ) u_hitor_pad (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (hitor_r),
      .o_data (hitor_aligned)
  );

  // Crossing marker and stamp
  sgr_column_delay #(
      .WIDTH (1 + STAMP_W),
      .STAGES(SUMMARY_DELAY)
  ) u_marker (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data ({i_ctrl.bx_start, i_ctrl.stamp}),
      .o_data ({marker_aligned, stamp_aligned})
  );

  // A marker closes the crossing before its own, so the summary carries the
  // stamp one below the marker's.
  assign o_summary_valid = marker_aligned;

  always_comb begin
    o_summary = '0;
    o_summary.stamp = stamp_aligned - 1'b1;
    o_summary.overflows = overflow_sum;
    o_summary.hitor = hitor_aligned;
  end

  // Assertions
`ifndef SYNTHESIS
  a_count_after_trigger :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    i_ctrl.bcast.kind == BCAST_TRIGGER |-> ##MATCH_COUNT_DELAY o_count_valid);
  a_summary_after_marker :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    i_ctrl.bx_start |-> ##SUMMARY_DELAY o_summary_valid);
`endif

endmodule
