// Proof harness of the cluster builder. The environment sends events as the
// event builder does (header, records in raster order, end) with free
// contents and free clears, and the encoder side is free to stall. Three
// items are watched from input to output: one header, one record, and a
// second record of the same event to check that touching records leave in
// one cluster.
module sgr_formal_cluster
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W      = 1,
    parameter int unsigned REGION_ROWS = 4,
    parameter int unsigned REGION_COLS = 4
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_clear,
    input logic                                      i_item_valid,
    input enc_item_t                                 i_item,
    input logic      [REGION_PIXELS-1:0][FINE_W-1:0] i_item_fine,
    input logic                                      i_item_ready,
    input logic                                      i_watch,
    input logic                                      i_watch_pair,
    input logic                                      i_watch_header
);

  localparam int unsigned EVENT_W = 8;
  localparam int unsigned EVENTS_HELD = 8;
  localparam int unsigned EVENT_IDX_W = $clog2(EVENTS_HELD);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned HEADERS_HELD = 6;
  localparam int unsigned DRAIN_SLACK = 8;
  localparam int unsigned EDGE = 4;

  typedef logic [EVENT_W-1:0] event_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_t;

  logic unit_ready;
  logic out_valid;
  enc_item_t out_item;
  fine_t out_fine;
  cluster_mark_t out_mark;
  logic walk_error;

  sgr_cluster_builder #(
      .FINE_W     (FINE_W),
      .REGION_ROWS(REGION_ROWS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_item_valid        (i_item_valid),
      .i_item              (i_item),
      .i_item_fine         (i_item_fine),
      .o_item_ready        (unit_ready),
      .o_item_valid        (out_valid),
      .o_item              (out_item),
      .o_item_fine         (out_fine),
      .o_item_mark         (out_mark),
      .i_item_ready        (i_item_ready),
      .o_cnt_internal_error(walk_error)
  );

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reset in the first cycle only, which the proof depth needs
  m_reset_first :
  assume property (@(posedge i_clk) i_rst_n == !init_r);

  // Input side
  logic clear_last_r;
  logic clear_start;
  logic take;
  logic take_header;
  logic take_record;
  logic take_end;
  logic counted;
  logic in_event_r;
  logic cut_input_r;
  logic have_record_r;
  logic [COL_W-1:0] last_col_r;
  logic [ROW_W-1:0] last_row_r;
  slot_t event_slot_r;
  event_t headers_in_r;
  event_t cut_upto_r;
  logic cut_valid_r;

  // The unit empties in the first cycle of a clear and then runs on, as the
  // event builder sends header-only events while the clear lasts
  assign clear_start = i_clear && !clear_last_r;
  assign take = i_item_valid && unit_ready;
  assign take_header = take && i_item.kind == ENC_HEADER;
  assign take_record = take && i_item.kind == ENC_RECORD;
  assign take_end = take && i_item.kind == ENC_END;

  // A record or end item counts unless a clear since its header dropped it
  assign counted = !clear_start && !cut_input_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_last_r <= 1'b0;
      in_event_r <= 1'b0;
      cut_input_r <= 1'b0;
      have_record_r <= 1'b0;
      last_col_r <= '0;
      last_row_r <= '0;
      event_slot_r <= '0;
      headers_in_r <= '0;
      cut_upto_r <= '0;
      cut_valid_r <= 1'b0;
    end else begin
      clear_last_r <= i_clear;
      if (clear_start) begin
        cut_upto_r  <= headers_in_r;
        cut_valid_r <= 1'b1;
      end
      if (take_header) begin
        in_event_r <= 1'b1;
        cut_input_r <= 1'b0;
        have_record_r <= 1'b0;
        event_slot_r <= i_item.record.slot;
        headers_in_r <= headers_in_r + 1'b1;
      end else begin
        if (clear_start) begin
          cut_input_r <= 1'b1;
        end
        if (take_end) begin
          in_event_r <= 1'b0;
        end
        if (take_record) begin
          have_record_r <= 1'b1;
          last_col_r <= i_item.record.col;
          last_row_r <= i_item.record.row;
        end
      end
    end
  end

  // An event is cut when a clear came after its header was taken
  function automatic logic is_cut(input event_t index);
    event_t distance;
    distance = cut_upto_r - index;
    return cut_valid_r && !distance[EVENT_W-1];
  endfunction

  m_kind :
  assume property (@(posedge i_clk) !i_item_valid || i_item.kind inside {ENC_HEADER, ENC_RECORD, ENC_END});
  m_header_between_events :
  assume property (@(posedge i_clk)
    !(i_item_valid && i_item.kind == ENC_HEADER) || !in_event_r || cut_input_r || clear_start);
  m_item_in_event :
  assume property (@(posedge i_clk) !(i_item_valid && i_item.kind != ENC_HEADER) || in_event_r);

  // Records of an event in raster order with the event's slot, at least one
  // pixel fired, in the reduced matrix
  m_record_place :
  assume property (@(posedge i_clk)
    !(i_item_valid && i_item.kind == ENC_RECORD) || (32'(i_item.record.col) < REGION_COLS
        && 32'(i_item.record.row) < REGION_ROWS && i_item.record.data.hitmap != '0
        && i_item.record.slot == event_slot_r));
  // Small payload: the phases, ToT and fine codes are zero, so only the
  // place and hitmap of a record tell it apart
  m_small_payload :
  assume property (@(posedge i_clk)
    !i_item_valid || (i_item.record.data.phase == '0 && i_item.record.data.tot == '0
        && i_item_fine == '0));
  m_raster_order :
  assume property (@(posedge i_clk)
    !(i_item_valid && i_item.kind == ENC_RECORD && have_record_r) || i_item.record.col > last_col_r
        || (i_item.record.col == last_col_r && i_item.record.row > last_row_r));

  // Records taken and still owed, per event
  count_t [EVENTS_HELD-1:0] records_in_r;
  count_t held_r;
  logic [EVENT_IDX_W-1:0] in_index;

  assign in_index = EVENT_IDX_W'(headers_in_r);

  // Output side
  logic pop;
  logic pop_header;
  logic pop_record;
  logic pop_end;
  event_t headers_out_r;
  logic [EVENT_IDX_W-1:0] out_index;
  logic out_in_event_r;
  logic out_mode_r;
  logic out_open_r;
  logic out_split_r;
  count_t records_out_r;
  count_t cluster_id_r;
  count_t cluster_id;
  logic out_cut;

  assign pop = out_valid && i_item_ready;
  assign pop_header = pop && out_item.kind == ENC_HEADER;
  assign pop_record = pop && out_item.kind == ENC_RECORD;
  assign pop_end = pop && out_item.kind == ENC_END;
  assign out_index = EVENT_IDX_W'(headers_out_r);
  assign out_cut = is_cut(headers_out_r);
  assign cluster_id = cluster_id_r + count_t'(out_mark.first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_in_r <= '0;
      held_r <= '0;
    end else begin
      if (take_header) begin
        records_in_r[EVENT_IDX_W'(headers_in_r+1'b1)] <= '0;
      end else if (take_record && counted) begin
        records_in_r[in_index] <= records_in_r[in_index] + 1'b1;
      end
      if (clear_start) begin
        held_r <= '0;
      end else begin
        held_r <= held_r + count_t'(take_record && counted) - count_t'(pop_record && held_r != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      headers_out_r <= '0;
      out_in_event_r <= 1'b0;
      out_mode_r <= 1'b0;
      out_open_r <= 1'b0;
      out_split_r <= 1'b0;
      records_out_r <= '0;
      cluster_id_r <= '0;
    end else if (pop_header) begin
      headers_out_r <= headers_out_r + 1'b1;
      out_in_event_r <= 1'b1;
      out_mode_r <= out_item.cluster;
      out_open_r <= 1'b0;
      records_out_r <= '0;
    end else if (pop_record) begin
      out_open_r <= !out_mark.last;
      out_split_r <= out_mark.split;
      records_out_r <= records_out_r + 1'b1;
      cluster_id_r <= cluster_id;
    end else if (pop_end) begin
      out_in_event_r <= 1'b0;
    end
  end

  // Output order: header, records, end, and an event cut by a clear may end
  // at the next header
  a_out_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !out_valid || out_item.kind inside {ENC_HEADER, ENC_RECORD, ENC_END});
  a_out_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pop_header || !out_in_event_r || out_cut);
  a_out_in_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop_record || pop_end) || out_in_event_r);
  a_headers_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    event_t'(headers_in_r - headers_out_r) <= event_t'(HEADERS_HELD));

  // Record balance of every event that no clear cut
  a_no_extra_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pop_record || out_cut || records_out_r < records_in_r[out_index]);
  a_records_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pop_end || out_cut || records_out_r == records_in_r[out_index]);

  // Cluster marks. A cluster starts with first, keeps its split mark and
  // ends with last before the next cluster or the end item.
  a_mark_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop_record && out_mode_r) || out_cut || out_mark.first == !out_open_r);
  a_mark_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop_record && out_mode_r && !out_mark.first) || out_cut
        || out_mark.split == out_split_r);
  a_cluster_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((pop_end || pop_header) && out_mode_r) || out_cut || !out_open_r);
  a_plain_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop_record && !out_mode_r) || (out_mark.first && out_mark.last
        && !out_mark.split));
  a_no_walk_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_error);

  // Watched header: the n-th header in is the n-th header out, clear or not
  logic watch_header_r;
  event_t watch_header_index_r;
  enc_item_t watch_header_item_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_header_r <= 1'b0;
      watch_header_index_r <= '0;
      watch_header_item_r <= '0;
    end else if (take_header && i_watch_header && !watch_header_r) begin
      watch_header_r <= 1'b1;
      watch_header_index_r <= headers_in_r;
      watch_header_item_r <= i_item;
    end
  end

  a_header_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop_header && watch_header_r && headers_out_r == watch_header_index_r)
        || (out_item.header == watch_header_item_r.header
        && out_item.cluster == watch_header_item_r.cluster));
  // Watched records. The first one must leave exactly once in its event,
  // unchanged. The second one is a later record of the same event, and
  // when the two touch they leave in one cluster, unless the later one's
  // cluster is marked split.
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    region_record_t   data;
  } place_t;

  logic watch_r;
  logic pair_r;
  event_t watch_index_r;
  col_record_t watch_record_r;
  fine_t watch_fine_r;
  place_t pair_place_r;
  logic watch_seen_r;
  logic pair_seen_r;
  count_t watch_cluster_r;
  count_t pair_cluster_r;
  logic pair_split_r;
  logic watch_here;
  logic watch_match;
  logic pair_match;
  logic pairs_touch;

  assign watch_here = watch_r && headers_out_r == watch_index_r && !out_cut;
  assign watch_match = watch_here && pop_record && out_item.record.col == watch_record_r.col
      && out_item.record.row == watch_record_r.row;
  assign pair_match = watch_here && pair_r && pop_record && out_item.record.col == pair_place_r.col
      && out_item.record.row == pair_place_r.row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      pair_r <= 1'b0;
      watch_index_r <= '0;
      watch_record_r <= '0;
      watch_fine_r <= '0;
      pair_place_r <= '0;
      watch_seen_r <= 1'b0;
      pair_seen_r <= 1'b0;
      watch_cluster_r <= '0;
      pair_cluster_r <= '0;
      pair_split_r <= 1'b0;
    end else begin
      if (take_record && counted && i_watch && !watch_r) begin
        watch_r <= 1'b1;
        watch_index_r <= headers_in_r;
        watch_record_r <= i_item.record;
        watch_fine_r <= i_item_fine;
      end else if (take_record && counted && i_watch_pair && watch_r && !pair_r
          && headers_in_r == watch_index_r) begin
        pair_r <= 1'b1;
        pair_place_r <= {i_item.record.col, i_item.record.row, i_item.record.data};
      end
      if (watch_match) begin
        watch_seen_r <= 1'b1;
        watch_cluster_r <= cluster_id;
      end
      if (pair_match) begin
        pair_seen_r <= 1'b1;
        pair_cluster_r <= cluster_id;
        pair_split_r <= out_mark.split;
      end
    end
  end

  // Two records touch when a fired pixel of each lies within one pixel of
  // the other in both directions. Only neighbouring regions can, so the
  // pixel test is a constant per region offset and pixel pair.
  function automatic logic touching(input place_t first, input place_t second);
    logic result;
    int   col_step;
    int   row_step;
    int   x_step;
    int   y_step;
    col_step = int'(second.col) - int'(first.col);
    row_step = int'(second.row) - int'(first.row);
    result   = 1'b0;
    for (int dc = -1; dc <= 1; dc++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        for (int p = 0; p < REGION_PIXELS; p++) begin
          for (int q = 0; q < REGION_PIXELS; q++) begin
            x_step = EDGE * dc + q % EDGE - p % EDGE;
            y_step = EDGE * dr + q / EDGE - p / EDGE;
            if (x_step >= -1 && x_step <= 1 && y_step >= -1 && y_step <= 1
                && col_step == dc && row_step == dr
                && first.data.hitmap[p] && second.data.hitmap[q]) begin
              result = 1'b1;
            end
          end
        end
      end
    end
    return result;
  endfunction

  assign pairs_touch = touching(
      {watch_record_r.col, watch_record_r.row, watch_record_r.data}, pair_place_r
  );

  a_watched_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watch_match || (!watch_seen_r && out_item.record == watch_record_r
        && out_fine == watch_fine_r));
  a_watched_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_match || !pair_seen_r);
  a_watched_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(watch_here && pop_end) || watch_seen_r);
  a_touching_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(watch_here && pop_end && out_mode_r && pair_r && pairs_touch) || watch_cluster_r == pair_cluster_r
        || pair_split_r);

  // Drain. With the event closed at the input, no input and no clear, the
  // unit empties within a cycle per record it holds plus a fixed slack.
  count_t quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_item_valid || !i_item_ready || in_event_r) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(quiet_r) <= 32'(held_r) + DRAIN_SLACK || (!out_valid && !u_dut.skid_valid_r && !u_dut.s1_valid_r
        && !u_dut.s2_valid_r && u_dut.store_idle && u_dut.table_empty
        && headers_out_r == headers_in_r));

  // Covers
  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_record && out_mark.last && !out_mark.first && out_mode_r);
  c_pair_joined :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_here && pop_end && out_mode_r && pair_r && pairs_touch);
  c_header_after_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_header && watch_header_r && headers_out_r == watch_header_index_r && cut_valid_r);

endmodule
