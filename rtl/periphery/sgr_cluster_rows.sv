// Row tables of the cluster builder. We keep one table per column parity, each
// entry holding the right and bottom edge pixels of a record and its cluster
// number (or a closed-split mark), and look up the four earlier neighbours of
// the next record. The record still in the update stage is not in the tables
// yet, so it is compared directly.
module sgr_cluster_rows
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS = 80,
    parameter int unsigned NUMBERS = CLUSTER_OPEN_CLUSTERS + 2,
    parameter int unsigned NUMBER_W = $clog2(NUMBERS),
    localparam int unsigned EDGE_W = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_reset,
    // Lookup of the record in the first stage
    input  logic [   COL_W-1:0] i_look_col,
    input  logic [   ROW_W-1:0] i_look_row,
    input  logic [  EDGE_W-1:0] i_look_top,
    input  logic [  EDGE_W-1:0] i_look_left,
    input  logic                i_pending_valid,
    input  logic [   COL_W-1:0] i_pending_col,
    input  logic [   ROW_W-1:0] i_pending_row,
    input  logic [  EDGE_W-1:0] i_pending_right,
    input  logic [  EDGE_W-1:0] i_pending_bottom,
    output logic [ NUMBERS-1:0] o_touch_mask,
    output logic                o_touch_split,
    output logic                o_touch_pending,
    output logic                o_touch_multi,
    // Update by the record that joins a cluster
    input  logic                i_write,
    input  logic [   COL_W-1:0] i_write_col,
    input  logic [   ROW_W-1:0] i_write_row,
    input  logic [  EDGE_W-1:0] i_write_right,
    input  logic [  EDGE_W-1:0] i_write_bottom,
    input  logic [NUMBER_W-1:0] i_write_number,
    input  logic [ NUMBERS-1:0] i_absorbed,
    input  logic [ NUMBERS-1:0] i_split_closed
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROW_INDEX_W = (REGION_ROWS > 1) ? $clog2(REGION_ROWS) : 1;
  localparam int unsigned NEIGHBOURS = 4;

  // Neighbour order in the lookup
  localparam int unsigned N_UP = 0;
  localparam int unsigned N_LEFT_UP = 1;
  localparam int unsigned N_LEFT = 2;
  localparam int unsigned N_LEFT_DOWN = 3;

  logic [BANKS-1:0] bank_valid_r;
  logic [BANKS-1:0][COL_W-1:0] bank_col_r;
  logic [BANKS-1:0][REGION_ROWS-1:0] entry_valid_r;
  logic [BANKS-1:0][REGION_ROWS-1:0] entry_mark_r;
  logic [BANKS-1:0][REGION_ROWS-1:0][NUMBER_W-1:0] entry_number_r;
  logic [BANKS-1:0][REGION_ROWS-1:0][EDGE_W-1:0] entry_right_r;
  logic [BANKS-1:0][REGION_ROWS-1:0][EDGE_W-1:0] entry_bottom_r;

  // Edges are indexed by the pixel position along them, so the corner pixels
  // are bit 0 or 3 of an edge
  // Pixels of two edges touch when their positions along the edge differ by at most one
  function automatic logic edges_touch(input logic [EDGE_W-1:0] near, input logic [EDGE_W-1:0] far);
    logic [EDGE_W-1:0] spread;
    spread = far | (far << 1) | (far >> 1);
    return (near & spread) != '0;
  endfunction

  // Table lookup
  logic look_bank;
  logic cur_bank_ok;
  logic prev_bank_ok;
  logic has_up;
  logic has_down;
  logic [ROW_W-1:0] row_up;
  logic [ROW_W-1:0] row_down;
  logic [ROW_INDEX_W-1:0] look_index;
  logic [ROW_INDEX_W-1:0] up_index;
  logic [ROW_INDEX_W-1:0] down_index;
  logic [NEIGHBOURS-1:0] table_valid;
  logic [NEIGHBOURS-1:0] table_mark;
  logic [NEIGHBOURS-1:0][NUMBER_W-1:0] table_number;
  logic [NEIGHBOURS-1:0] table_touch;

  assign look_bank = i_look_col[0];
  // A record that passes the header in this cycle sees empty tables
  assign cur_bank_ok = !i_reset && bank_valid_r[look_bank] && bank_col_r[look_bank] == i_look_col;
  assign prev_bank_ok = !i_reset && (i_look_col != '0) && bank_valid_r[!look_bank] &&
      bank_col_r[!look_bank] == i_look_col - 1'b1;
  assign has_up = (i_look_row != '0);
  assign has_down = (32'(i_look_row) + 1 < REGION_ROWS);
  assign row_up = has_up ? i_look_row - 1'b1 : '0;
  assign row_down = has_down ? i_look_row + 1'b1 : '0;
  assign look_index = ROW_INDEX_W'(i_look_row);
  assign up_index = ROW_INDEX_W'(row_up);
  assign down_index = ROW_INDEX_W'(row_down);

  always_comb begin
    table_valid[N_UP] = cur_bank_ok && has_up && entry_valid_r[look_bank][up_index];
    table_mark[N_UP] = entry_mark_r[look_bank][up_index];
    table_number[N_UP] = entry_number_r[look_bank][up_index];
    table_touch[N_UP] = edges_touch(i_look_top, entry_bottom_r[look_bank][up_index]);

    table_valid[N_LEFT_UP] = prev_bank_ok && has_up && entry_valid_r[!look_bank][up_index];
    table_mark[N_LEFT_UP] = entry_mark_r[!look_bank][up_index];
    table_number[N_LEFT_UP] = entry_number_r[!look_bank][up_index];
    table_touch[N_LEFT_UP] = i_look_top[0] && entry_right_r[!look_bank][up_index][3];

    table_valid[N_LEFT] = prev_bank_ok && entry_valid_r[!look_bank][look_index];
    table_mark[N_LEFT] = entry_mark_r[!look_bank][look_index];
    table_number[N_LEFT] = entry_number_r[!look_bank][look_index];
    table_touch[N_LEFT] = edges_touch(i_look_left, entry_right_r[!look_bank][look_index]);

    table_valid[N_LEFT_DOWN] = prev_bank_ok && has_down && entry_valid_r[!look_bank][down_index];
    table_mark[N_LEFT_DOWN] = entry_mark_r[!look_bank][down_index];
    table_number[N_LEFT_DOWN] = entry_number_r[!look_bank][down_index];
    table_touch[N_LEFT_DOWN] = i_look_left[3] && entry_right_r[!look_bank][down_index][0];
  end

  // Record still in the update stage
  always_comb begin
    logic same_col;
    logic next_col;
    same_col = (i_pending_col == i_look_col);
    next_col = (i_pending_col + 1'b1 == i_look_col) && (i_look_col != '0);
    o_touch_pending = 1'b0;
    if (i_pending_valid) begin
      if (same_col && has_up && i_pending_row == row_up) begin
        o_touch_pending = edges_touch(i_look_top, i_pending_bottom);
      end else if (next_col && has_up && i_pending_row == row_up) begin
        o_touch_pending = i_look_top[0] && i_pending_right[3];
      end else if (next_col && i_pending_row == i_look_row) begin
        o_touch_pending = edges_touch(i_look_left, i_pending_right);
      end else if (next_col && has_down && i_pending_row == row_down) begin
        o_touch_pending = i_look_left[3] && i_pending_right[0];
      end
    end
  end

  // Touched clusters
  always_comb begin
    logic [NEIGHBOURS-1:0] open_touch;
    logic distinct;
    open_touch = table_valid & table_touch & ~table_mark;
    o_touch_split = (table_valid & table_touch & table_mark) != '0;
    o_touch_mask = '0;
    for (int n = 0; n < NEIGHBOURS; n++) begin
      if (open_touch[n]) begin
        o_touch_mask[table_number[n]] = 1'b1;
      end
    end

    // More than one cluster, counted before the update stage's merge, so
    // the pending record with any table entry counts as two
    distinct = 1'b0;
    for (int a = 0; a < NEIGHBOURS; a++) begin
      for (int b = a + 1; b < NEIGHBOURS; b++) begin
        if (open_touch[a] && open_touch[b] && table_number[a] != table_number[b]) begin
          distinct = 1'b1;
        end
      end
    end
    o_touch_multi = distinct || (o_touch_pending && open_touch != '0);
  end

  // Table update
  logic write_bank;
  logic bank_restart;

  assign write_bank = i_write_col[0];
  assign bank_restart = i_write &&
      !(bank_valid_r[write_bank] && bank_col_r[write_bank] == i_write_col);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      bank_valid_r <= '0;
      bank_col_r   <= '0;
    end else if (bank_restart) begin
      bank_valid_r[write_bank] <= 1'b1;
      bank_col_r[write_bank]   <= i_write_col;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar y = 0; y < REGION_ROWS; y++) begin : g_row
      logic write_here;
      assign write_here = i_write && (write_bank == 1'(b)) && (32'(i_write_row) == y);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_reset) begin
          entry_valid_r[b][y] <= 1'b0;
        end else if (write_here) begin
          entry_valid_r[b][y] <= 1'b1;
        end else if (bank_restart && write_bank == 1'(b)) begin
          entry_valid_r[b][y] <= 1'b0;
        end
      end

      // Entries naming a cluster closed split or absorbed in this cycle are
      // rewritten at once, because its number can be taken again next cycle
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_reset) begin
          entry_mark_r[b][y]   <= 1'b0;
          entry_number_r[b][y] <= '0;
          entry_right_r[b][y]  <= '0;
          entry_bottom_r[b][y] <= '0;
        end else if (write_here) begin
          entry_mark_r[b][y]   <= 1'b0;
          entry_number_r[b][y] <= i_write_number;
          entry_right_r[b][y]  <= i_write_right;
          entry_bottom_r[b][y] <= i_write_bottom;
        end else if (!entry_mark_r[b][y]) begin
          if (i_split_closed[entry_number_r[b][y]]) begin
            entry_mark_r[b][y] <= 1'b1;
          end else if (i_absorbed[entry_number_r[b][y]]) begin
            entry_number_r[b][y] <= i_write_number;
          end
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_write_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_write || 32'(i_write_row) < REGION_ROWS);
  a_rewrite_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write || (i_absorbed == '0 && i_split_closed == '0));
  a_winner_survives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_write || (!i_absorbed[i_write_number] && !i_split_closed[i_write_number]));
  a_raster_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_write && bank_valid_r[write_bank]) || i_write_col >= bank_col_r[write_bank]);
`endif

endmodule
