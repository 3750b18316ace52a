// Flop-based synchronous FIFO with valid/ready on both sides. Output data is
// the head entry, registered storage, no fall-through. The entry behind the
// head is shown too, for a reader that pops on consecutive cycles.
module sgr_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_valid,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_ready,
    output logic                   o_valid,
    output logic [      WIDTH-1:0] o_data,
    input  logic                   i_ready,
    output logic                   o_next_valid,
    output logic [      WIDTH-1:0] o_next_data,
    output logic [$clog2(DEPTH):0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W:0] count_r;
  logic push;
  logic pop;

  assign o_ready = (count_r < (PTR_W + 1)'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data = mem_r[rd_ptr_r];
  assign o_next_valid = (count_r > (PTR_W + 1)'(1));
  assign o_next_data = mem_r[next_ptr(rd_ptr_r)];
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      case ({
        push, pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));
  a_next_moves_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_next_valid && i_ready |=> o_valid && o_data == $past(
      o_next_data
  ));
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
