// Cluster builder. Records of a cluster-format event arrive in raster order
// and are grouped into clusters of touching records as they pass: the first
// stage looks up the row tables, the second closes, opens, joins or merges
// clusters and writes the record into the store. Closed clusters leave whole
// through the list walk. Header and end items wait in the second stage until
// the clusters of their event have left, and a plain-format event passes in
// arrival order, each record a cluster of its own.
module sgr_cluster_builder
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W      = 4,
    parameter int unsigned REGION_ROWS = 80
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    input  logic                                          i_item_valid,
    input  enc_item_t                                     i_item,
    input  logic          [REGION_PIXELS-1:0][FINE_W-1:0] i_item_fine,
    output logic                                          o_item_ready,
    output logic                                          o_item_valid,
    output enc_item_t                                     o_item,
    output logic          [REGION_PIXELS-1:0][FINE_W-1:0] o_item_fine,
    output cluster_mark_t                                 o_item_mark,
    input  logic                                          i_item_ready,
    output logic                                          o_cnt_internal_error
);

  // Two cluster numbers more than the open limit, because a closed cluster
  // keeps its number until the close queue takes it, one a cycle. At most
  // 17 numbers are then in use, which a_free_number checks.
  localparam int unsigned NUMBERS = CLUSTER_OPEN_CLUSTERS + 2;
  localparam int unsigned NUMBER_W = $clog2(NUMBERS);
  localparam int unsigned MERGE_MAX = 4;
  localparam int unsigned ENTRY_W = $clog2(CLUSTER_STORE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(CLUSTER_OPEN_RECORDS + 1);
  localparam int unsigned EDGE_W = 4;
  localparam int unsigned FINE_BITS = REGION_PIXELS * FINE_W;
  localparam int unsigned DATA_W = COL_W + ROW_W + $bits(region_record_t) + FINE_BITS;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_W = $bits(enc_item_t) + FINE_BITS + $bits(cluster_mark_t);

  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_t;

  // Clear start. The unit is emptied in the first cycle of a clear and runs
  // on while it lasts, because the event builder keeps sending header-only
  // events then.
  logic clear_d_r;
  logic flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_d_r <= 1'b0;
    end else begin
      clear_d_r <= i_clear;
    end
  end

  assign flush = i_clear && !clear_d_r;

  // Input. After a clear every item but a header is dropped until the next
  // header, because the records of a cut event can still be on their way.
  // An item taken while stage 1 cannot load waits in a skid register and
  // goes first when stage 1 frees. The ready is registered from the skid's
  // fill in a flop of its own, because the skid valid bit fans out to every
  // data enable and would reach the port late.
  logic discard_r;
  logic ready_r;
  logic skid_valid_r;
  logic skid_valid_nxt;
  enc_item_t skid_item_r;
  fine_t skid_fine_r;
  logic take;
  logic take_drop;
  logic take_keep;
  logic skid_drop;
  logic s1_free;
  logic s1_load;
  logic skid_load;
  logic transfer;
  logic s1_valid_r;

  assign o_item_ready = i_rst_n && ready_r;
  assign take = i_item_valid && o_item_ready;
  assign take_drop = (flush || discard_r) && (i_item.kind != ENC_HEADER);
  assign take_keep = take && !take_drop;
  assign skid_drop = flush && (skid_item_r.kind != ENC_HEADER);
  assign s1_free = !s1_valid_r || transfer;
  assign s1_load = s1_free && (skid_valid_r ? !skid_drop : take_keep);
  assign skid_load = take_keep && !s1_free;
  assign skid_valid_nxt = skid_load || (skid_valid_r && !s1_load && !skid_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
    end else if (take && i_item.kind == ENC_HEADER) begin
      discard_r <= 1'b0;
    end else if (flush) begin
      discard_r <= 1'b1;
    end
  end

  // Skid register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      ready_r <= 1'b1;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      ready_r <= !skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_item_r <= i_item;
      skid_fine_r <= i_item_fine;
    end
  end

  // Stage 1: row table lookup
  enc_item_t s1_item_r;
  fine_t s1_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_load) begin
      s1_valid_r <= 1'b1;
    end else if (transfer || (flush && s1_item_r.kind != ENC_HEADER)) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_load) begin
      s1_item_r <= skid_valid_r ? skid_item_r : i_item;
      s1_fine_r <= skid_valid_r ? skid_fine_r : i_item_fine;
    end
  end

  // Stage 2 registers
  logic s2_valid_r;
  enc_item_t s2_item_r;
  fine_t s2_fine_r;
  logic [NUMBERS-1:0] s2_touch_mask_r;
  logic s2_touch_split_r;
  logic s2_touch_pending_r;
  logic s2_multi_r;
  logic s2_prepared_r;
  logic fresh_r;
  logic mode_r;

  logic s2_record;
  logic pending_valid;
  logic [NUMBERS-1:0] touch_mask;
  logic touch_split;
  logic touch_pending;
  logic touch_multi;

  assign s2_record = (s2_item_r.kind == ENC_RECORD);
  assign pending_valid = s2_valid_r && s2_record && mode_r;

  // Edge pixels, by position along the edge
  logic [EDGE_W-1:0] s1_top;
  logic [EDGE_W-1:0] s1_left;
  logic [EDGE_W-1:0] s2_right;
  logic [EDGE_W-1:0] s2_bottom;
  hitmap_t s1_hitmap;
  hitmap_t s2_hitmap;

  assign s1_hitmap = s1_item_r.record.data.hitmap;
  assign s2_hitmap = s2_item_r.record.data.hitmap;

  always_comb begin
    for (int k = 0; k < EDGE_W; k++) begin
      s1_top[k] = s1_hitmap[k];
      s1_left[k] = s1_hitmap[EDGE_W*k];
      s2_right[k] = s2_hitmap[EDGE_W*k+EDGE_W-1];
      s2_bottom[k] = s2_hitmap[EDGE_W*(EDGE_W-1)+k];
    end
  end

  // Update stage control
  logic table_empty;
  logic table_close_valid;
  logic store_idle;
  logic store_full;
  logic store_close_ready;
  logic store_read_valid;
  logic [$clog2(OUT_DEPTH):0] out_level;
  logic out_room;
  logic drained;
  logic control_push;
  logic header_push;
  logic close_all;
  logic prepare;
  logic apply_cluster;
  logic apply_plain;
  logic record_write;
  logic s2_done;
  logic reset_tables;

  assign out_room = (32'(out_level) + 32'(store_read_valid)) < OUT_DEPTH;
  assign drained = table_empty && store_idle;
  assign close_all = !flush && s2_valid_r && !s2_record;
  assign control_push = close_all && drained && out_room;
  assign header_push = control_push && (s2_item_r.kind == ENC_HEADER);
  assign prepare = !flush && pending_valid && s2_multi_r && !s2_prepared_r;
  assign apply_cluster = !flush && pending_valid && (!s2_multi_r || s2_prepared_r) && !store_full;
  assign apply_plain = !flush && s2_valid_r && s2_record && !mode_r && !store_full &&
      !table_close_valid && store_close_ready;
  assign record_write = apply_cluster || apply_plain;
  assign s2_done = control_push || record_write;
  assign transfer = !flush && s1_valid_r && (!s2_valid_r || s2_done);
  assign reset_tables = flush || header_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (transfer) begin
      s2_valid_r <= 1'b1;
    end else if (s2_done || (flush && s2_item_r.kind != ENC_HEADER)) begin
      s2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (transfer) begin
      s2_item_r <= s1_item_r;
      s2_fine_r <= s1_fine_r;
      s2_touch_mask_r <= touch_mask;
      s2_touch_split_r <= touch_split;
      s2_touch_pending_r <= touch_pending;
      s2_multi_r <= touch_multi;
    end
  end

  // The next record read the tables before this one's update, which the
  // cluster table corrects for while the flag is set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      s2_prepared_r <= 1'b0;
      fresh_r <= 1'b0;
    end else if (transfer) begin
      s2_prepared_r <= 1'b0;
      fresh_r <= pending_valid;
    end else if (prepare) begin
      s2_prepared_r <= 1'b1;
    end
  end

  // Event format and slot
  slot_t slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= 1'b0;
      slot_r <= '0;
    end else begin
      if (header_push) begin
        mode_r <= s2_item_r.cluster;
      end
      if (record_write) begin
        slot_r <= s2_item_r.record.slot;
      end
    end
  end

  // Row tables
  logic [NUMBER_W-1:0] number;
  logic [ NUMBERS-1:0] absorbed;
  logic [ NUMBERS-1:0] split_closed;

  sgr_cluster_rows #(
      .REGION_ROWS(REGION_ROWS),
      .NUMBERS    (NUMBERS),
      .NUMBER_W   (NUMBER_W)
  ) u_rows (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reset         (reset_tables),
      .i_look_col      (s1_item_r.record.col),
      .i_look_row      (s1_item_r.record.row),
      .i_look_top      (s1_top),
      .i_look_left     (s1_left),
      .i_pending_valid (pending_valid),
      .i_pending_col   (s2_item_r.record.col),
      .i_pending_row   (s2_item_r.record.row),
      .i_pending_right (s2_right),
      .i_pending_bottom(s2_bottom),
      .o_touch_mask    (touch_mask),
      .o_touch_split   (touch_split),
      .o_touch_pending (touch_pending),
      .o_touch_multi   (touch_multi),
      .i_write         (apply_cluster),
      .i_write_col     (s2_item_r.record.col),
      .i_write_row     (s2_item_r.record.row),
      .i_write_right   (s2_right),
      .i_write_bottom  (s2_bottom),
      .i_write_number  (number),
      .i_absorbed      (absorbed),
      .i_split_closed  (split_closed)
  );

  // Cluster table
  logic [ENTRY_W-1:0] entry;
  logic [MERGE_MAX-1:0] link_valid;
  logic [MERGE_MAX-1:0][ENTRY_W-1:0] link_entry;
  logic [MERGE_MAX-1:0][ENTRY_W-1:0] link_next;
  logic [ENTRY_W-1:0] table_close_head;
  logic [ENTRY_W-1:0] table_close_tail;
  logic [COUNT_W-1:0] table_close_count;
  logic table_close_split;

  sgr_cluster_table #(
      .NUMBERS  (NUMBERS),
      .NUMBER_W (NUMBER_W),
      .MERGE_MAX(MERGE_MAX)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reset        (reset_tables),
      .i_close_all    (close_all),
      .i_prepare      (prepare),
      .i_apply        (apply_cluster),
      .i_prepared     (s2_prepared_r),
      .i_fresh        (fresh_r),
      .i_col          (s2_item_r.record.col),
      .i_touch_mask   (s2_touch_mask_r),
      .i_touch_split  (s2_touch_split_r),
      .i_touch_pending(s2_touch_pending_r),
      .i_entry        (entry),
      .o_number       (number),
      .o_absorbed     (absorbed),
      .o_split_closed (split_closed),
      .o_link_valid   (link_valid),
      .o_link_entry   (link_entry),
      .o_link_next    (link_next),
      .o_close_valid  (table_close_valid),
      .o_close_head   (table_close_head),
      .o_close_tail   (table_close_tail),
      .o_close_count  (table_close_count),
      .o_close_split  (table_close_split),
      .i_close_ready  (store_close_ready && !apply_plain),
      .o_empty        (table_empty)
  );

  // Record store. A plain-format record is queued at once as a cluster of one.
  logic close_valid;
  logic [ENTRY_W-1:0] close_head;
  logic [ENTRY_W-1:0] close_tail;
  logic [COUNT_W-1:0] close_count;
  logic close_split;
  logic [DATA_W-1:0] write_data;
  logic [DATA_W-1:0] read_data;
  cluster_mark_t read_mark;

  always_comb begin
    if (apply_plain) begin
      close_valid = 1'b1;
      close_head  = entry;
      close_tail  = entry;
      close_count = COUNT_W'(1);
      close_split = 1'b0;
    end else begin
      close_valid = table_close_valid;
      close_head  = table_close_head;
      close_tail  = table_close_tail;
      close_count = table_close_count;
      close_split = table_close_split;
    end
  end

  assign write_data = {
    s2_item_r.record.col, s2_item_r.record.row, s2_item_r.record.data, s2_fine_r
  };

  sgr_cluster_store #(
      .DATA_W   (DATA_W),
      .MERGE_MAX(MERGE_MAX)
  ) u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reset      (header_push),
      .i_flush      (flush),
      .o_full       (store_full),
      .o_entry      (entry),
      .i_write      (record_write),
      .i_write_data (write_data),
      .i_link_valid (link_valid),
      .i_link_entry (link_entry),
      .i_link_next  (link_next),
      .i_close_valid(close_valid),
      .i_close_head (close_head),
      .i_close_tail (close_tail),
      .i_close_count(close_count),
      .i_close_split(close_split),
      .o_close_ready(store_close_ready),
      .i_read_room  (out_room),
      .o_idle       (store_idle),
      .o_read_valid (store_read_valid),
      .o_read_data  (read_data),
      .o_read_mark  (read_mark),
      .o_walk_error (o_cnt_internal_error)
  );

  // Output
  logic out_push;
  enc_item_t out_item;
  fine_t out_fine;
  cluster_mark_t out_mark;
  logic out_ready_unused;
  logic out_next_valid_unused;
  logic [OUT_W-1:0] out_next_unused;

  assign out_push = store_read_valid || control_push;

  always_comb begin
    if (store_read_valid) begin
      out_item = '0;
      out_item.kind = ENC_RECORD;
      out_item.record.slot = slot_r;
      {out_item.record.col, out_item.record.row, out_item.record.data, out_fine} = read_data;
      out_mark = read_mark;
    end else begin
      out_item = s2_item_r;
      out_fine = s2_fine_r;
      out_mark = '0;
    end
  end

  sgr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(out_push),
      .i_data({out_item, out_fine, out_mark}),
      .o_ready(out_ready_unused),
      .o_valid(o_item_valid),
      .o_data({o_item, o_item_fine, o_item_mark}),
      .i_ready(i_item_ready),
      .o_next_valid(out_next_valid_unused),
      .o_next_data(out_next_unused),
      .o_count(out_level)
  );

  // Assertions
`ifndef SYNTHESIS
  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      {o_item, o_item_fine, o_item_mark}
  ));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_push || 32'(out_level) < OUT_DEPTH);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_read_valid && control_push));
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(control_push) + 32'(record_write) + 32'(prepare) <= 1);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_item_ready);

  // Skid register: an item taken always finds room, and every kept item
  // reaches stage 1 once and in order unless a clear drops it from the skid
  localparam int unsigned SEQUENCE_W = 16;

  logic [SEQUENCE_W-1:0] sequence_in_r;
  logic [SEQUENCE_W-1:0] skid_sequence_r;
  logic [SEQUENCE_W-1:0] sequence_expected_r;
  logic [SEQUENCE_W-1:0] load_sequence;

  assign load_sequence = skid_valid_r ? skid_sequence_r : sequence_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sequence_in_r <= '0;
      skid_sequence_r <= '0;
      sequence_expected_r <= '0;
    end else begin
      if (take_keep) begin
        sequence_in_r <= sequence_in_r + 1'b1;
      end
      if (skid_load) begin
        skid_sequence_r <= sequence_in_r;
      end
      if (s1_load) begin
        sequence_expected_r <= load_sequence + 1'b1;
      end else if (skid_valid_r && skid_drop) begin
        sequence_expected_r <= skid_sequence_r + 1'b1;
      end
    end
  end

  a_ready_from_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == !skid_valid_r);
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && skid_valid_r));
  a_skid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !s1_load || load_sequence == sequence_expected_r);
  a_skid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sequence_expected_r == (skid_valid_r ? skid_sequence_r : sequence_in_r));
  a_skid_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !skid_valid_r || sequence_in_r == skid_sequence_r + 1'b1);
  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !s2_valid_r || s2_item_r.kind inside {ENC_HEADER, ENC_RECORD, ENC_END});

  // Records held: every used store entry belongs to exactly one cluster,
  // open, closed, queued or in the walk
  localparam int unsigned TALLY_W = 16;

  logic [TALLY_W-1:0] used_entries;
  logic [TALLY_W-1:0] table_records;
  logic [TALLY_W-1:0] queue_records_r;
  logic [TALLY_W-1:0] walk_records;
  logic [TALLY_W-1:0] written_r;
  logic [TALLY_W-1:0] read_r;
  logic out_cluster_open_r;
  logic out_take;

  always_comb begin
    used_entries = '0;
    for (int e = 0; e < CLUSTER_STORE_DEPTH; e++) begin
      used_entries = used_entries + TALLY_W'(u_store.used_r[e]);
    end
    table_records = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (u_table.open_r[j] || u_table.closed_r[j]) begin
        table_records = table_records + TALLY_W'(u_table.count_r[j]);
      end
    end
    walk_records = u_store.walk_active_r ? TALLY_W'(u_store.walk_left_r) : '0;
  end

  assign out_take = o_item_valid && i_item_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      queue_records_r <= '0;
      written_r <= '0;
      read_r <= '0;
    end else begin
      queue_records_r <= queue_records_r
          + ((close_valid && store_close_ready) ? TALLY_W'(close_count) : '0)
          - ((u_store.queue_pop) ? TALLY_W'(u_store.queue_count) : '0);
      if (header_push) begin
        written_r <= '0;
        read_r <= '0;
      end else begin
        written_r <= written_r + TALLY_W'(record_write);
        read_r <= read_r + TALLY_W'(u_store.read_enable);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cluster_open_r <= 1'b0;
    end else if (out_take && o_item.kind == ENC_RECORD) begin
      out_cluster_open_r <= !o_item_mark.last;
    end else if (out_take) begin
      out_cluster_open_r <= 1'b0;
    end
  end

  a_store_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_entries == table_records + queue_records_r + walk_records);
  a_no_record_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(control_push && s2_item_r.kind == ENC_END) || written_r == read_r);
  // Output of a cluster is broken only by a clear
  a_cluster_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !out_take || (out_cluster_open_r ==
        (o_item.kind == ENC_RECORD && !o_item_mark.first)) || o_item.kind == ENC_HEADER);
`endif

endmodule
