// Proof harness of one column readout with stand-in regions
module sgr_formal_column
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS  = 4,
    parameter int unsigned BUFFER_DEPTH = 4,
    parameter int unsigned MAX_LATENCY  = 63,
    parameter int unsigned FINE_W       = 4
) (
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input matrix_ctrl_t                                        i_ctrl,
    input logic         [       REGION_ROWS*REGION_PIXELS-1:0] i_disc,
    input logic         [       REGION_ROWS*REGION_PIXELS-1:0] i_tdc_hit,
    input logic         [REGION_ROWS*REGION_PIXELS*FINE_W-1:0] i_tdc_code,
    input logic                                                i_ready,
    input logic                                                i_watch
);

  // The specification's clear lasts 16 crossings (136 cycles at least). We
  // assume a shorter one, which still outlasts the trigger settling delay.
  localparam int unsigned CLEAR_MIN = 24;

  logic init_r = 1'b1;
  logic column_rst_n;
  slot_t slot_r;
  logic [4:0] clear_cycles_r;

  // The column's flops, and the periphery that drives i_ctrl, take the reset
  // FANOUT_DELAY stages after i_rst_n. The harness follows the column's.
  assign column_rst_n = u_column.group_rst_n[0];

  always_ff @(posedge i_clk) begin
    if (!column_rst_n || !i_ctrl.clear) begin
      clear_cycles_r <= '0;
    end else if (clear_cycles_r != 5'(CLEAR_MIN)) begin
      clear_cycles_r <= clear_cycles_r + 1'b1;
    end
  end

  // Trigger items carry consecutive slots, restarted by a clear
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!column_rst_n || i_ctrl.clear) begin
      slot_r <= '0;
    end else if (i_ctrl.bcast.kind == BCAST_TRIGGER) begin
      slot_r <= slot_r + 1'b1;
    end
  end

  // The proof starts as a reset is released: the last stage of each reset pad
  // is low and every stage before it high, so the column's flops are reset in
  // the first cycle and run from the second. A reset sent in the first cycle
  // would hold the column for nine of the cycles that the base case checks.
  localparam logic [FANOUT_DELAY-2:0] RELEASE = {1'b0, {(FANOUT_DELAY - 2) {1'b1}}};

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || (u_column.u_base.u_reset_stage.g_stages.stage_r
      && u_column.u_base.u_reset_pad.g_stages.stage_r == RELEASE
      && u_column.g_ctrl_group[0].u_reset_pad.g_stages.stage_r == RELEASE));
  // Induction helper. Both pads shift the base stage's output, so the base
  // and the regions are reset in the same cycles.
  a_reset_pads :
  assert property (@(posedge i_clk) u_column.u_base.u_reset_pad.g_stages.stage_r
      == u_column.g_ctrl_group[0].u_reset_pad.g_stages.stage_r);

  m_clear_length :
  assume property (@(posedge i_clk)
    i_ctrl.clear || clear_cycles_r == '0 || clear_cycles_r == 5'(CLEAR_MIN));
  m_trigger_slot :
  assume property (@(posedge i_clk)
    i_ctrl.bcast.kind != BCAST_TRIGGER || i_ctrl.clear || i_ctrl.bcast.slot == slot_r);

  // Induction helpers. Cycles since the column's own clear ended, counted
  // up to the trigger settling delay
  localparam int unsigned TRIGGER_SETTLE = FANOUT_DELAY + 1 + 2 + 1;
  localparam int unsigned PAD_STAGES = FANOUT_DELAY - 1;
  localparam int unsigned STORE_DEPTH = COL_FIFO_DEPTH - 2;

  logic [4:0] since_clear_r;
  logic [PAD_STAGES-1:0] pad_clear;
  logic [TRIGGER_SETTLE-1:0] settle_line;

  always_ff @(posedge i_clk) begin
    if (!column_rst_n || u_column.clear) begin
      since_clear_r <= '0;
    end else if (since_clear_r < 5'(TRIGGER_SETTLE)) begin
      since_clear_r <= since_clear_r + 1'b1;
    end
  end

  for (genvar k = 0; k < PAD_STAGES; k++) begin : g_pad
    matrix_ctrl_t stage;
    assign stage = u_column.g_ctrl_group[0].u_pad.g_stages.stage_r[k];
    assign pad_clear[k] = stage.clear;
  end

  assign settle_line = u_column.u_base.u_trigger_settle.g_stages.stage_r;

  // Trigger items in the settling line are those seen since the clear, and a
  // clear long enough empties it
  a_settle_line :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.clear ? (clear_cycles_r < 5'(TRIGGER_SETTLE + 1) || settle_line == '0)
        : u_column.u_base.seen_ptr_r
        == u_column.u_base.matched_ptr_r + slot_ptr_t'($countones(settle_line)));
  a_settle_line_young :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.clear || 32'(since_clear_r) >= TRIGGER_SETTLE || (settle_line >> since_clear_r) == '0);
  a_slot_seen :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.u_base.base_ctrl_r.clear || slot_r == u_column.u_base.seen_ptr_r[SLOT_W-1:0]
        + SLOT_W'(u_column.u_base.base_trigger));

  // The regions see the clear through the padding line, which holds it only
  // just after the column's own clear
  a_pad_clear :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    32'(since_clear_r) > PAD_STAGES || u_column.clear
        || (pad_clear & ((PAD_STAGES'(1) << since_clear_r) - 1'b1)) == '0);
  a_pad_clear_old :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.clear || 32'(since_clear_r) <= PAD_STAGES || pad_clear == '0);

  // Arbiter state against the gathered requests and the grants of the slot
  logic [15:0] arbiter_requests;
  logic [3:0] arbiter_candidate;
  logic [REGION_ROWS-1:0] granted_rows;

  assign arbiter_requests = u_column.u_base.u_arbiter.requests_r[0];
  assign arbiter_candidate = u_column.u_base.u_arbiter.candidate_r[0];
  assign granted_rows = u_column.u_base.granted_rows_r;

  a_arbiter_busy :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.u_base.u_arbiter.busy_r[0] == (arbiter_requests != '0)
        && arbiter_requests[15:REGION_ROWS] == '0);
  a_arbiter_candidate :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.u_base.u_arbiter.busy_r[0] || (arbiter_requests[arbiter_candidate]
        && (arbiter_requests & ((16'd1 << arbiter_candidate) - 1'b1)) == '0));
  a_arbiter_idle :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.u_base.granting_r || arbiter_requests == '0);
  a_granted_rows :
  assert property (@(posedge i_clk) disable iff (!column_rst_n || u_column.clear)
    !u_column.u_base.granting_r || ((granted_rows & arbiter_requests[REGION_ROWS-1:0]) == '0
        && 32'(u_column.u_base.enabled_r) == 32'($countones(granted_rows))));
  a_granting_late :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.u_base.granting_r || 32'(since_clear_r) >= TRIGGER_SETTLE);

  // Records in flight carry a slot between the passed and the read slot
  slot_ptr_t read_window;
  assign read_window = u_column.u_base.read_ptr_r - u_column.u_base.passed_ptr_r;

  function automatic logic in_window(input slot_t slot);
    return slot_ptr_t'(slot_t'(slot - u_column.u_base.passed_ptr_r[SLOT_W-1:0])) <= read_window;
  endfunction

  a_inflight :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    32'(u_column.u_base.inflight_r) == 32'(u_column.u_base.grant_r) + 32'(u_column.fetch_valid_r[0])
        + 32'(u_column.select_valid_r[0]) + 32'(u_column.down_valid_r[0]));
  a_window_up :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.u_base.grant_r || in_window(u_column.u_base.read_slot_r));
  a_window_fetch :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.fetch_valid_r[0] || in_window(u_column.fetch_slot_r[0]));
  a_window_select :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.select_valid_r[0] || in_window(u_column.select_slot_r[0]));
  a_window_down :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !u_column.down_valid_r[0] || in_window(u_column.down_slot_r[0]));

  // Records in flight keep grant order, so no record of the passed slot
  // follows one of the read slot
  slot_ptr_t up_distance;
  slot_ptr_t fetch_distance;
  slot_ptr_t select_distance;
  slot_ptr_t down_distance;
  slot_t passed_slot;

  assign passed_slot = u_column.u_base.passed_ptr_r[SLOT_W-1:0];
  assign up_distance = slot_ptr_t'(slot_t'(u_column.u_base.read_slot_r - passed_slot));
  assign fetch_distance = slot_ptr_t'(slot_t'(u_column.fetch_slot_r[0] - passed_slot));
  assign select_distance = slot_ptr_t'(slot_t'(u_column.select_slot_r[0] - passed_slot));
  assign down_distance = slot_ptr_t'(slot_t'(u_column.down_slot_r[0] - passed_slot));

  a_flight_order :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    (!(u_column.down_valid_r[0] && u_column.select_valid_r[0]) || down_distance <= select_distance)
        && (!(u_column.select_valid_r[0] && u_column.fetch_valid_r[0])
        || select_distance <= fetch_distance)
        && (!(u_column.fetch_valid_r[0] && u_column.u_base.grant_r)
        || fetch_distance <= up_distance)
        && (!(u_column.down_valid_r[0] && u_column.fetch_valid_r[0]) || down_distance <= fetch_distance)
        && (!(u_column.select_valid_r[0] && u_column.u_base.grant_r)
        || select_distance <= up_distance)
        && (!(u_column.down_valid_r[0] && u_column.u_base.grant_r)
        || down_distance <= up_distance));
  a_flight_ahead :
  assert property (@(posedge i_clk) disable iff (!column_rst_n || u_column.clear)
    !(u_column.u_base.pushed_ahead_r
        && u_column.u_base.ahead_base_r == u_column.u_base.passed_ptr_r)
        || (read_window == slot_ptr_t'(1) && (!u_column.down_valid_r[0] || down_distance != '0)
        && (!u_column.select_valid_r[0] || select_distance != '0)
        && (!u_column.fetch_valid_r[0] || fetch_distance != '0)
        && (!u_column.u_base.grant_r || up_distance != '0)));

  // Between slots the last grants drain before the next slot is gathered
  a_window_drains :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    read_window == '0 || (read_window == slot_ptr_t'(1) && !u_column.u_base.granting_r
        && u_column.u_base.settle_r <= 3'd4));
  a_drain_timing :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    u_column.u_base.granting_r || (!u_column.u_base.grant_r
        && (!u_column.fetch_valid_r[0] || u_column.u_base.settle_r == '0)
        && (!u_column.select_valid_r[0] || u_column.u_base.settle_r <= 3'd1)
        && (!u_column.down_valid_r[0] || u_column.u_base.settle_r <= 3'd2)));
  // Requests the arbiter holds are still raised by their regions
  logic [REGION_ROWS-1:0] region_req;
  logic [REGION_ROWS-1:0] region_slot_ok;

  for (genvar row = 0; row < REGION_ROWS; row++) begin : g_row
    assign region_req[row] = u_column.g_region[row].u_region.req_r;
    assign region_slot_ok[row] = u_column.g_region[row].u_region.read_slot_r
        == u_column.u_base.read_ptr_r[SLOT_W-1:0];
  end

  a_read_slot_seen :
  assert property (@(posedge i_clk) disable iff (!column_rst_n || u_column.clear)
    !(u_column.u_base.granting_r || u_column.u_base.settle_r >= 3'd3) || (region_slot_ok == '1
        && u_column.u_base.read_slot_r == u_column.u_base.read_ptr_r[SLOT_W-1:0]));
  a_chain_raised :
  assert property (@(posedge i_clk) disable iff (!column_rst_n || u_column.clear)
    !(!u_column.u_base.granting_r && u_column.u_base.settle_r >= 3'd4
        && 32'(since_clear_r) > PAD_STAGES + 1)
        || (u_column.u_base.requests_r & ~region_req) == '0);
  a_arbiter_raised :
  assert property (@(posedge i_clk) disable iff (!column_rst_n || u_column.clear)
    !u_column.u_base.granting_r || ((arbiter_requests[REGION_ROWS-1:0] & ~region_req) == '0
        && (!u_column.u_base.grant_r || region_req[u_column.u_base.grant_row_r[1:0]])));

  // Record contents
  // The stand-in regions give free records. One of them, picked freely when
  // its region puts it out, is watched down the column and through the FIFO.
  // It must leave with the slot of its grant and the row of its region, a
  // hitmap that follows its phase codes, and the phase, ToT and fine code of
  // each fired pixel. Every field of a pixel without a hit must read as zero,
  // whatever the region held for it.
  typedef struct packed {
    slot_t slot;
    logic [ROW_W-1:0] row;
    logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase;
    logic [REGION_PIXELS-1:0][TOT_W-1:0] tot;
    logic [REGION_PIXELS-1:0][FINE_W-1:0] fine;
  } entry_t;

  localparam logic [1:0] WATCH_NONE = 2'd0;
  localparam logic [1:0] WATCH_DOWN = 2'd1;
  localparam logic [1:0] WATCH_FIFO = 2'd2;

  logic [REGION_ROWS-1:0] region_valid;
  entry_t [REGION_ROWS-1:0] region_entry;
  logic region_out;
  entry_t region_pick;
  logic [1:0] watch_state_r;
  logic [4:0] watch_ahead_r;
  entry_t watch_entry_r;
  logic [4:0] watch_store;
  logic [3:0] watch_index;
  logic watch_head;
  col_record_t expected_record;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] expected_fine;
  logic column_valid;
  col_record_t column_record;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] column_fine;

  // Record of each region as it puts it out
  for (genvar row = 0; row < REGION_ROWS; row++) begin : g_code_row
    assign region_valid[row] = u_column.g_region[row].u_region.record_valid_r;
    assign region_entry[row] = {
      u_column.g_region[row].u_region.record_slot_r,
      ROW_W'(row),
      u_column.g_region[row].u_region.record_phase_r,
      u_column.g_region[row].u_region.record_tot_r,
      u_column.g_region[row].u_region.record_fine_r
    };

    a_fetch_slot :
    assert property (@(posedge i_clk) disable iff (!column_rst_n)
      !u_column.g_region[row].u_region.read_valid_r
          || (u_column.fetch_row_r[0] == ROW_W'(row)
          && u_column.g_region[row].u_region.record_slot_r == u_column.fetch_slot_r[0]));
    a_select_slot :
    assert property (@(posedge i_clk) disable iff (!column_rst_n)
      !u_column.g_region[row].u_region.record_valid_r
          || (u_column.select_row_r[0] == ROW_W'(row)
          && u_column.g_region[row].u_region.record_slot_r == u_column.select_slot_r[0]));
  end

  always_comb begin
    region_out  = 1'b0;
    region_pick = '0;
    for (int row = REGION_ROWS - 1; row >= 0; row--) begin
      if (region_valid[row]) begin
        region_out  = 1'b1;
        region_pick = region_entry[row];
      end
    end
  end

  // Watched record, from its region through the down stage and the FIFO
  always_ff @(posedge i_clk) begin
    if (!column_rst_n || u_column.clear) begin
      watch_state_r <= WATCH_NONE;
    end else begin
      case (watch_state_r)
        WATCH_NONE: begin
          if (i_watch && region_out) begin
            watch_state_r <= WATCH_DOWN;
            watch_entry_r <= region_pick;
          end
        end
        WATCH_DOWN: begin
          watch_state_r <= WATCH_FIFO;
          watch_ahead_r <= u_column.u_base.fifo_count - 5'(u_column.u_base.pop);
        end
        WATCH_FIFO: begin
          if (u_column.u_base.pop) begin
            if (watch_ahead_r == '0) begin
              watch_state_r <= WATCH_NONE;
            end else begin
              watch_ahead_r <= watch_ahead_r - 1'b1;
            end
          end
        end
        default: watch_state_r <= WATCH_NONE;
      endcase
    end
  end

  // Position 0 is the head register, 1 the next register and the rest the
  // ring, counted from its read pointer
  assign watch_store = 5'(u_column.u_base.store_rd_ptr_r) + watch_ahead_r - 5'd2;
  assign watch_index = 4'((watch_store >= 5'(STORE_DEPTH)) ? watch_store - 5'(STORE_DEPTH)
      : watch_store);
  assign watch_head  = (watch_state_r == WATCH_FIFO) && (watch_ahead_r == '0);

  // Record as the column must put it out
  always_comb begin
    expected_record = '0;
    expected_fine = '0;
    expected_record.slot = watch_entry_r.slot;
    expected_record.row = watch_entry_r.row;
    for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
      if (watch_entry_r.phase[pixel] < PHASE_W'(PHASES)) begin
        expected_record.data.hitmap[pixel] = 1'b1;
        expected_record.data.phase[pixel] = watch_entry_r.phase[pixel];
        expected_record.data.tot[pixel] = watch_entry_r.tot[pixel];
        expected_fine[pixel] = watch_entry_r.fine[pixel];
      end
    end
  end

  a_watched_down :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    watch_state_r != WATCH_DOWN || (u_column.down_valid_r[0]
        && entry_t'(u_column.u_base.incoming) == watch_entry_r));
  a_watched_fifo :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    watch_state_r != WATCH_FIFO || watch_ahead_r < u_column.u_base.fifo_count);
  a_watched_next :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    watch_state_r != WATCH_FIFO || watch_ahead_r != 5'd1
        || entry_t'(u_column.u_base.next_entry_r) == watch_entry_r);
  a_watched_store :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    watch_state_r != WATCH_FIFO || watch_ahead_r < 5'd2
        || entry_t'(u_column.u_base.store_r[watch_index]) == watch_entry_r);
  a_record_fields :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !watch_head || (column_valid && column_record == expected_record));
  a_record_fine :
  assert property (@(posedge i_clk) disable iff (!column_rst_n)
    !watch_head || column_fine == expected_fine);

  c_watched_record :
  cover property (@(posedge i_clk) disable iff (!column_rst_n)
    watch_head && u_column.u_base.pop && expected_record.data.hitmap != '0
        && expected_record.data.hitmap != '1 && expected_fine != '0);

  sgr_column #(
      .REGION_ROWS (REGION_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .MAX_LATENCY (MAX_LATENCY),
      .FINE_W      (FINE_W)
  ) u_column (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_col_index  ('0),
      .i_ctrl       (i_ctrl),
      .i_disc       (i_disc),
      .i_tdc_hit    (i_tdc_hit),
      .i_tdc_code   (i_tdc_code),
      .o_inject     (),
      .o_cfg_dout   (),
      .o_valid      (column_valid),
      .o_record     (column_record),
      .o_record_fine(column_fine),
      .i_ready      (i_ready),
      .o_passed     (),
      .o_count      (),
      .o_overflows  (),
      .o_hitor      ()
  );

endmodule
