// One region column: its regions, the segment stages of the request, grant
// and record chains, and the readout base at the bottom edge. The base
// registers the control bundle, which climbs the column with a register every
// CTRL_GROUP_ROWS regions, padded so that every region sees it exactly
// FANOUT_DELAY cycles after the matrix input. The reset climbs beside it, so
// every flop of a control group, and of the segment stages at its foot, is
// reset from a flop of that group at the same depth. Grants go up through one
// stage per segment, and each segment picks its granted record and merges it
// into the chain that brings records down to the base.
module sgr_column
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS   = 80,
    parameter int unsigned BUFFER_DEPTH  = 12,
    parameter int unsigned MAX_LATENCY   = 511,
    parameter int unsigned COUNT_DELAY   = MATCH_COUNT_DELAY,
    parameter int unsigned SUMMARY_DELAY = 16,
    parameter int unsigned FINE_W        = 4
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic         [                           COL_W-1:0]             i_col_index,
    input  matrix_ctrl_t                                                    i_ctrl,
    input  logic         [       REGION_ROWS*REGION_PIXELS-1:0]             i_disc,
    input  logic         [       REGION_ROWS*REGION_PIXELS-1:0]             i_tdc_hit,
    input  logic         [REGION_ROWS*REGION_PIXELS*FINE_W-1:0]             i_tdc_code,
    output logic         [       REGION_ROWS*REGION_PIXELS-1:0]             o_inject,
    output logic                                                            o_cfg_dout,
    output logic                                                            o_valid,
    output col_record_t                                                     o_record,
    output logic         [                   REGION_PIXELS-1:0][FINE_W-1:0] o_record_fine,
    output logic                                                            o_next_valid,
    output slot_t                                                           o_next_slot,
    input  logic                                                            i_ready,
    output slot_ptr_t                                                       o_passed,
    output logic         [                     COL_COUNT_W-1:0]             o_count,
    output logic         [                     COL_COUNT_W-1:0]             o_overflows,
    output logic         [                     HITOR_LINES-1:0]             o_hitor
);

  localparam int unsigned CTRL_GROUP_ROWS = 10;
  localparam int unsigned CTRL_GROUPS = (REGION_ROWS + CTRL_GROUP_ROWS - 1) / CTRL_GROUP_ROWS;
  localparam int unsigned SEGMENT_ROWS = 20;
  localparam int unsigned SEGMENTS = (REGION_ROWS + SEGMENT_ROWS - 1) / SEGMENT_ROWS;
  localparam int unsigned CTRL_W = $bits(matrix_ctrl_t);
  localparam int unsigned ROW_INDEX_W = (REGION_ROWS > 1) ? $clog2(REGION_ROWS) : 1;

  // Region code slice, never narrower than one bit per pixel, so that a
  // FINE_W 0 build stops on its range check alone
  localparam int unsigned REGION_CODE_W = REGION_PIXELS * ((FINE_W > 0) ? FINE_W : 1);

  typedef struct packed {
    logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase;
    logic [REGION_PIXELS-1:0][TOT_W-1:0]   tot;
    logic [REGION_PIXELS-1:0][FINE_W-1:0]  fine;
  } coded_record_t;

  if (FINE_W < 1 || FINE_W > FINE_W_MAX) begin : g_bad_fine
    $error("sgr_column: FINE_W %0d is outside 1 to %0d", FINE_W, FINE_W_MAX);
  end

  if (CTRL_GROUPS > FANOUT_DELAY || REGION_ROWS > (1 << ROW_W)) begin : g_bad_size
    $error("sgr_column: %0d rows do not fit the fan-out delay", REGION_ROWS);
  end

  function automatic logic [REGION_ROWS-1:0] segment_mask(input int unsigned segment);
    logic [REGION_ROWS-1:0] mask;
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      mask[row] = (row / SEGMENT_ROWS) == segment;
    end
    return mask;
  endfunction

  matrix_ctrl_t base_ctrl;
  logic base_rst_n;
  logic clear;
  matrix_ctrl_t group_ctrl[CTRL_GROUPS];
  logic [CTRL_GROUPS-1:0] group_rst_n;
  logic [SEGMENTS-1:0] segment_rst_n;

  logic [REGION_ROWS-1:0] region_req;
  logic [REGION_ROWS-1:0] region_grant;
  logic [REGION_ROWS-1:0] region_record_valid;
  coded_record_t region_record[REGION_ROWS];
  coded_record_t segment_record[SEGMENTS][SEGMENT_ROWS];
  logic [REGION_ROWS-1:0] region_match;
  logic [REGION_ROWS-1:0] region_overflow;
  logic [REGION_ROWS-1:0][HITOR_LINES-1:0] region_hitor;
  logic [REGION_ROWS-1:0] region_cfg_dout;

  logic [SEGMENTS-1:0] up_grant;
  logic [SEGMENTS-1:0][ROW_W-1:0] up_row;
  slot_t [SEGMENTS-1:0] up_slot;
  logic [SEGMENTS-1:0] segment_grant;
  logic [SEGMENTS-1:0][ROW_W-1:0] segment_row;
  slot_t [SEGMENTS-1:0] segment_slot;
  logic [SEGMENTS-1:0] fetch_valid_r;
  logic [SEGMENTS-1:0][ROW_W-1:0] fetch_row_r;
  slot_t [SEGMENTS-1:0] fetch_slot_r;
  logic [SEGMENTS-1:0] select_valid_r;
  logic [SEGMENTS-1:0][ROW_W-1:0] select_row_r;
  slot_t [SEGMENTS-1:0] select_slot_r;
  logic [SEGMENTS-1:0] down_valid_r;
  logic [SEGMENTS-1:0][ROW_W-1:0] down_row_r;
  slot_t [SEGMENTS-1:0] down_slot_r;
  coded_record_t segment_pick[SEGMENTS];
  coded_record_t down_record_r[SEGMENTS];
  logic [SEGMENTS-1:0][REGION_ROWS-1:0] req_merged;
  logic [SEGMENTS-1:0][REGION_ROWS-1:0] req_down;

  assign clear = base_ctrl.clear;

  // Control and reset spine, group padding
  // Every control stage of a group is cleared by the group's own reset, not by
  // the reset bit beside it, so that no control word that the periphery sent
  // in the cycles before its reset reaches a region after the region's reset.
  for (genvar group = 0; group < CTRL_GROUPS; group++) begin : g_ctrl_group
    matrix_ctrl_t spine;
    logic spine_rst_n;

    if (group == 0) begin : g_base
      assign spine = base_ctrl;
      assign spine_rst_n = base_rst_n;
    end else begin : g_hop
      matrix_ctrl_t spine_r;

      sgr_reset_pipe #(
          .STAGES(1)
      ) u_reset_hop (
          .i_clk  (i_clk),
          .i_rst_n(g_ctrl_group[group-1].spine_rst_n),
          .o_rst_n(spine_rst_n)
      );

      always_ff @(posedge i_clk) begin
        if (!group_rst_n[group]) begin
          spine_r <= '0;
        end else begin
          spine_r <= g_ctrl_group[group-1].spine;
        end
      end

      assign spine = spine_r;
    end

    sgr_reset_pipe #(
        .STAGES(FANOUT_DELAY - 1 - group)
    ) u_reset_pad (
        .i_clk  (i_clk),
        .i_rst_n(spine_rst_n),
        .o_rst_n(group_rst_n[group])
    );

    sgr_column_delay #(
        .WIDTH (CTRL_W),
        .STAGES(FANOUT_DELAY - 1 - group)
    ) u_pad (
        .i_clk  (i_clk),
        .i_rst_n(group_rst_n[group]),
        .i_data (spine),
        .o_data (group_ctrl[group])
    );
  end

  // Segment stages take the reset of the group at the segment's foot
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment_reset
    assign segment_rst_n[segment] = group_rst_n[segment*SEGMENT_ROWS/CTRL_GROUP_ROWS];
  end

  // Regions
  for (genvar row = 0; row < REGION_ROWS; row++) begin : g_region
    localparam int unsigned SEGMENT = row / SEGMENT_ROWS;
    logic cfg_din;

    if (row == 0) begin : g_chain_start
      assign cfg_din = group_ctrl[0].cfg_din;
    end else begin : g_chain_link
      assign cfg_din = region_cfg_dout[row-1];
    end

    sgr_region #(
        .BUFFER_DEPTH(BUFFER_DEPTH),
        .MAX_LATENCY (MAX_LATENCY),
        .FINE_W      (FINE_W)
    ) u_region (
        .i_clk         (i_clk),
        .i_rst_n       (group_rst_n[row/CTRL_GROUP_ROWS]),
        .i_ctrl        (group_ctrl[row/CTRL_GROUP_ROWS]),
        .i_disc        (i_disc[row*REGION_PIXELS+:REGION_PIXELS]),
        .i_tdc_hit     (i_tdc_hit[row*REGION_PIXELS+:REGION_PIXELS]),
        .i_tdc_code    (i_tdc_code[row*REGION_CODE_W+:REGION_CODE_W]),
        .o_inject      (o_inject[row*REGION_PIXELS+:REGION_PIXELS]),
        .i_read_slot   (segment_slot[SEGMENT]),
        .o_req         (region_req[row]),
        .i_grant       (region_grant[row]),
        .o_record_valid(region_record_valid[row]),
        .o_record_phase(region_record[row].phase),
        .o_record_tot  (region_record[row].tot),
        .o_record_fine (region_record[row].fine),
        .o_match       (region_match[row]),
        .o_overflow    (region_overflow[row]),
        .o_hitor       (region_hitor[row]),
        .i_cfg_din     (cfg_din),
        .o_cfg_dout    (region_cfg_dout[row])
    );
  end

  // Grant and read slot up the column
  // The base holds the first stage, and each further segment adds one.
  for (genvar segment = 1; segment < SEGMENTS; segment++) begin : g_up
    logic grant_r;
    logic [ROW_W-1:0] row_r;
    slot_t slot_r;

    always_ff @(posedge i_clk) begin
      if (!segment_rst_n[segment]) begin
        grant_r <= 1'b0;
        row_r   <= '0;
        slot_r  <= '0;
      end else begin
        grant_r <= up_grant[segment-1];
        row_r   <= up_row[segment-1];
        slot_r  <= up_slot[segment-1];
      end
    end

    assign up_grant[segment] = grant_r;
    assign up_row[segment]   = row_r;
    assign up_slot[segment]  = slot_r;
  end

  // The near segments wait for the far ones, so every record takes the same
  // round trip and records reach the base in grant order without gaps.
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_up_pad
    sgr_column_delay #(
        .WIDTH (1 + ROW_W + SLOT_W),
        .STAGES(2 * (SEGMENTS - 1 - segment))
    ) u_pad (
        .i_clk  (i_clk),
        .i_rst_n(segment_rst_n[segment]),
        .i_data ({up_grant[segment], up_row[segment], up_slot[segment]}),
        .o_data ({segment_grant[segment], segment_row[segment], segment_slot[segment]})
    );
  end

  // Grant decode per segment
  always_comb begin
    region_grant = '0;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      if (segment_grant[segment]) begin
        region_grant |= ((REGION_ROWS)'(1) << segment_row[segment]) & segment_mask(segment);
      end
    end
  end

  // Records of each segment
  // Each segment muxes only its own regions, so no record path runs the
  // height of the column in one cycle.
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment_records
    for (genvar local_row = 0; local_row < SEGMENT_ROWS; local_row++) begin : g_row
      if (segment * SEGMENT_ROWS + local_row < REGION_ROWS) begin : g_present
        assign segment_record[segment][local_row] = region_record[segment*SEGMENT_ROWS+local_row];
      end else begin : g_absent
        assign segment_record[segment][local_row] = '0;
      end
    end
  end

  // Record pick per segment
  // Only the granted region raises its record valid, two cycles after the
  // grant, so each region's own valid flop picks its record next to the
  // macro and no row select has to fan out across the segment.
  always_comb begin
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      segment_pick[segment] = '0;
      for (int unsigned local_row = 0; local_row < SEGMENT_ROWS; local_row++) begin
        if (segment * SEGMENT_ROWS + local_row < REGION_ROWS) begin
          if (region_record_valid[segment*SEGMENT_ROWS+local_row]) begin
            segment_pick[segment] |= segment_record[segment][local_row];
          end
        end
      end
    end
  end

  // Region read cycle
  // The region reads its entry in the cycle after the grant and drives the
  // record from its output register one cycle later, so the select waits here.
  always_ff @(posedge i_clk) begin
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      if (!segment_rst_n[segment]) begin
        fetch_valid_r[segment] <= 1'b0;
        fetch_row_r[segment]   <= '0;
        fetch_slot_r[segment]  <= '0;
      end else begin
        fetch_valid_r[segment] <= segment_grant[segment] && !clear
            && (segment_row[segment] >= ROW_W'(segment * SEGMENT_ROWS))
            && (segment_row[segment] < ROW_W'((segment + 1) * SEGMENT_ROWS));
        fetch_row_r[segment] <= segment_row[segment];
        fetch_slot_r[segment] <= segment_slot[segment];
      end
    end
  end

  // Local record select, in step with the region record
  always_ff @(posedge i_clk) begin
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      if (!segment_rst_n[segment]) begin
        select_valid_r[segment] <= 1'b0;
        select_row_r[segment]   <= '0;
        select_slot_r[segment]  <= '0;
      end else begin
        select_valid_r[segment] <= fetch_valid_r[segment] && !clear;
        select_row_r[segment]   <= fetch_row_r[segment];
        select_slot_r[segment]  <= fetch_slot_r[segment];
      end
    end
  end

  // Records down the column
  always_ff @(posedge i_clk) begin
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      if (!segment_rst_n[segment]) begin
        down_valid_r[segment] <= 1'b0;
      end else if (segment + 1 < SEGMENTS) begin
        down_valid_r[segment] <= !clear && (select_valid_r[segment] || down_valid_r[segment+1]);
      end else begin
        down_valid_r[segment] <= !clear && select_valid_r[segment];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      if (select_valid_r[segment]) begin
        down_row_r[segment] <= select_row_r[segment];
        down_slot_r[segment] <= select_slot_r[segment];
        down_record_r[segment] <= segment_pick[segment];
      end else if (segment + 1 < SEGMENTS && down_valid_r[segment+1]) begin
        down_row_r[segment] <= down_row_r[segment+1];
        down_slot_r[segment] <= down_slot_r[segment+1];
        down_record_r[segment] <= down_record_r[segment+1];
      end
    end
  end

  // Requests down the column
  // The chain's bottom register is the base's request register, so the
  // lowest segment only merges its own requests into what comes down.
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_req
    if (segment + 1 < SEGMENTS) begin : g_below
      assign req_merged[segment] = (region_req & segment_mask(segment)) | req_down[segment+1];
    end else begin : g_top
      assign req_merged[segment] = region_req & segment_mask(segment);
    end

    if (segment == 0) begin : g_bottom
      assign req_down[segment] = req_merged[segment];
    end else begin : g_stage
      logic [REGION_ROWS-1:0] req_r;

      always_ff @(posedge i_clk) begin
        if (!segment_rst_n[segment]) begin
          req_r <= '0;
        end else begin
          req_r <= req_merged[segment];
        end
      end

      assign req_down[segment] = req_r;
    end
  end

  // Column base
  sgr_column_base #(
      .REGION_ROWS  (REGION_ROWS),
      .SEGMENT_ROWS (SEGMENT_ROWS),
      .COUNT_DELAY  (COUNT_DELAY),
      .SUMMARY_DELAY(SUMMARY_DELAY),
      .FINE_W       (FINE_W)
  ) u_base (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_col_index   (i_col_index),
      .i_ctrl        (i_ctrl),
      .o_ctrl        (base_ctrl),
      .o_rst_n       (base_rst_n),
      .i_requests    (req_down[0]),
      .o_grant       (up_grant[0]),
      .o_grant_row   (up_row[0]),
      .o_read_slot   (up_slot[0]),
      .i_record_valid(down_valid_r[0]),
      .i_record_slot (down_slot_r[0]),
      .i_record_row  (down_row_r[0]),
      .i_record_phase(down_record_r[0].phase),
      .i_record_tot  (down_record_r[0].tot),
      .i_record_fine (down_record_r[0].fine),
      .i_match       (region_match),
      .i_overflow    (region_overflow),
      .i_hitor       (region_hitor),
      .i_cfg_return  (region_cfg_dout[REGION_ROWS-1]),
      .o_cfg_dout    (o_cfg_dout),
      .o_valid       (o_valid),
      .o_record      (o_record),
      .o_record_fine (o_record_fine),
      .o_next_valid  (o_next_valid),
      .o_next_slot   (o_next_slot),
      .i_ready       (i_ready),
      .o_passed      (o_passed),
      .o_count       (o_count),
      .o_overflows   (o_overflows),
      .o_hitor       (o_hitor)
  );

  // Assertions
`ifndef SYNTHESIS
  // Every reset of the column has the same depth, so the checks take the
  // lowest group's
  logic check_rst_n;
  logic [REGION_ROWS-1:0] region_grant_r;
  logic [REGION_ROWS-1:0] region_fetch_r;

  assign check_rst_n = group_rst_n[0];

  always_ff @(posedge i_clk) begin
    if (!check_rst_n) begin
      region_grant_r <= '0;
      region_fetch_r <= '0;
    end else begin
      region_grant_r <= region_grant;
      region_fetch_r <= region_grant_r;
    end
  end

  a_reset_depth :
  assert property (@(posedge i_clk) ##FANOUT_DELAY
    (group_rst_n == '0 || group_rst_n == '1) && check_rst_n == $past(
      i_rst_n, FANOUT_DELAY
  ));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) (region_grant & ~region_req) == '0);
  a_record_only_after_grant :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
    (region_record_valid & ~region_fetch_r) == '0);

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_record_check
    logic [REGION_ROWS-1:0] segment_grants;
    assign segment_grants = region_grant & segment_mask(segment);

    a_one_grant_per_segment :
    assert property (@(posedge i_clk) disable iff (!check_rst_n)
      (segment_grants & (segment_grants - 1'b1)) == '0);

    logic [REGION_ROWS-1:0] segment_valid;

    assign segment_valid = region_record_valid & segment_mask(segment);

    a_one_record_in_segment :
    assert property (@(posedge i_clk) disable iff (!check_rst_n)
      (segment_valid & (segment_valid - 1'b1)) == '0);
    a_record_after_grant :
    assert property (@(posedge i_clk) disable iff (!check_rst_n)
      !select_valid_r[segment] || region_record_valid[ROW_INDEX_W'(select_row_r[segment])]);

    if (segment + 1 < SEGMENTS) begin : g_merge
      a_no_merge_collision :
      assert property (@(posedge i_clk) disable iff (!check_rst_n)
        !(select_valid_r[segment] && down_valid_r[segment+1]));
    end
  end
`endif

endmodule
