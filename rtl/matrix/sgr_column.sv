// One region column with its readout at the bottom edge. The control bundle
// is registered at the column base and climbs the column with a register
// every CTRL_GROUP_ROWS regions, padded so that every region sees it exactly
// FANOUT_DELAY cycles after the matrix input. The base reads one slot at a
// time: once the slot's trigger has settled in every region it gathers the
// request bits, grants one region per cycle against FIFO credits, and the
// records come back down a merging chain into the column FIFO. Match bits and
// overflow pulses are counted per segment and summed down the column at a
// fixed latency.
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
  localparam int unsigned ARBITER_GROUP_ROWS = 16;
  localparam int unsigned CTRL_W = $bits(matrix_ctrl_t);
  localparam int unsigned ROW_INDEX_W = (REGION_ROWS > 1) ? $clog2(REGION_ROWS) : 1;

  // Region code slice, never narrower than one bit per pixel, so that a
  // FINE_W 0 build stops on its range check alone
  localparam int unsigned REGION_CODE_W = REGION_PIXELS * ((FINE_W > 0) ? FINE_W : 1);

  // Extra cycles we allow a region beyond its request timing, so a region
  // that settles o_req a little late still reads correctly.
  localparam int unsigned REQ_MARGIN = 2;

  // Region request settling, in cycles from the column base
  localparam int unsigned TRIGGER_SETTLE = FANOUT_DELAY + 1 + REQ_MARGIN + SEGMENTS;
  localparam int unsigned SLOT_SETTLE = 2 * SEGMENTS + 2 + REQ_MARGIN;
  localparam int unsigned SETTLE_W = $clog2(SLOT_SETTLE + 1);
  localparam int unsigned CREDIT_W = $clog2(COL_FIFO_DEPTH + 1);

  // Count and summary alignment
  localparam int unsigned MATCH_CYCLE = FANOUT_DELAY + 1;
  localparam int unsigned PULSE_CYCLE = FANOUT_DELAY + 1;
  localparam int unsigned MATCH_LATENCY = COUNT_DELAY - MATCH_CYCLE;
  localparam int unsigned PULSE_LATENCY = SUMMARY_DELAY - PULSE_CYCLE;

  typedef struct packed {
    logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase;
    logic [REGION_PIXELS-1:0][TOT_W-1:0]   tot;
    logic [REGION_PIXELS-1:0][FINE_W-1:0]  fine;
  } coded_record_t;

  localparam int unsigned FIFO_W = SLOT_W + ROW_W + $bits(coded_record_t);

  // Column storage must stay in flip-flops, below the RAM threshold
  localparam int unsigned FLOP_ARRAY_LIMIT = 4096;

  if (FINE_W < 1 || FINE_W > FINE_W_MAX) begin : g_bad_fine
    $error("sgr_column: FINE_W %0d is outside 1 to %0d", FINE_W, FINE_W_MAX);
  end

  if (FIFO_W * COL_FIFO_DEPTH >= FLOP_ARRAY_LIMIT) begin : g_fifo_too_large
    $error("sgr_column: a %0d-bit FIFO does not stay in flip-flops", FIFO_W * COL_FIFO_DEPTH);
  end

  if (CTRL_GROUPS > FANOUT_DELAY || REGION_ROWS > (1 << ROW_W) || COUNT_DELAY <= MATCH_CYCLE
      || SUMMARY_DELAY <= PULSE_CYCLE + SEGMENTS) begin : g_bad_size
    $error("sgr_column: %0d rows do not fit the fan-out and count delays", REGION_ROWS);
  end

  function automatic logic [REGION_ROWS-1:0] segment_mask(input int unsigned segment);
    logic [REGION_ROWS-1:0] mask;
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      mask[row] = (row / SEGMENT_ROWS) == segment;
    end
    return mask;
  endfunction

  matrix_ctrl_t base_ctrl_r;
  logic column_selected;
  logic clear;
  logic cfg_return_r;
  logic [SEGMENTS-1:0] cfg_return_chain_r;
  matrix_ctrl_t group_ctrl[CTRL_GROUPS];

  logic [REGION_ROWS-1:0] region_req;
  logic [REGION_ROWS-1:0] region_grant;
  logic [REGION_ROWS-1:0] region_record_valid;
  coded_record_t region_record[REGION_ROWS];
  coded_record_t segment_record[SEGMENTS][SEGMENT_ROWS];
  logic [REGION_ROWS-1:0] region_match;
  logic [REGION_ROWS-1:0] region_overflow;
  logic [REGION_ROWS-1:0][HITOR_LINES-1:0] region_hitor;
  logic [REGION_ROWS-1:0] region_cfg_dout;

  logic [SEGMENTS-1:0] up_grant_r;
  logic [SEGMENTS-1:0][ROW_W-1:0] up_row_r;
  slot_t [SEGMENTS-1:0] up_slot_r;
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
  logic [SEGMENTS-1:0][REGION_ROWS-1:0] req_chain_r;

  logic base_trigger;
  logic trigger_settled;
  slot_ptr_t read_ptr_r;
  slot_ptr_t matched_ptr_r;
  slot_ptr_t passed_ptr_r;
  logic [SETTLE_W-1:0] settle_r;
  logic granting_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] inflight_r;
  logic settled;
  logic gather;
  logic slot_done;
  logic grant_enable;
  logic grant;
  logic [ROW_W-1:0] grant_row;
  logic arbiter_busy;

  logic push;
  logic pop;
  logic fifo_ready;
  logic [FIFO_W-1:0] fifo_data;
  logic [FIFO_W-1:0] fifo_next;
  logic [FIFO_W-SLOT_W-1:0] next_rest_unused;
  logic [$clog2(COL_FIFO_DEPTH):0] fifo_count;

  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_local;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_local_r;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_aligned;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_chain_r;

  // Column base register
  assign column_selected = i_ctrl.cfg_all || (i_ctrl.cfg_col == i_col_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_ctrl_r <= '0;
    end else begin
      base_ctrl_r <= i_ctrl;
      base_ctrl_r.cfg_shift <= i_ctrl.cfg_shift && column_selected;
      base_ctrl_r.cfg_din <= i_ctrl.cfg_recirculate ? cfg_return_r : i_ctrl.cfg_din;
    end
  end

  assign clear = base_ctrl_r.clear;

  // Control spine and group padding
  for (genvar group = 0; group < CTRL_GROUPS; group++) begin : g_ctrl_group
    matrix_ctrl_t spine;

    if (group == 0) begin : g_base
      assign spine = base_ctrl_r;
    end else begin : g_hop
      matrix_ctrl_t spine_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          spine_r <= '0;
        end else begin
          spine_r <= g_ctrl_group[group-1].spine;
        end
      end

      assign spine = spine_r;
    end

    sgr_column_delay #(
        .WIDTH (CTRL_W),
        .STAGES(FANOUT_DELAY - 1 - group)
    ) u_pad (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (spine),
        .o_data (group_ctrl[group])
    );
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
        .i_rst_n       (i_rst_n),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_grant_r <= '0;
      up_row_r   <= '0;
      up_slot_r  <= '0;
    end else begin
      up_grant_r[0] <= grant;
      up_row_r[0]   <= grant_row;
      up_slot_r[0]  <= read_ptr_r[SLOT_W-1:0];
      for (int unsigned segment = 1; segment < SEGMENTS; segment++) begin
        up_grant_r[segment] <= up_grant_r[segment-1];
        up_row_r[segment]   <= up_row_r[segment-1];
        up_slot_r[segment]  <= up_slot_r[segment-1];
      end
    end
  end

  // The near segments wait for the far ones, so every record takes the same
  // round trip and records reach the base in grant order without gaps.
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_up_pad
    sgr_column_delay #(
        .WIDTH (1 + ROW_W + SLOT_W),
        .STAGES(2 * (SEGMENTS - 1 - segment))
    ) u_pad (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data ({up_grant_r[segment], up_row_r[segment], up_slot_r[segment]}),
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
    if (!i_rst_n) begin
      fetch_valid_r <= '0;
      fetch_row_r   <= '0;
      fetch_slot_r  <= '0;
    end else begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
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
    if (!i_rst_n) begin
      select_valid_r <= '0;
      select_row_r   <= '0;
      select_slot_r  <= '0;
    end else begin
      select_valid_r <= fetch_valid_r & ~{SEGMENTS{clear}};
      select_row_r   <= fetch_row_r;
      select_slot_r  <= fetch_slot_r;
    end
  end

  // Records down the column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_valid_r <= '0;
    end else begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        if (segment + 1 < SEGMENTS) begin
          down_valid_r[segment] <= !clear && (select_valid_r[segment] || down_valid_r[segment+1]);
        end else begin
          down_valid_r[segment] <= !clear && select_valid_r[segment];
        end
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_chain_r <= '0;
    end else begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        if (segment + 1 < SEGMENTS) begin
          req_chain_r[segment] <= (region_req & segment_mask(segment)) | req_chain_r[segment+1];
        end else begin
          req_chain_r[segment] <= region_req & segment_mask(segment);
        end
      end
    end
  end

  // Matched slots as the regions settle them
  assign base_trigger = (base_ctrl_r.bcast.kind == BCAST_TRIGGER) && !clear;

  sgr_column_delay #(
      .WIDTH (1),
      .STAGES(TRIGGER_SETTLE)
  ) u_trigger_settle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (base_trigger),
      .o_data (trigger_settled)
  );

  // Read control
  assign settled = (settle_r == SETTLE_W'(SLOT_SETTLE));
  assign gather = !granting_r && settled && (matched_ptr_r != read_ptr_r) && !clear;
  assign slot_done = granting_r && !arbiter_busy;
  assign grant_enable = granting_r && (credit_r != '0) && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      read_ptr_r <= '0;
      matched_ptr_r <= '0;
      passed_ptr_r <= '0;
      settle_r <= '0;
      granting_r <= 1'b0;
      credit_r <= CREDIT_W'(COL_FIFO_DEPTH);
      inflight_r <= '0;
    end else begin
      if (trigger_settled) begin
        matched_ptr_r <= matched_ptr_r + 1'b1;
      end

      if (gather) begin
        granting_r <= 1'b1;
      end else if (slot_done) begin
        granting_r <= 1'b0;
      end

      if (slot_done) begin
        read_ptr_r <= read_ptr_r + 1'b1;
        settle_r   <= '0;
      end else if (!settled) begin
        settle_r <= settle_r + 1'b1;
      end

      credit_r   <= credit_r - CREDIT_W'(grant) + CREDIT_W'(pop);
      inflight_r <= inflight_r + CREDIT_W'(grant) - CREDIT_W'(push);

      if (inflight_r == '0) begin
        passed_ptr_r <= read_ptr_r;
      end
    end
  end

  assign o_passed = passed_ptr_r;

  sgr_column_arbiter #(
      .REGION_ROWS(REGION_ROWS),
      .GROUP_ROWS (ARBITER_GROUP_ROWS)
  ) u_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (clear),
      .i_load    (gather),
      .i_requests(req_chain_r[0]),
      .i_enable  (grant_enable),
      .o_busy    (arbiter_busy),
      .o_grant   (grant),
      .o_row     (grant_row)
  );

  // Column FIFO
  assign push = down_valid_r[0] && !clear;
  assign pop  = o_valid && i_ready;

  sgr_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(COL_FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (clear),
      .i_valid     (push),
      .i_data      ({down_slot_r[0], down_row_r[0], down_record_r[0]}),
      .o_ready     (fifo_ready),
      .o_valid     (o_valid),
      .o_data      (fifo_data),
      .i_ready     (i_ready),
      .o_next_valid(o_next_valid),
      .o_next_data (fifo_next),
      .o_count     (fifo_count)
  );

  // Only the slot of the entry behind the head goes to the event builder
  assign {o_next_slot, next_rest_unused} = fifo_next;

  // Record decode
  // Regions and FIFO keep a phase code per pixel, and a code from PHASES up
  // marks a pixel without a hit, whose phase, ToT and fine code read as zero.
  always_comb begin
    coded_record_t coded;
    o_record = '0;
    o_record_fine = '0;
    {o_record.slot, o_record.row, coded} = fifo_data;
    o_record.col = i_col_index;
    for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
      if (coded.phase[pixel] < PHASE_W'(PHASES)) begin
        o_record.data.hitmap[pixel] = 1'b1;
        o_record.data.phase[pixel] = coded.phase[pixel];
        o_record.data.tot[pixel] = coded.tot[pixel];
        o_record_fine[pixel] = coded.fine[pixel];
      end
    end
  end

  // Match count
  sgr_column_tally #(
      .REGION_ROWS (REGION_ROWS),
      .SEGMENT_ROWS(SEGMENT_ROWS),
      .COUNT_W     (COL_COUNT_W),
      .LATENCY     (MATCH_LATENCY)
  ) u_match_tally (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (region_match),
      .o_count(o_count)
  );

  // Overflow count
  sgr_column_tally #(
      .REGION_ROWS (REGION_ROWS),
      .SEGMENT_ROWS(SEGMENT_ROWS),
      .COUNT_W     (COL_COUNT_W),
      .LATENCY     (PULSE_LATENCY)
  ) u_overflow_tally (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (region_overflow),
      .o_count(o_overflows)
  );

  // Hit-OR lines, same timing as the overflow count
  always_comb begin
    hitor_local = '0;
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      hitor_local[row/SEGMENT_ROWS] |= region_hitor[row];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hitor_local_r <= '0;
    end else begin
      hitor_local_r <= hitor_local;
    end
  end

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_hitor
    sgr_column_delay #(
        .WIDTH (HITOR_LINES),
        .STAGES(SEGMENTS - 1 - segment)
    ) u_align (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (hitor_local_r[segment]),
        .o_data (hitor_aligned[segment])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hitor_chain_r <= '0;
    end else begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        if (segment + 1 < SEGMENTS) begin
          hitor_chain_r[segment] <= hitor_aligned[segment] | hitor_chain_r[segment+1];
        end else begin
          hitor_chain_r[segment] <= hitor_aligned[segment];
        end
      end
    end
  end

  sgr_column_delay #(
      .WIDTH (HITOR_LINES),
      .STAGES(PULSE_LATENCY - SEGMENTS - 1)
  ) u_hitor_pad (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (hitor_chain_r[0]),
      .o_data (o_hitor)
  );

  // Configuration chain return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_return_chain_r <= '0;
      cfg_return_r <= 1'b0;
    end else begin
      cfg_return_chain_r[SEGMENTS-1] <= region_cfg_dout[REGION_ROWS-1];
      for (int unsigned segment = 0; segment + 1 < SEGMENTS; segment++) begin
        cfg_return_chain_r[segment] <= cfg_return_chain_r[segment+1];
      end
      cfg_return_r <= cfg_return_chain_r[0];
    end
  end

  assign o_cfg_dout = cfg_return_r;

  // Assertions
`ifndef SYNTHESIS
  // Grant to FIFO push, the same for every row
  localparam int unsigned RECORD_TRIP = 2 * SEGMENTS + 2;

  logic [REGION_ROWS-1:0] granted_rows_r;
  logic [REGION_ROWS-1:0] region_grant_r;
  logic [REGION_ROWS-1:0] region_fetch_r;
  logic [RECORD_TRIP-1:0] trip_r;
  slot_ptr_t seen_ptr_r;
  logic push_ahead;
  logic pushed_ahead_r;
  slot_ptr_t ahead_base_r;
  logic [ROW_W:0] enabled_r;
  logic hold_r;
  col_record_t hold_record_r;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] hold_fine_r;
  slot_ptr_t passed_last_r;

  // The FIFO keeps push order, so records leave in slot order when they enter
  // in it. A push lies in the read window of at most two slots, passed and read.
  assign push_ahead = push && (down_slot_r[0] != passed_ptr_r[SLOT_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      granted_rows_r <= '0;
      seen_ptr_r <= '0;
      enabled_r <= '0;
    end else begin
      if (gather) begin
        granted_rows_r <= '0;
      end else if (grant) begin
        granted_rows_r[ROW_INDEX_W'(grant_row)] <= 1'b1;
      end
      if (base_trigger) begin
        seen_ptr_r <= seen_ptr_r + 1'b1;
      end
      if (gather) begin
        enabled_r <= '0;
      end else if (grant_enable && enabled_r != '1) begin
        enabled_r <= enabled_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_grant_r <= '0;
      region_fetch_r <= '0;
      trip_r <= '0;
    end else begin
      region_grant_r <= region_grant;
      region_fetch_r <= region_grant_r;
      trip_r <= clear ? '0 : {trip_r[RECORD_TRIP-2:0], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_record_r <= '0;
      hold_fine_r <= '0;
      pushed_ahead_r <= 1'b0;
      ahead_base_r <= '0;
      passed_last_r <= '0;
    end else begin
      hold_r <= o_valid && !i_ready && !clear;
      if (clear) begin
        pushed_ahead_r <= 1'b0;
      end else if (push_ahead) begin
        pushed_ahead_r <= 1'b1;
        ahead_base_r   <= passed_ptr_r;
      end else if (ahead_base_r != passed_ptr_r) begin
        pushed_ahead_r <= 1'b0;
      end
      hold_record_r <= o_record;
      hold_fine_r   <= o_record_fine;
      passed_last_r <= clear ? '0 : passed_ptr_r;
    end
  end

`ifndef FORMAL
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_valid && !i_ready |=> o_valid && $stable(
      {o_record, o_record_fine}
  ));
`endif

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || fifo_ready);
  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop || fifo_count != '0);
  a_credit_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(credit_r) + 32'(inflight_r) + 32'(fifo_count) == COL_FIFO_DEPTH);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (region_grant & ~region_req) == '0);
  a_grant_once_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !grant || !granted_rows_r[ROW_INDEX_W'(grant_row)]);
  a_grant_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant || 32'(grant_row) < REGION_ROWS);
  a_trigger_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !base_trigger || base_ctrl_r.bcast.slot == seen_ptr_r[SLOT_W-1:0]);
  a_push_in_read_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !push || SLOT_PTR_W'(down_slot_r[0] - passed_ptr_r[SLOT_W-1:0])
        <= SLOT_PTR_W'(read_ptr_r - passed_ptr_r));
  // No record of the passed slot enters after one of the slot being read
  a_records_in_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !(push && pushed_ahead_r && ahead_base_r == passed_ptr_r) || push_ahead);
  a_slot_finishes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !granting_r || 32'(enabled_r) <= REGION_ROWS);
  a_passed_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    SLOT_PTR_W'(passed_ptr_r - passed_last_r) <= 1);
  a_passed_behind_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    SLOT_PTR_W'(read_ptr_r - passed_ptr_r) <= 1);
  a_record_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) push == trip_r[RECORD_TRIP-1]);
  a_record_only_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (region_record_valid & ~region_fetch_r) == '0);
  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !hold_r || (o_valid && o_record == hold_record_r && o_record_fine == hold_fine_r));

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_record_check
    logic [REGION_ROWS-1:0] segment_grants;
    assign segment_grants = region_grant & segment_mask(segment);

    a_one_grant_per_segment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (segment_grants & (segment_grants - 1'b1)) == '0);

    logic [REGION_ROWS-1:0] segment_valid;

    assign segment_valid = region_record_valid & segment_mask(segment);

    a_one_record_in_segment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (segment_valid & (segment_valid - 1'b1)) == '0);
    a_record_after_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !select_valid_r[segment] || region_record_valid[ROW_INDEX_W'(select_row_r[segment])]);

    if (segment + 1 < SEGMENTS) begin : g_merge
      a_no_merge_collision :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(select_valid_r[segment] && down_valid_r[segment+1]));
    end
  end

`ifdef FORMAL
  c_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant);
  c_slot_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_done && granted_rows_r != '0);
  c_two_slots_in :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !push_ahead && read_ptr_r != passed_ptr_r);
  c_grant_under_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant && o_valid && !i_ready);
`endif
`endif

endmodule
