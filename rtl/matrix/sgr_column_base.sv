// Readout base at the bottom edge of one region column, hardened on its own.
// It registers the control bundle and the reset for the column, reads one
// slot at a time once the slot's trigger has settled in every region, grants
// one region per cycle against FIFO credits and keeps the records in the
// column FIFO. Its own flops take the reset from a pad in the base. It also
// counts the match bits and overflow pulses, ORs the hit-OR lines and returns
// the configuration chain. Every output leaves from a flop, and every input
// reaches its first flop through a few gates, because the wires to the
// segment stages and to the event builder are long.
module sgr_column_base
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS   = 80,
    parameter int unsigned SEGMENT_ROWS  = 20,
    parameter int unsigned COUNT_DELAY   = MATCH_COUNT_DELAY,
    parameter int unsigned SUMMARY_DELAY = 16,
    parameter int unsigned FINE_W        = 4
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic         [        COL_W-1:0]                  i_col_index,
    input  matrix_ctrl_t                                      i_ctrl,
    output matrix_ctrl_t                                      o_ctrl,
    output logic                                              o_rst_n,
    input  logic         [  REGION_ROWS-1:0]                  i_requests,
    output logic                                              o_grant,
    output logic         [        ROW_W-1:0]                  o_grant_row,
    output slot_t                                             o_read_slot,
    input  logic                                              i_record_valid,
    input  slot_t                                             i_record_slot,
    input  logic         [        ROW_W-1:0]                  i_record_row,
    input  logic         [REGION_PIXELS-1:0][    PHASE_W-1:0] i_record_phase,
    input  logic         [REGION_PIXELS-1:0][      TOT_W-1:0] i_record_tot,
    input  logic         [REGION_PIXELS-1:0][     FINE_W-1:0] i_record_fine,
    input  logic         [  REGION_ROWS-1:0]                  i_match,
    input  logic         [  REGION_ROWS-1:0]                  i_overflow,
    input  logic         [  REGION_ROWS-1:0][HITOR_LINES-1:0] i_hitor,
    input  logic                                              i_cfg_return,
    output logic                                              o_cfg_dout,
    output logic                                              o_valid,
    output col_record_t                                       o_record,
    output logic         [REGION_PIXELS-1:0][     FINE_W-1:0] o_record_fine,
    output logic                                              o_next_valid,
    output slot_t                                             o_next_slot,
    input  logic                                              i_ready,
    output slot_ptr_t                                         o_passed,
    output logic         [  COL_COUNT_W-1:0]                  o_count,
    output logic         [  COL_COUNT_W-1:0]                  o_overflows,
    output logic         [  HITOR_LINES-1:0]                  o_hitor
);

  localparam int unsigned SEGMENTS = (REGION_ROWS + SEGMENT_ROWS - 1) / SEGMENT_ROWS;
  localparam int unsigned ARBITER_GROUP_ROWS = 16;
  localparam int unsigned ROW_INDEX_W = (REGION_ROWS > 1) ? $clog2(REGION_ROWS) : 1;

  // Extra cycles we allow a region beyond its request timing, so a region
  // that settles o_req a little late still reads correctly.
  localparam int unsigned REQ_MARGIN = 2;

  // Region request settling, in cycles from the column base
  localparam int unsigned TRIGGER_SETTLE = FANOUT_DELAY + 1 + REQ_MARGIN + SEGMENTS;
  localparam int unsigned SLOT_SETTLE = 2 * SEGMENTS + 2 + REQ_MARGIN;
  localparam int unsigned SETTLE_W = $clog2(SLOT_SETTLE + 1);
  localparam int unsigned CREDIT_W = $clog2(COL_FIFO_DEPTH + 1);

  // Count and summary alignment. The match and overflow bits take one input
  // register before their tallies.
  localparam int unsigned MATCH_CYCLE = FANOUT_DELAY + 1;
  localparam int unsigned PULSE_CYCLE = FANOUT_DELAY + 1;
  localparam int unsigned MATCH_LATENCY = COUNT_DELAY - MATCH_CYCLE;
  localparam int unsigned PULSE_LATENCY = SUMMARY_DELAY - PULSE_CYCLE;

  // FIFO: head and next registers in front of a ring of the other entries
  localparam int unsigned STORE_DEPTH = COL_FIFO_DEPTH - 2;
  localparam int unsigned STORE_PTR_W = $clog2(STORE_DEPTH);

  typedef struct packed {
    slot_t slot;
    logic [ROW_W-1:0] row;
    logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase;
    logic [REGION_PIXELS-1:0][TOT_W-1:0] tot;
    logic [REGION_PIXELS-1:0][FINE_W-1:0] fine;
  } entry_t;

  localparam int unsigned FIFO_W = $bits(entry_t);

  // Column storage must stay in flip-flops, below the RAM threshold
  localparam int unsigned FLOP_ARRAY_LIMIT = 4096;

  if (FIFO_W * COL_FIFO_DEPTH >= FLOP_ARRAY_LIMIT) begin : g_fifo_too_large
    $error("sgr_column_base: a %0d-bit FIFO does not stay in flip-flops", FIFO_W * COL_FIFO_DEPTH);
  end

  if (REGION_ROWS > (1 << ROW_W) || COUNT_DELAY < MATCH_CYCLE + 2
      || SUMMARY_DELAY < PULSE_CYCLE + SEGMENTS + 2) begin : g_bad_size
    $error("sgr_column_base: %0d rows do not fit the count delays", REGION_ROWS);
  end

  logic base_rst_n;
  logic rst_n;

  matrix_ctrl_t base_ctrl_r;
  logic column_selected;
  logic clear;
  logic cfg_return_r;
  logic [SEGMENTS-1:0] cfg_return_chain_r;

  logic [REGION_ROWS-1:0] requests_r;
  logic grant_r;
  logic [ROW_W-1:0] grant_row_r;
  slot_t read_slot_r;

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
  entry_t incoming;
  entry_t head_source;
  col_record_t head_record;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] head_fine;
  logic head_valid_r;
  col_record_t head_record_r;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] head_fine_r;
  logic next_valid_r;
  entry_t next_entry_r;
  entry_t [STORE_DEPTH-1:0] store_r;
  logic [STORE_PTR_W-1:0] store_wr_ptr_r;
  logic [STORE_PTR_W-1:0] store_rd_ptr_r;
  logic [CREDIT_W-1:0] store_count_r;
  logic store_empty;
  logic head_from_next;
  logic head_from_input;
  logic next_from_store;
  logic next_from_input;
  logic store_write;
  logic [CREDIT_W-1:0] fifo_count;

  logic [REGION_ROWS-1:0] match_r;
  logic [REGION_ROWS-1:0] overflow_r;

  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_local;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_local_r;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_aligned;
  logic [SEGMENTS-1:0][HITOR_LINES-1:0] hitor_chain_r;

  function automatic logic [STORE_PTR_W-1:0] store_next(input logic [STORE_PTR_W-1:0] ptr);
    return (ptr == STORE_PTR_W'(STORE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Reset stages
  // The base stage starts the reset up the spine beside the control bundle,
  // and the pad brings it to the base's own flops at the depth of the regions.
  sgr_reset_pipe #(
      .STAGES(1)
  ) u_reset_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(base_rst_n)
  );

  sgr_reset_pipe #(
      .STAGES(FANOUT_DELAY - 1)
  ) u_reset_pad (
      .i_clk  (i_clk),
      .i_rst_n(base_rst_n),
      .o_rst_n(rst_n)
  );

  assign o_rst_n = base_rst_n;

  // Column base register
  assign column_selected = i_ctrl.cfg_all || (i_ctrl.cfg_col == i_col_index);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      base_ctrl_r <= '0;
    end else begin
      base_ctrl_r <= i_ctrl;
      base_ctrl_r.cfg_shift <= i_ctrl.cfg_shift && column_selected;
      base_ctrl_r.cfg_din <= i_ctrl.cfg_recirculate ? cfg_return_r : i_ctrl.cfg_din;
    end
  end

  assign clear = base_ctrl_r.clear;
  assign o_ctrl = base_ctrl_r;

  // Matched slots as the regions settle them
  assign base_trigger = (base_ctrl_r.bcast.kind == BCAST_TRIGGER) && !clear;

  sgr_column_delay #(
      .WIDTH (1),
      .STAGES(TRIGGER_SETTLE)
  ) u_trigger_settle (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (base_trigger),
      .o_data (trigger_settled)
  );

  // Read control
  assign settled = (settle_r == SETTLE_W'(SLOT_SETTLE));
  assign gather = !granting_r && settled && (matched_ptr_r != read_ptr_r) && !clear;
  assign slot_done = granting_r && !arbiter_busy;
  assign grant_enable = granting_r && (credit_r != '0) && !clear;

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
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

  // Requests
  // This register is the bottom stage of the request chain down the column.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      requests_r <= '0;
    end else begin
      requests_r <= i_requests;
    end
  end

  sgr_column_arbiter #(
      .REGION_ROWS(REGION_ROWS),
      .GROUP_ROWS (ARBITER_GROUP_ROWS)
  ) u_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_flush   (clear),
      .i_load    (gather),
      .i_requests(requests_r),
      .i_enable  (grant_enable),
      .o_busy    (arbiter_busy),
      .o_grant   (grant),
      .o_row     (grant_row)
  );

  // Grant and read slot, first stage up the column
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      grant_r     <= 1'b0;
      grant_row_r <= '0;
      read_slot_r <= '0;
    end else begin
      grant_r     <= grant;
      grant_row_r <= grant_row;
      read_slot_r <= read_ptr_r[SLOT_W-1:0];
    end
  end

  assign o_grant = grant_r;
  assign o_grant_row = grant_row_r;
  assign o_read_slot = read_slot_r;

  // Column FIFO
  // Entries fill the head register first, then the next register, then the
  // ring, so a push into a FIFO that is empty or drains shows on the
  // outputs in the next cycle and a pop moves the next entry up in one cycle.
  assign push = i_record_valid && !clear;
  assign pop = head_valid_r && i_ready;
  assign store_empty = (store_count_r == '0);

  assign incoming.slot = i_record_slot;
  assign incoming.row = i_record_row;
  assign incoming.phase = i_record_phase;
  assign incoming.tot = i_record_tot;
  assign incoming.fine = i_record_fine;

  assign head_from_next = pop && next_valid_r;
  assign head_from_input = push && (pop ? !next_valid_r : !head_valid_r);
  assign next_from_store = pop && !store_empty;
  assign next_from_input = push && head_valid_r
      && (pop ? (next_valid_r && store_empty) : !next_valid_r);
  assign store_write = push && (!store_empty || (next_valid_r && !pop));

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
      head_valid_r   <= 1'b0;
      next_valid_r   <= 1'b0;
      store_wr_ptr_r <= '0;
      store_rd_ptr_r <= '0;
      store_count_r  <= '0;
    end else begin
      head_valid_r <= head_from_next || head_from_input || (head_valid_r && !pop);
      next_valid_r <= next_from_store || next_from_input || (next_valid_r && !pop);
      if (store_write) begin
        store_wr_ptr_r <= store_next(store_wr_ptr_r);
      end
      if (next_from_store) begin
        store_rd_ptr_r <= store_next(store_rd_ptr_r);
      end
      store_count_r <= store_count_r + CREDIT_W'(store_write) - CREDIT_W'(next_from_store);
    end
  end

  // The ring entry at the write pointer is free whenever a record arrives, so
  // it takes every record and the pointer moves only for one that stays in
  // the ring. This keeps i_ready out of the ring's write enables.
  always_ff @(posedge i_clk) begin
    if (i_record_valid) begin
      store_r[store_wr_ptr_r] <= incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_from_store) begin
      next_entry_r <= store_r[store_rd_ptr_r];
    end else if (next_from_input) begin
      next_entry_r <= incoming;
    end
  end

  assign fifo_count  = CREDIT_W'(head_valid_r) + CREDIT_W'(next_valid_r) + store_count_r;

  // Record decode into the head register
  // Regions and FIFO keep a phase code per pixel, and a code from PHASES up
  // marks a pixel without a hit, whose phase, ToT and fine code read as zero.
  assign head_source = head_from_next ? next_entry_r : incoming;

  always_comb begin
    head_record = '0;
    head_fine = '0;
    head_record.slot = head_source.slot;
    head_record.row = head_source.row;
    head_record.col = i_col_index;
    for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
      if (head_source.phase[pixel] < PHASE_W'(PHASES)) begin
        head_record.data.hitmap[pixel] = 1'b1;
        head_record.data.phase[pixel] = head_source.phase[pixel];
        head_record.data.tot[pixel] = head_source.tot[pixel];
        head_fine[pixel] = head_source.fine[pixel];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_from_next || head_from_input) begin
      head_record_r <= head_record;
      head_fine_r   <= head_fine;
    end
  end

  assign o_valid = head_valid_r;
  assign o_record = head_record_r;
  assign o_record_fine = head_fine_r;
  assign o_next_valid = next_valid_r;
  assign o_next_slot = next_entry_r.slot;

  // Match and overflow input registers
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      match_r <= '0;
      overflow_r <= '0;
    end else begin
      match_r <= i_match;
      overflow_r <= i_overflow;
    end
  end

  // Match count
  sgr_column_tally #(
      .REGION_ROWS (REGION_ROWS),
      .SEGMENT_ROWS(SEGMENT_ROWS),
      .COUNT_W     (COL_COUNT_W),
      .LATENCY     (MATCH_LATENCY - 1)
  ) u_match_tally (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_bits (match_r),
      .o_count(o_count)
  );

  // Overflow count
  sgr_column_tally #(
      .REGION_ROWS (REGION_ROWS),
      .SEGMENT_ROWS(SEGMENT_ROWS),
      .COUNT_W     (COL_COUNT_W),
      .LATENCY     (PULSE_LATENCY - 1)
  ) u_overflow_tally (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_bits (overflow_r),
      .o_count(o_overflows)
  );

  // Hit-OR lines, same timing as the overflow count
  always_comb begin
    hitor_local = '0;
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      hitor_local[row/SEGMENT_ROWS] |= i_hitor[row];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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
        .i_rst_n(rst_n),
        .i_data (hitor_local_r[segment]),
        .o_data (hitor_aligned[segment])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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
      .i_rst_n(rst_n),
      .i_data (hitor_chain_r[0]),
      .o_data (o_hitor)
  );

  // Configuration chain return
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cfg_return_chain_r <= '0;
      cfg_return_r <= 1'b0;
    end else begin
      cfg_return_chain_r[SEGMENTS-1] <= i_cfg_return;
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
  logic moved_r;
  slot_t moved_slot_r;
  logic [STORE_PTR_W:0] store_sum;
  logic [STORE_PTR_W-1:0] store_end;

  // The FIFO keeps push order, so records leave in slot order when they enter
  // in it. A push lies in the read window of at most two slots, passed and read.
  assign push_ahead = push && (i_record_slot != passed_ptr_r[SLOT_W-1:0]);
  assign store_sum = (STORE_PTR_W + 1)'(store_rd_ptr_r) + (STORE_PTR_W + 1)'(store_count_r);
  assign store_end = STORE_PTR_W'((32'(store_sum) >= STORE_DEPTH) ? 32'(store_sum) - STORE_DEPTH
      : 32'(store_sum));

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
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
    if (!rst_n) begin
      trip_r <= '0;
    end else begin
      trip_r <= clear ? '0 : {trip_r[RECORD_TRIP-2:0], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hold_r <= 1'b0;
      moved_r <= 1'b0;
      moved_slot_r <= '0;
      hold_record_r <= '0;
      hold_fine_r <= '0;
      pushed_ahead_r <= 1'b0;
      ahead_base_r <= '0;
      passed_last_r <= '0;
    end else begin
      hold_r <= o_valid && !i_ready && !clear;
      moved_r <= o_next_valid && i_ready && !clear;
      moved_slot_r <= o_next_slot;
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
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    o_valid && !i_ready |=> o_valid && $stable(
      {o_record, o_record_fine}
  ));
`endif

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!rst_n) !pop || fifo_count != '0);
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    !push || 32'(fifo_count) < COL_FIFO_DEPTH);
  a_fifo_fill_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (head_valid_r || !next_valid_r) && (next_valid_r || store_empty));
  a_store_pointers :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    32'(store_count_r) <= STORE_DEPTH && 32'(store_rd_ptr_r) < STORE_DEPTH
        && store_wr_ptr_r == store_end);
  a_credit_balance :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    32'(credit_r) + 32'(inflight_r) + 32'(fifo_count) == COL_FIFO_DEPTH);
  a_grant_once_per_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !grant || !granted_rows_r[ROW_INDEX_W'(grant_row)]);
  a_grant_in_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) !grant || 32'(grant_row) < REGION_ROWS);
  a_trigger_slot_order :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !base_trigger || base_ctrl_r.bcast.slot == seen_ptr_r[SLOT_W-1:0]);
  a_push_in_read_window :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    !push || SLOT_PTR_W'(i_record_slot - passed_ptr_r[SLOT_W-1:0])
        <= SLOT_PTR_W'(read_ptr_r - passed_ptr_r));
  // No record of the passed slot enters after one of the slot being read
  a_records_in_slot_order :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !(push && pushed_ahead_r && ahead_base_r == passed_ptr_r) || push_ahead);
  a_slot_finishes :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !granting_r || 32'(enabled_r) <= REGION_ROWS);
  a_passed_steps :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    SLOT_PTR_W'(passed_ptr_r - passed_last_r) <= 1);
  a_passed_behind_read :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    SLOT_PTR_W'(read_ptr_r - passed_ptr_r) <= 1);
  a_record_round_trip :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear) push == trip_r[RECORD_TRIP-1]);
  a_next_moves_up :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !moved_r || (o_valid && o_record.slot == moved_slot_r));
  a_record_held :
  assert property (@(posedge i_clk) disable iff (!rst_n || clear)
    !hold_r || (o_valid && o_record == hold_record_r && o_record_fine == hold_fine_r));

`ifdef FORMAL
  c_grant :
  cover property (@(posedge i_clk) disable iff (!rst_n) grant);
  c_slot_done :
  cover property (@(posedge i_clk) disable iff (!rst_n) slot_done && granted_rows_r != '0);
  c_two_slots_in :
  cover property (@(posedge i_clk) disable iff (!rst_n)
    push && !push_ahead && read_ptr_r != passed_ptr_r);
  c_grant_under_backpressure :
  cover property (@(posedge i_clk) disable iff (!rst_n) grant && o_valid && !i_ready);
`endif
`endif

endmodule
