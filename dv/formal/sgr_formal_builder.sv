// Proof harness of the event builder. The environment issues data triggers,
// their column counts, the queued events and the column readouts that the
// counts promise. Record payloads are zero, because the properties here are
// about control and the payload only passes through FIFOs.
module sgr_formal_builder
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 4
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_clear,
    input logic                                      i_trigger,
    input logic         [REGION_COLS-1:0][      1:0] i_trigger_counts,
    input logic                                      i_count,
    input logic                                      i_present,
    input logic                                      i_present_data,
    input event_entry_t                              i_event_fields,
    input logic         [REGION_COLS-1:0]            i_col_make,
    input logic         [REGION_COLS-1:0]            i_col_advance,
    input logic         [REGION_COLS-1:0][ROW_W-1:0] i_col_row,
    input logic                                      i_item_ready
);

  // Triggers in flight are limited to the four the count table holds
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned COLUMN_FIFO = 2;
  localparam int unsigned CLEAR_MIN = 24;

  typedef logic [1:0] count_t;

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
  logic [REGION_COLS-1:0] col_ready;

  logic count_valid;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] col_count;
  logic release_valid;
  logic internal_error;

  assign count_valid = i_count && !i_clear && count_ptr_r != trigger_ptr_r;

  always_comb begin
    for (int x = 0; x < REGION_COLS; x++) begin
      col_count[x] = COL_COUNT_W'(count_table_r[count_ptr_r[1:0]][x]);
      col_valid[x] = col_fill_r[x] != '0;
      col_record[x] = '0;
      col_record[x].row = i_col_row[x];
      col_record[x].slot = col_slots_r[x][0];
      col_record[x].col = COL_W'(x);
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

  sgr_event_builder #(
      .REGION_COLS(REGION_COLS)
  ) u_builder (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clear             (i_clear),
      .i_hold              (i_hold),
      .i_event_valid       (event_valid_r),
      .i_event             (event_r),
      .o_event_ready       (event_ready),
      .i_col_valid         (col_valid),
      .i_col_record        (col_record),
      .o_col_ready         (col_ready),
      .i_col_passed        (col_ptr_r),
      .i_count_valid       (count_valid),
      .i_col_count         (col_count),
      .o_slot_release_valid(release_valid),
      .o_slot_release      (),
      .o_item_valid        (),
      .o_item              (),
      .i_item_ready        (i_item_ready),
      .o_cnt_truncated     (),
      .o_cnt_internal_error(internal_error)
  );

endmodule
