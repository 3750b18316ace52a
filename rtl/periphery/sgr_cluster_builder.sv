// Cluster builder. Items pass from the event builder to the hit encoder
// through a two-entry buffer, every record marked as a cluster of its own.
module sgr_cluster_builder
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W = 4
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

  localparam int unsigned ITEM_DEPTH = 2;
  localparam int unsigned ITEM_BITS = $bits(enc_item_t) + REGION_PIXELS * FINE_W;

  logic buffer_ready;
  logic [$clog2(ITEM_DEPTH):0] buffer_level_unused;
  logic buffer_next_valid_unused;
  logic [ITEM_BITS-1:0] buffer_next_unused;
  logic clear_unused;

  assign clear_unused = i_clear;
  assign o_item_ready = i_rst_n && buffer_ready;

  sgr_fifo #(
      .WIDTH(ITEM_BITS),
      .DEPTH(ITEM_DEPTH)
  ) u_buffer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_item_valid && o_item_ready),
      .i_data({i_item, i_item_fine}),
      .o_ready(buffer_ready),
      .o_valid(o_item_valid),
      .o_data({o_item, o_item_fine}),
      .i_ready(i_item_ready),
      .o_next_valid(buffer_next_valid_unused),
      .o_next_data(buffer_next_unused),
      .o_count(buffer_level_unused)
  );

  always_comb begin
    o_item_mark = '0;
    o_item_mark.first = 1'b1;
    o_item_mark.last = 1'b1;
  end

  assign o_cnt_internal_error = 1'b0;

  // Assertions
`ifndef SYNTHESIS
  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      {o_item, o_item_fine, o_item_mark}
  ));
`endif

endmodule
