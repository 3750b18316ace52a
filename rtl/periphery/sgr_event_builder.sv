// Event builder. Events leave the trigger queue in order and each is sent as a
// header item, the records of its slot and an end item. The header carries the
// column count sum of the event and the record format sampled from
// i_cluster_enable as the event is taken, and that format also picks the
// merge order (round-robin, or raster order for clusters). The event ends and
// its slot is returned once every column has passed the slot and no record of
// it is left in a column head or in the merge tree. A clear ends a data event
// at once and without an end item, and in PRBS mode no event is taken.
module sgr_event_builder
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96,
    parameter int unsigned FINE_W      = 4
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_clear,
    input  logic                                            i_hold,
    input  logic                                            i_cluster_enable,
    input  logic                                            i_event_valid,
    input  event_entry_t                                    i_event,
    output logic                                            o_event_ready,
    input  logic         [REGION_COLS-1:0]                  i_col_valid,
    input  col_record_t  [REGION_COLS-1:0]                  i_col_record,
    input  logic         [REGION_COLS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] i_col_fine,
    input  logic         [REGION_COLS-1:0]                  i_col_next_valid,
    input  slot_t        [REGION_COLS-1:0]                  i_col_next_slot,
    output logic         [REGION_COLS-1:0]                  o_col_ready,
    input  slot_ptr_t    [REGION_COLS-1:0]                  i_col_passed,
    input  logic                                            i_count_valid,
    input  logic         [REGION_COLS-1:0][COL_COUNT_W-1:0] i_col_count,
    output logic                                            o_slot_release_valid,
    output slot_t                                           o_slot_release,
    output logic                                            o_item_valid,
    output enc_item_t                                       o_item,
    output logic         [REGION_PIXELS-1:0][FINE_W-1:0]    o_item_fine,
    input  logic                                            i_item_ready,
    output logic                                            o_cnt_truncated,
    output logic                                            o_cnt_internal_error
);

  localparam int unsigned ITEM_DEPTH = 2;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned SLOT_SPAN = SLOTS;
  localparam int unsigned ITEM_BITS = $bits(enc_item_t) + REGION_PIXELS * FINE_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_MERGE,
    ST_CLOSE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Column count sums
  logic sum_valid;
  logic [EVENT_COUNT_W-1:0] sum;
  logic count_valid;
  logic count_ready;
  logic [EVENT_COUNT_W-1:0] count_head;
  logic count_pop;
  logic [$clog2(SLOTS):0] count_level;
  logic count_next_valid_unused;
  logic [EVENT_COUNT_W-1:0] count_next_unused;

  sgr_builder_sum #(
      .REGION_COLS(REGION_COLS)
  ) u_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(i_count_valid),
      .i_count(i_col_count),
      .o_valid(sum_valid),
      .o_sum  (sum)
  );

  // Columns with records of each event, queued beside the sums. They enter
  // ahead of their sum, so this FIFO is never behind the count FIFO.
  logic [REGION_COLS-1:0] col_occupied;
  logic occupied_ready;
  logic occupied_valid;
  logic [REGION_COLS-1:0] occupied_head;
  logic occupied_next_valid_unused;
  logic [REGION_COLS-1:0] occupied_next_unused;
  logic [$clog2(SLOTS):0] occupied_level;

  for (genvar x = 0; x < REGION_COLS; x++) begin : g_occupied
    assign col_occupied[x] = (i_col_count[x] != '0);
  end

  sgr_fifo #(
      .WIDTH(REGION_COLS),
      .DEPTH(SLOTS)
  ) u_occupied_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(i_count_valid),
      .i_data(col_occupied),
      .o_ready(occupied_ready),
      .o_valid(occupied_valid),
      .o_data(occupied_head),
      .i_ready(count_pop),
      .o_next_valid(occupied_next_valid_unused),
      .o_next_data(occupied_next_unused),
      .o_count(occupied_level)
  );

  sgr_fifo #(
      .WIDTH(EVENT_COUNT_W),
      .DEPTH(SLOTS)
  ) u_count_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(sum_valid),
      .i_data(sum),
      .o_ready(count_ready),
      .o_valid(count_valid),
      .o_data(count_head),
      .i_ready(count_pop),
      .o_next_valid(count_next_valid_unused),
      .o_next_data(count_next_unused),
      .o_count(count_level)
  );

  // Event selection
  logic hold_r;
  logic raster_r;
  logic header_only;
  logic take_event;
  logic item_ready;
  logic truncate;
  header_t header;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= i_hold;
    end
  end

  assign header_only = !i_event.has_slot || i_clear;
  assign truncate = (count_head > EVENT_COUNT_W'(MAX_RECORDS));
  assign o_event_ready = i_rst_n && !hold_r && (state_r == ST_IDLE) && item_ready &&
      (header_only || count_valid);
  assign take_event = i_event_valid && o_event_ready;
  assign count_pop = take_event && !header_only;

  // Record format of the event, taken with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raster_r <= 1'b0;
    end else if (take_event) begin
      raster_r <= i_cluster_enable;
    end
  end

  always_comb begin
    header = '0;
    header.ctrl_type = CTRL_HEADER;
    header.count = i_event.count;
    header.tag = i_event.tag;
    header.fine = 1'b0;
    header.event_num = i_event.event_num;
    header.flags = i_event.flags;
    if (!header_only) begin
      header.flags.truncated = i_event.flags.truncated || truncate;
      header.record_count = truncate ? RECORD_COUNT_W'(MAX_RECORDS) : RECORD_COUNT_W'(count_head);
    end
  end

  // Current slot, with the wrap bit kept here because slots are returned in order
  slot_ptr_t next_ptr_r;
  slot_ptr_t current_ptr_r;
  logic [EVENT_COUNT_W-1:0] expected_r;
  logic [EVENT_COUNT_W-1:0] merged_r;
  logic [SETTLE_W-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      next_ptr_r <= '0;
    end else if (count_pop) begin
      next_ptr_r <= {next_ptr_r[SLOT_W], i_event.slot} + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_ptr_r <= '0;
      expected_r <= '0;
      settle_r <= '0;
    end else if (count_pop) begin
      current_ptr_r <= {next_ptr_r[SLOT_W], i_event.slot};
      expected_r <= count_head;
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  // Columns that have passed the current slot
  logic [REGION_COLS-1:0] col_passed_r;
  logic all_passed_r;

  for (genvar x = 0; x < REGION_COLS; x++) begin : g_passed
    slot_ptr_t distance;
    assign distance = i_col_passed[x] - current_ptr_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_passed_r[x] <= 1'b0;
      end else begin
        col_passed_r[x] <= (distance != '0) && (distance <= SLOT_PTR_W'(SLOT_SPAN));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_passed_r <= 1'b0;
    end else begin
      all_passed_r <= &col_passed_r;
    end
  end

  // Merge tree. The passed flags follow the new slot two cycles after the take.
  logic passed_fresh;
  logic merge_enable;
  logic merge_pending;
  logic merge_empty;
  logic merge_valid;
  col_record_t merge_record;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] merge_fine;
  logic merge_ready;
  logic merge_take;
  logic forward;
  logic [REGION_COLS-1:0] col_ready;

  assign passed_fresh = (settle_r < SETTLE_W'(SETTLE_CYCLES));
  assign merge_enable = (state_r == ST_MERGE) && !i_clear;
  assign forward = (merged_r < EVENT_COUNT_W'(MAX_RECORDS));
  assign merge_ready = merge_enable && (!forward || item_ready);
  assign merge_take = merge_valid && merge_ready;

  sgr_builder_merge #(
      .REGION_COLS(REGION_COLS),
      .FINE_W     (FINE_W)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_clear),
      .i_enable        (merge_enable),
      .i_raster        (raster_r),
      .i_load          (count_pop),
      .i_occupied      (occupied_head),
      .i_passed        (col_passed_r),
      .i_passed_valid  (passed_fresh),
      .i_slot          (current_ptr_r[SLOT_W-1:0]),
      .i_col_valid     (i_col_valid),
      .i_col_record    (i_col_record),
      .i_col_fine      (i_col_fine),
      .i_col_next_valid(i_col_next_valid),
      .i_col_next_slot (i_col_next_slot),
      .o_col_ready     (col_ready),
      .o_pending       (merge_pending),
      .o_empty         (merge_empty),
      .o_valid         (merge_valid),
      .o_record        (merge_record),
      .o_fine          (merge_fine),
      .i_ready         (merge_ready)
  );

  assign o_col_ready = i_rst_n ? col_ready : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merged_r <= '0;
    end else if (count_pop) begin
      merged_r <= '0;
    end else if (merge_take && merged_r != '1) begin
      merged_r <= merged_r + 1'b1;
    end
  end

  // End of the event
  logic merge_done;
  logic close_data;
  logic close_clear;
  logic close_plain;
  logic push_end;

  assign merge_done = (settle_r == '0) && all_passed_r && !merge_pending && merge_empty;
  assign close_data = (state_r == ST_MERGE) && !i_clear && merge_done && item_ready;
  assign close_clear = (state_r == ST_MERGE) && i_clear;
  assign close_plain = (state_r == ST_CLOSE) && item_ready;
  assign push_end = close_data || close_plain;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_event) begin
          state_nxt = header_only ? ST_CLOSE : ST_MERGE;
        end
      end
      ST_MERGE: begin
        if (close_data || close_clear) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_CLOSE: begin
        if (close_plain) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Items to the encoder. An event cut by a clear gets no end item, so the
  // encoder drops its partial last word, whose zero fill would read as records.
  logic item_push;
  enc_item_t item;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] item_fine;
  logic [$clog2(ITEM_DEPTH):0] item_level_unused;
  logic item_next_valid_unused;
  logic [ITEM_BITS-1:0] item_next_unused;

  always_comb begin
    item = '0;
    item_fine = '0;
    item_push = 1'b0;
    if (take_event) begin
      item.kind    = ENC_HEADER;
      item.cluster = i_cluster_enable;
      item.header  = header;
      item_push    = 1'b1;
    end else if (push_end) begin
      item.kind = ENC_END;
      item_push = 1'b1;
    end else if (merge_take && forward) begin
      item.kind   = ENC_RECORD;
      item.record = merge_record;
      item_fine   = merge_fine;
      item_push   = 1'b1;
    end
  end

  sgr_fifo #(
      .WIDTH(ITEM_BITS),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(item_push),
      .i_data({item, item_fine}),
      .o_ready(item_ready),
      .o_valid(o_item_valid),
      .o_data({o_item, o_item_fine}),
      .i_ready(i_item_ready),
      .o_next_valid(item_next_valid_unused),
      .o_next_data(item_next_unused),
      .o_count(item_level_unused)
  );

  // Slot return and counters
  logic  release_valid_r;
  slot_t release_slot_r;
  logic  truncated_r;
  logic  internal_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      release_slot_r <= '0;
      truncated_r <= 1'b0;
      internal_error_r <= 1'b0;
    end else begin
      release_valid_r <= close_data;
      release_slot_r <= current_ptr_r[SLOT_W-1:0];
      truncated_r <= count_pop && truncate;
      internal_error_r <= close_data && (merged_r != expected_r);
    end
  end

  assign o_slot_release_valid = release_valid_r;
  assign o_slot_release = release_slot_r;
  assign o_cnt_truncated = truncated_r;
  assign o_cnt_internal_error = internal_error_r;

  // Assertions
`ifndef SYNTHESIS
  // Progress allowance once every column has passed the slot: the two passed
  // registers, the settle count, and one cycle for each record that can
  // still sit in the column buffers, the group FIFOs and a column FIFO.
  localparam int unsigned DRAIN_CYCLES = SETTLE_CYCLES + 4 + 2 * REGION_COLS
      + 2 * ((REGION_COLS + 7) / 8) + COL_FIFO_DEPTH * REGION_COLS;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 2);

  slot_ptr_t release_ptr_r;
  logic [EVENT_COUNT_W-1:0] forwarded_r;
  logic [RECORD_COUNT_W-1:0] header_count_r;
  logic header_truncated_r;
  logic in_event_r;
  logic slot_open_r;
  slot_t slot_open_id_r;
  logic passed_all;
  logic [DRAIN_W-1:0] drain_r;
  logic event_held_r;
  event_entry_t event_held_entry_r;
  logic item_held_r;
  enc_item_t item_held_data_r;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] item_held_fine_r;
  logic clear_d_r;

  always_comb begin
    passed_all = 1'b1;
    for (int x = 0; x < REGION_COLS; x++) begin
      if (SLOT_PTR_W'(i_col_passed[x] - current_ptr_r) == '0
          || SLOT_PTR_W'(i_col_passed[x] - current_ptr_r) > SLOT_PTR_W'(SLOTS)) begin
        passed_all = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      release_ptr_r <= '0;
    end else if (o_slot_release_valid) begin
      release_ptr_r <= release_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || count_pop) begin
      forwarded_r <= '0;
    end else if (item_push && item.kind == ENC_RECORD) begin
      forwarded_r <= forwarded_r + 1'b1;
    end
  end

  // Items of one event at a time, the slot it holds and its progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_event_r <= 1'b0;
      slot_open_r <= 1'b0;
      slot_open_id_r <= '0;
      header_count_r <= '0;
      header_truncated_r <= 1'b0;
      drain_r <= '0;
      event_held_r <= 1'b0;
      event_held_entry_r <= '0;
      item_held_r <= 1'b0;
      item_held_data_r <= '0;
      item_held_fine_r <= '0;
      clear_d_r <= 1'b0;
    end else begin
      clear_d_r <= i_clear;
      if (item_push) begin
        in_event_r <= (item.kind != ENC_END);
      end else if (close_clear) begin
        in_event_r <= 1'b0;
      end
      if (take_event) begin
        header_count_r <= header.record_count;
        header_truncated_r <= header.flags.truncated;
      end
      if (count_pop) begin
        slot_open_r <= 1'b1;
        slot_open_id_r <= i_event.slot;
      end else if (o_slot_release_valid || i_clear) begin
        slot_open_r <= 1'b0;
      end
      if (state_r != ST_MERGE || i_clear) begin
        drain_r <= '0;
      end else if (passed_all && item_ready && drain_r != '1) begin
        drain_r <= drain_r + 1'b1;
      end
      event_held_r <= i_event_valid && !o_event_ready && !i_clear;
      event_held_entry_r <= i_event;
      item_held_r <= o_item_valid && !i_item_ready;
      item_held_data_r <= o_item;
      item_held_fine_r <= o_item_fine;
    end
  end

`ifndef FORMAL
  // The trigger control turns queued events into dropped ones when a clear starts
  a_event_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_event_valid && !o_event_ready && !i_clear |=>
      i_clear || (i_event_valid && $stable(
      i_event
  )));
  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      {o_item, o_item_fine}
  ));
`endif

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !event_held_r || i_clear || (i_event_valid && i_event == event_held_entry_r));
  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !item_held_r || (o_item_valid && o_item == item_held_data_r
        && o_item_fine == item_held_fine_r));
  a_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sum_valid && !i_clear) || count_ready);
  a_occupied_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_count_valid && !i_clear) || occupied_ready);
  a_occupied_with_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_valid || occupied_valid);
  a_occupied_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupied_level >= count_level);
  a_count_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_level <= ($clog2(
      SLOTS
  ) + 1)'(SLOTS));
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !count_pop || i_event.slot == next_ptr_r[SLOT_W-1:0]);
  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_slot_release_valid || o_slot_release == release_ptr_r[SLOT_W-1:0]);
  a_release_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_slot_release_valid || release_ptr_r != next_ptr_r);
  // Each slot taken is returned once, unless a clear ends its event
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_slot_release_valid || (slot_open_r && o_slot_release == slot_open_id_r));
  a_release_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !count_pop || !slot_open_r || o_slot_release_valid);
  a_no_release_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !close_data || !i_clear);
  a_truncation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    forwarded_r <= EVENT_COUNT_W'(MAX_RECORDS));
  a_records_in_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !merge_take || state_r == ST_MERGE);
  a_one_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(take_event) + 32'(push_end) + 32'(merge_take && forward) <= 1);
  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !item_push || item_ready);
  a_clear_ends_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_d_r || state_r != ST_MERGE);
  a_end_after_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !close_data || !merge_valid);
  // Header, records and end of one event before the next header
  a_item_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !item_push || (in_event_r == (item.kind != ENC_HEADER)));
  // A count that the columns do not meet is flagged as an internal error
  a_header_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !close_data || header_truncated_r || 32'(forwarded_r) == 32'(header_count_r)
        || merged_r != expected_r);
  a_event_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(drain_r) <= DRAIN_CYCLES);

`ifdef FORMAL
  c_data_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_data && forwarded_r >= 2);
  c_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_release_valid);
  c_clear_ends_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_clear);
  c_header_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_plain);
`endif
`endif

endmodule
