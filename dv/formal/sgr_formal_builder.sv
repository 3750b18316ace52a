// Proof harness of the event builder. The environment issues data triggers,
// their column counts, the queued events and the column readouts that the
// counts promise. The row, payload and fine codes of each column head are
// free, with zero codes on the pixels that did not fire as the column sends
// them, and one record, picked freely as it leaves its column, is watched to
// the encoder port. The record format is free in every cycle, and in a
// cluster-format event a record may leave only once every lower column has
// sent all of its records of the slot.
module sgr_formal_builder
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 4,
    parameter int unsigned FINE_W      = 4
) (
    input logic                                                          i_clk,
    input logic                                                          i_rst_n,
    input logic                                                          i_clear,
    input logic                                                          i_cluster_enable,
    input logic                                                          i_trigger,
    input logic         [REGION_COLS-1:0][              1:0]             i_trigger_counts,
    input logic                                                          i_count,
    input logic                                                          i_present,
    input logic                                                          i_present_data,
    input event_entry_t                                                  i_event_fields,
    input logic         [REGION_COLS-1:0]                                i_col_make,
    input logic         [REGION_COLS-1:0]                                i_col_advance,
    input logic         [REGION_COLS-1:0][        ROW_W-1:0]             i_col_row,
    input region_record_t [REGION_COLS-1:0]                              i_col_data,
    input logic         [REGION_COLS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] i_col_codes,
    input logic                                                          i_item_ready,
    input logic                                                          i_watch
);

  // Triggers in flight are limited to the four the count table holds
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned COLUMN_FIFO = 2;
  localparam int unsigned CLEAR_MIN = 24;

  typedef logic [1:0] count_t;
  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_t;
  localparam int unsigned FINE_BITS = REGION_PIXELS * FINE_W;

  logic init_r = 1'b1;
  logic [4:0] clear_cycles_r;
  slot_ptr_t trigger_ptr_r;
  slot_ptr_t count_ptr_r;
  slot_ptr_t present_ptr_r;
  slot_ptr_t release_ptr_r;
  count_t [OUTSTANDING-1:0][REGION_COLS-1:0] count_table_r;

  logic event_valid_r;
  event_entry_t event_r;
  logic event_ready;

  slot_ptr_t [REGION_COLS-1:0] col_ptr_r;
  logic [REGION_COLS-1:0] col_loaded_r;
  count_t [REGION_COLS-1:0] col_left_r;
  logic [REGION_COLS-1:0][1:0] col_fill_r;
  slot_t [REGION_COLS-1:0][COLUMN_FIFO-1:0] col_slots_r;
  logic [REGION_COLS-1:0] col_valid;
  col_record_t [REGION_COLS-1:0] col_record;
  logic [REGION_COLS-1:0] col_next_valid;
  slot_t [REGION_COLS-1:0] col_next_slot;
  logic [REGION_COLS-1:0] col_ready;
  fine_t [REGION_COLS-1:0] col_fine;
  logic item_valid;
  enc_item_t item;
  fine_t item_fine;

  logic count_valid;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] col_count;
  logic release_valid;
  logic internal_error;

  assign count_valid = i_count && !i_clear && count_ptr_r != trigger_ptr_r;

  always_comb begin
    for (int x = 0; x < REGION_COLS; x++) begin
      col_count[x] = COL_COUNT_W'(count_table_r[count_ptr_r[1:0]][x]);
      col_valid[x] = col_fill_r[x] != '0;
      col_next_valid[x] = col_fill_r[x] == 2'(COLUMN_FIFO);
      col_next_slot[x] = col_slots_r[x][1];
      col_record[x].slot = col_slots_r[x][0];
      col_record[x].col = COL_W'(x);
      col_record[x].row = i_col_row[x];
      col_record[x].data = i_col_data[x];
      for (int p = 0; p < REGION_PIXELS; p++) begin
        col_fine[x][p] = i_col_data[x].hitmap[p] ? i_col_codes[x][p] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || !i_clear) begin
      clear_cycles_r <= '0;
    end else if (clear_cycles_r != 5'(CLEAR_MIN)) begin
      clear_cycles_r <= clear_cycles_r + 1'b1;
    end
  end

  // Trigger control side: slots, counts and the queue head. A clear drops
  // every slot, and the queued data event leaves as a header-only one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_ptr_r <= '0;
      count_ptr_r <= '0;
      present_ptr_r <= '0;
      release_ptr_r <= '0;
      event_valid_r <= 1'b0;
      event_r <= '0;
    end else if (i_clear) begin
      trigger_ptr_r <= '0;
      count_ptr_r <= '0;
      present_ptr_r <= '0;
      release_ptr_r <= '0;
      event_r.has_slot <= 1'b0;
      event_r.flags.dropped <= event_r.flags.dropped || event_r.has_slot;
      if (event_valid_r && event_ready) begin
        event_valid_r <= 1'b0;
      end
    end else begin
      if (i_trigger) begin
        trigger_ptr_r <= trigger_ptr_r + 1'b1;
        count_table_r[trigger_ptr_r[1:0]] <= i_trigger_counts;
      end
      if (count_valid) begin
        count_ptr_r <= count_ptr_r + 1'b1;
      end
      if (release_valid) begin
        release_ptr_r <= release_ptr_r + 1'b1;
      end
      if (event_valid_r && event_ready) begin
        event_valid_r <= 1'b0;
      end else if (!event_valid_r && i_present) begin
        event_valid_r <= 1'b1;
        event_r <= i_event_fields;
        event_r.has_slot <= i_present_data;
        event_r.slot <= i_present_data ? present_ptr_r[SLOT_W-1:0] : '0;
        event_r.flags.dropped <= 1'b0;
        if (i_present_data) begin
          present_ptr_r <= present_ptr_r + 1'b1;
        end
      end
    end
  end

  // Column readouts: each reads its slots in order, puts the promised number
  // of records into its FIFO and passes the slot once they are all in
  for (genvar x = 0; x < REGION_COLS; x++) begin : g_column
    logic make;
    logic pop;

    assign make = col_loaded_r[x] && col_left_r[x] != '0 && i_col_make[x]
        && col_fill_r[x] != 2'(COLUMN_FIFO);
    assign pop = col_valid[x] && col_ready[x];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        col_ptr_r[x] <= '0;
        col_loaded_r[x] <= 1'b0;
        col_left_r[x] <= '0;
        col_fill_r[x] <= '0;
      end else begin
        if (!col_loaded_r[x]) begin
          if (col_ptr_r[x] != trigger_ptr_r) begin
            col_loaded_r[x] <= 1'b1;
            col_left_r[x]   <= count_table_r[col_ptr_r[x][1:0]][x];
          end
        end else if (col_left_r[x] == '0) begin
          if (i_col_advance[x]) begin
            col_loaded_r[x] <= 1'b0;
            col_ptr_r[x] <= col_ptr_r[x] + 1'b1;
          end
        end else if (make) begin
          col_left_r[x] <= col_left_r[x] - 1'b1;
        end

        if (pop) begin
          col_slots_r[x][0] <= col_slots_r[x][1];
        end
        if (make) begin
          col_slots_r[x][col_fill_r[x]-2'(pop)] <= col_ptr_r[x][SLOT_W-1:0];
        end
        col_fill_r[x] <= col_fill_r[x] + 2'(make) - 2'(pop);
      end
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // A clear lasts 136 cycles or more in the specification, we assume 24
  m_clear_length :
  assume property (@(posedge i_clk)
    i_clear || clear_cycles_r == '0 || clear_cycles_r == 5'(CLEAR_MIN));

  // No slot is given out during a clear or beyond the count table
  m_trigger :
  assume property (@(posedge i_clk) !i_trigger || (!i_clear
      && slot_ptr_t'(trigger_ptr_r - release_ptr_r) < slot_ptr_t'(OUTSTANDING)));

  // A data event is queued with its trigger item, so it never runs ahead
  m_present :
  assume property (@(posedge i_clk)
    !(i_present && i_present_data) || present_ptr_r != trigger_ptr_r);

  // The columns deliver exactly the records they counted, so the builder
  // never reports a count mismatch
  a_counts_met :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !internal_error);

  // Induction helpers. Slots are followed from the oldest one not yet
  // returned (release_ptr_r). While the builder merges an event, its slot is
  // that one, and the records it still expects are either merged, in the
  // group FIFO, in a column FIFO or still to be made by a column.
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_MERGE = 2'd1;
  localparam int unsigned SUM_W = EVENT_COUNT_W;

  function automatic logic [SUM_W-1:0] table_sum(input slot_ptr_t slot);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int x = 0; x < REGION_COLS; x++) begin
      sum = sum + SUM_W'(count_table_r[slot[1:0]][x]);
    end
    return sum;
  endfunction

  slot_ptr_t in_use;
  slot_ptr_t current;
  logic merging;
  logic slot_open;
  logic data_presented;
  logic [SUM_W-1:0] remaining;
  logic [REGION_COLS-1:0][1:0] fifo_current;
  logic [REGION_COLS-1:0][1:0] col_due;
  logic [REGION_COLS-1:0] col_read;
  logic [REGION_COLS-1:0] passed;
  logic [REGION_COLS-1:0] popping;

  assign in_use = trigger_ptr_r - release_ptr_r;
  assign current = u_builder.current_ptr_r;
  assign merging = (u_builder.state_r == STATE_MERGE);
  assign slot_open = u_builder.slot_open_r;
  assign data_presented = event_valid_r && event_r.has_slot;
  assign popping = u_builder.u_merge.col_ready_r & ~{REGION_COLS{u_builder.u_merge.drain_r}};

  always_comb begin
    remaining = '0;
    for (int x = 0; x < REGION_COLS; x++) begin
      fifo_current[x] = 2'(col_fill_r[x] > 2'd0 && col_slots_r[x][0] == current[SLOT_W-1:0])
          + 2'(col_fill_r[x] > 2'd1 && col_slots_r[x][1] == current[SLOT_W-1:0]);
      passed[x] = col_ptr_r[x] != current;
      col_due[x] = passed[x] ? '0 : col_loaded_r[x] ? col_left_r[x] : count_table_r[current[1:0]][x];
      col_read[x] = (fifo_current[x] == '0) && (col_due[x] == '0);
      remaining = remaining + SUM_W'(fifo_current[x]) + SUM_W'(col_due[x]);
    end
  end

  // Pointers of the trigger control side and the builder
  a_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use <= slot_ptr_t'(OUTSTANDING));
  a_count_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ptr_t'(count_ptr_r - release_ptr_r) <= in_use);
  a_present_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ptr_t'(present_ptr_r - release_ptr_r) <= in_use);
  a_next_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.next_ptr_r == slot_ptr_t'(present_ptr_r - slot_ptr_t'(data_presented)));
  a_presented_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !data_presented || event_r.slot == u_builder.next_ptr_r[SLOT_W-1:0]);
  a_open_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ptr_t'(u_builder.next_ptr_r - release_ptr_r) == slot_ptr_t'(slot_open));
  a_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !slot_open || (current == release_ptr_r
        && u_builder.slot_open_id_r == release_ptr_r[SLOT_W-1:0]));
  a_release_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.release_ptr_r == release_ptr_r);

  // Count sums in flight and queued, one per slot from the next one
  a_count_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ptr_t'(count_ptr_r - u_builder.next_ptr_r)
        == slot_ptr_t'(u_builder.count_level) + slot_ptr_t'(u_builder.u_sum.valid_r[0]));
  a_sum_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_builder.u_sum.valid_r[0] || u_builder.sum
        == table_sum(u_builder.next_ptr_r + slot_ptr_t'(u_builder.count_level)));

  for (genvar k = 0; k < OUTSTANDING; k++) begin : g_count_check
    a_count_value :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(k) >= 32'(u_builder.count_level) || u_builder.u_count_fifo.mem_r[
          u_builder.u_count_fifo.rd_ptr_r + 5'(k)] == table_sum(u_builder.next_ptr_r + slot_ptr_t'(k)));
  end

  // FIFO pointers agree with their counts
  a_item_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.u_item_fifo.count_r <= 2'd2 && (u_builder.u_item_fifo.wr_ptr_r
        ^ u_builder.u_item_fifo.rd_ptr_r) == u_builder.u_item_fifo.count_r[0]);
  a_group_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.u_merge.g_group[0].u_fifo.count_r <= 2'd2 && (u_builder.u_merge.g_group[0]
        .u_fifo.wr_ptr_r ^ u_builder.u_merge.g_group[0].u_fifo.rd_ptr_r)
        == u_builder.u_merge.g_group[0].u_fifo.count_r[0]);
  a_count_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    5'(u_builder.u_count_fifo.wr_ptr_r - u_builder.u_count_fifo.rd_ptr_r)
        == 5'(u_builder.u_count_fifo.count_r));

  // Event state
  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !merging || slot_open);
  a_release_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.release_valid_r == (slot_open && !merging));
  a_in_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.in_event_r == (u_builder.state_r != STATE_IDLE));
  a_settle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_builder.settle_r <= 2'd2);
  a_event_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !merging || (u_builder.expected_r == table_sum(current)
        && u_builder.header_count_r == RECORD_COUNT_W'(u_builder.expected_r)
        && u_builder.forwarded_r == u_builder.merged_r));
  a_forwarded_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.forwarded_r <= SUM_W'(3 * REGION_COLS));
  a_records_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !merging || u_builder.expected_r == u_builder.merged_r + remaining
        + SUM_W'(u_builder.u_merge.g_group[0].fifo_count));

  // Raster order. A column opens for an event when it was counted, and a
  // closed column has no record of the slot left, at its head, popped or due.
  // A record leaves the merge only once every lower column is closed, and
  // the group FIFO and the pops stay in column order.
  logic raster;
  logic [REGION_COLS-1:0] counted;
  logic [REGION_COLS-1:0] col_open;
  logic [COL_W-1:0] last_col;

  assign raster = merging && u_builder.raster_r;
  assign col_open = u_builder.u_merge.col_open_r;
  assign last_col = u_builder.u_merge.last_col_r;

  function automatic logic [REGION_COLS-1:0] nonzero(input slot_ptr_t slot);
    logic [REGION_COLS-1:0] mask;
    for (int x = 0; x < REGION_COLS; x++) begin
      mask[x] = count_table_r[slot[1:0]][x] != '0;
    end
    return mask;
  endfunction

  function automatic logic [REGION_COLS-1:0] below(input logic [COL_W-1:0] column);
    logic [REGION_COLS-1:0] mask;
    for (int x = 0; x < REGION_COLS; x++) begin
      mask[x] = COL_W'(x) < column;
    end
    return mask;
  endfunction

  assign counted = nonzero(current);

  a_occupied_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    5'(u_builder.u_occupied_fifo.wr_ptr_r - u_builder.u_occupied_fifo.rd_ptr_r)
        == 5'(u_builder.u_occupied_fifo.count_r)
        && slot_ptr_t'(count_ptr_r - u_builder.next_ptr_r) == slot_ptr_t'(u_builder.occupied_level));

  for (genvar k = 0; k < OUTSTANDING; k++) begin : g_occupied_check
    a_occupied_value :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(k) >= 32'(u_builder.occupied_level) || u_builder.u_occupied_fifo.mem_r[
          u_builder.u_occupied_fifo.rd_ptr_r + 5'(k)] == nonzero(u_builder.next_ptr_r + slot_ptr_t'(k)));
  end

  a_open_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !merging || ((col_open & ~counted) == '0 && u_builder.u_merge.occupied_r == counted));
  a_raster_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !raster || (col_open & below(last_col)) == '0);
  a_raster_lower_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(raster && u_builder.merge_take) || (~col_read & below(u_builder.merge_record.col)) == '0);

  c_raster_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_builder.close_data && u_builder.raster_r && u_builder.forwarded_r >= 2
        && u_builder.u_merge.last_col_r != '0);

  // Merge pops and the group FIFO hold records of the merged slot only
  a_group_merging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merging || u_builder.u_merge.g_group[0].fifo_count == '0);
  for (genvar k = 0; k < 2; k++) begin : g_group_check
    col_record_t entry;
    fine_t codes;

    // Group FIFO entries hold the record above its fine codes
    assign {entry, codes} = u_builder.u_merge.g_group[0].u_fifo.mem_r[
        1'(u_builder.u_merge.g_group[0].u_fifo.rd_ptr_r + 1'(k))];

    a_group_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(k) >= 32'(u_builder.u_merge.g_group[0].fifo_count)
          || entry.slot == current[SLOT_W-1:0]);

    // Raster order of the entries, behind the last record out and ahead of
    // the pop
    a_group_raster :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !raster || 32'(k) >= 32'(u_builder.u_merge.g_group[0].fifo_count)
          || ((col_open & below(entry.col)) == '0 && entry.col >= last_col
          && (popping & below(entry.col)) == '0));
    if (k == 1) begin : g_second
      col_record_t first;
      fine_t first_codes;
      assign {first, first_codes} = u_builder.u_merge.g_group[0].u_fifo.mem_r[
          u_builder.u_merge.g_group[0].u_fifo.rd_ptr_r];
      a_group_raster_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !raster || u_builder.u_merge.g_group[0].fifo_count != 2'd2 || entry.col >= first.col);
    end

    // Pixels that did not fire carry zero codes, as the column sends them
    for (genvar p = 0; p < REGION_PIXELS; p++) begin : g_unfired
      a_group_unfired :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(k) >= 32'(u_builder.u_merge.g_group[0].fifo_count)
            || entry.data.hitmap[p] || codes[p] == '0);
    end
  end

  // Watched record. A record leaves its column in the cycle of its pop,
  // which the group FIFO takes unless a clear drains the columns, and it
  // must reach the encoder whole, with its fine codes. The harness counts
  // at most 12 records an event, so none is cut by truncation.
  localparam logic [1:0] WATCH_NONE = 2'd0;
  localparam logic [1:0] WATCH_GROUP = 2'd1;
  localparam logic [1:0] WATCH_ITEM = 2'd2;

  logic [REGION_COLS-1:0] col_pop;
  logic clear_last_r;
  logic watch_take;
  col_record_t watch_pick;
  fine_t watch_pick_fine;
  logic [1:0] watch_state_r;
  logic watch_ahead_r;
  col_record_t watch_record_r;
  fine_t watch_fine_r;
  logic group_pop;
  logic item_pop;
  logic [$bits(col_record_t)+FINE_BITS-1:0] group_watched;
  logic [$bits(enc_item_t)+FINE_BITS-1:0] item_watched;
  col_record_t group_record;
  fine_t group_codes;
  enc_item_t stored_item;
  fine_t item_codes;

  assign col_pop = col_valid & col_ready;
  assign watch_take = i_watch && col_pop != '0 && !i_clear && !clear_last_r;
  assign group_pop = u_builder.u_merge.group_pop[0];
  assign item_pop = item_valid && i_item_ready;

  always_comb begin
    watch_pick = '0;
    watch_pick_fine = '0;
    for (int x = REGION_COLS - 1; x >= 0; x--) begin
      if (col_pop[x]) begin
        watch_pick = col_record[x];
        watch_pick_fine = col_fine[x];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_last_r  <= 1'b0;
      watch_state_r <= WATCH_NONE;
    end else begin
      clear_last_r <= i_clear;
      case (watch_state_r)
        WATCH_NONE: begin
          if (watch_take) begin
            watch_state_r  <= WATCH_GROUP;
            watch_ahead_r  <= 1'(u_builder.u_merge.g_group[0].fifo_count - 2'(group_pop));
            watch_record_r <= watch_pick;
            watch_fine_r   <= watch_pick_fine;
          end
        end
        WATCH_GROUP: begin
          if (i_clear) begin
            watch_state_r <= WATCH_NONE;
          end else if (group_pop) begin
            if (watch_ahead_r) begin
              watch_ahead_r <= 1'b0;
            end else begin
              watch_state_r <= WATCH_ITEM;
              watch_ahead_r <= 1'(u_builder.u_item_fifo.count_r - 2'(item_pop));
            end
          end
        end
        WATCH_ITEM: begin
          if (item_pop) begin
            if (watch_ahead_r) begin
              watch_ahead_r <= 1'b0;
            end else begin
              watch_state_r <= WATCH_NONE;
            end
          end
        end
        default: watch_state_r <= WATCH_NONE;
      endcase
    end
  end

  assign group_watched = u_builder.u_merge.g_group[0].u_fifo.mem_r[
      1'(u_builder.u_merge.g_group[0].u_fifo.rd_ptr_r + watch_ahead_r)];
  assign {group_record, group_codes} = group_watched;
  assign item_watched = u_builder.u_item_fifo.mem_r[1'(u_builder.u_item_fifo.rd_ptr_r + watch_ahead_r)];
  assign {stored_item, item_codes} = item_watched;

  a_group_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_state_r != WATCH_GROUP || (2'(watch_ahead_r) < u_builder.u_merge.g_group[0].fifo_count
        && group_record == watch_record_r && group_codes == watch_fine_r));
  a_item_fifo_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_state_r != WATCH_ITEM || (2'(watch_ahead_r) < u_builder.u_item_fifo.count_r
        && stored_item.kind == ENC_RECORD && stored_item.record == watch_record_r
        && item_codes == watch_fine_r));
  a_item_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(watch_state_r == WATCH_ITEM && !watch_ahead_r) || (item_valid && item.kind == ENC_RECORD
        && item.record == watch_record_r && item_fine == watch_fine_r));

  c_watched_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_state_r == WATCH_ITEM && !watch_ahead_r && item_pop && item.record.col != '0
        && item.record.data.tot != '0 && item_fine != '0);

  a_quiet_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !merging || u_builder.u_merge.group_busy_r[0] || popping == '0);

  // Progress once every column has passed the slot. Each record left weighs
  // three in a column FIFO, two while it is popped and one in the group FIFO,
  // and the settle count, the passed register and the busy flag add the
  // cycles before the end. Every cycle the builder counts lowers the weight
  // by one at least, so the weight plus the count stays under the bound.
  localparam int unsigned PROGRESS_BOUND = 40;

  logic [7:0] weight;

  always_comb begin
    weight = 8'(4 * u_builder.settle_r) + 8'(2 * !u_builder.all_passed_r)
        + 8'(u_builder.u_merge.group_busy_r[0]) + 8'(u_builder.u_merge.g_group[0].fifo_count);
    for (int x = 0; x < REGION_COLS; x++) begin
      weight = weight + 8'(3 * fifo_current[x]) - 8'(popping[x]);
    end
  end

  a_progress_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(merging && passed != '1) || u_builder.drain_r == '0);
  a_progress_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(merging && passed == '1) || 32'(u_builder.drain_r) + 32'(weight) <= PROGRESS_BOUND);

  for (genvar x = 0; x < REGION_COLS; x++) begin : g_column_check
    slot_ptr_t head_distance;
    slot_ptr_t next_distance;
    assign head_distance = slot_ptr_t'(slot_t'(col_slots_r[x][0] - release_ptr_r[SLOT_W-1:0]));
    assign next_distance = slot_ptr_t'(slot_t'(col_slots_r[x][1] - release_ptr_r[SLOT_W-1:0]));

    a_column_ptr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_ptr_t'(col_ptr_r[x] - release_ptr_r) <= in_use);
    a_column_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !col_loaded_r[x] || (col_ptr_r[x] != trigger_ptr_r
          && col_left_r[x] <= count_table_r[col_ptr_r[x][1:0]][x]));
    a_column_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) col_fill_r[x] <= 2'(COLUMN_FIFO));
    // Records sit in slot order, none behind the column's own slot
    a_column_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_fill_r[x] == '0 || (head_distance <= slot_ptr_t'(col_ptr_r[x] - release_ptr_r)
          && head_distance < in_use));
    a_column_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_fill_r[x] < 2'd2 || (head_distance <= next_distance
          && next_distance <= slot_ptr_t'(col_ptr_r[x] - release_ptr_r) && next_distance < in_use));
    // A returned slot has no record left
    a_column_returned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(slot_open && !merging) || (fifo_current[x] == '0 && passed[x]));
    // Records made for each slot in use that the merge has not started on
    for (genvar d = 0; d < OUTSTANDING; d++) begin : g_slot
      slot_ptr_t slot;
      logic [1:0] stored;
      logic [1:0] counted;
      assign slot = release_ptr_r + slot_ptr_t'(d);
      assign stored = 2'(col_fill_r[x] > 2'd0 && col_slots_r[x][0] == slot[SLOT_W-1:0])
          + 2'(col_fill_r[x] > 2'd1 && col_slots_r[x][1] == slot[SLOT_W-1:0]);
      assign counted = count_table_r[slot[1:0]][x];

      a_column_made :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_ptr_t'(d) >= in_use || (d == 0 && slot_open)
            || (slot_ptr_t'(d) < slot_ptr_t'(col_ptr_r[x] - release_ptr_r) ? stored == counted :
            slot == col_ptr_r[x] ? (col_loaded_r[x] ? 3'(stored) + 3'(col_left_r[x]) == 3'(counted) :
            stored == '0) : stored == '0));
    end

    a_closed_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(merging && !col_open[x]) || (col_read[x] && !popping[x]));
    a_raster_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(raster && popping[x]) || ((col_open & below(COL_W'(x))) == '0 && COL_W'(x) >= last_col));

    a_pop_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !popping[x] || (merging && col_fill_r[x] != '0
          && col_slots_r[x][0] == current[SLOT_W-1:0]));
    a_passed_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(merging && u_builder.settle_r <= 2'd1 && u_builder.col_passed_r[x]) || passed[x]);
    a_all_passed_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(merging && u_builder.settle_r == '0 && u_builder.all_passed_r) || passed[x]);
    a_quiet_column :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(merging && u_builder.settle_r <= 2'd1 && !u_builder.u_merge.group_busy_r[0] && passed[x])
          || fifo_current[x] == '0);
  end

  sgr_event_builder #(
      .REGION_COLS(REGION_COLS),
      .FINE_W     (FINE_W)
  ) u_builder (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_hold              (i_hold),
      .i_cluster_enable    (i_cluster_enable),
      .i_event_valid       (event_valid_r),
      .i_event             (event_r),
      .o_event_ready       (event_ready),
      .i_col_valid         (col_valid),
      .i_col_record        (col_record),
      .i_col_fine          (col_fine),
      .i_col_next_valid    (col_next_valid),
      .i_col_next_slot     (col_next_slot),
      .o_col_ready         (col_ready),
      .i_col_passed        (col_ptr_r),
      .i_count_valid       (count_valid),
      .i_col_count         (col_count),
      .o_slot_release_valid(release_valid),
      .o_slot_release      (),
      .o_item_valid        (item_valid),
      .o_item              (item),
      .o_item_fine         (item_fine),
      .i_item_ready        (i_item_ready),
      .o_cnt_truncated     (),
      .o_cnt_internal_error(internal_error)
  );

endmodule
