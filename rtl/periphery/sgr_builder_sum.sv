// Pipelined sum of the column match counts, four columns per adder node and
// one register stage per tree level
module sgr_builder_sum
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    input  logic                                      i_valid,
    input  logic [  REGION_COLS-1:0][COL_COUNT_W-1:0] i_count,
    output logic                                      o_valid,
    output logic [EVENT_COUNT_W-1:0]                  o_sum
);

  localparam int unsigned FANIN = 4;

  function automatic int unsigned level_width(input int unsigned level);
    int unsigned width;
    width = REGION_COLS;
    for (int unsigned l = 0; l < level; l++) begin
      width = (width + FANIN - 1) / FANIN;
    end
    return width;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    int unsigned width;
    levels = 0;
    width  = REGION_COLS;
    while (width > 1) begin
      width = (width + FANIN - 1) / FANIN;
      levels++;
    end
    return (levels == 0) ? 1 : levels;
  endfunction

  function automatic int unsigned level_base(input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned l = 0; l < level; l++) begin
      base += level_width(l);
    end
    return base;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned NODES = level_base(LEVELS + 1);

  logic [NODES-1:0][EVENT_COUNT_W-1:0] node;
  logic [LEVELS-1:0] valid_r;

  // Column counts
  for (genvar x = 0; x < REGION_COLS; x++) begin : g_leaf
    assign node[x] = EVENT_COUNT_W'(i_count[x]);
  end

  // Adder levels
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned IN_BASE = level_base(l - 1);
    localparam int unsigned IN_WIDTH = level_width(l - 1);
    localparam int unsigned OUT_BASE = level_base(l);
    localparam int unsigned OUT_WIDTH = level_width(l);
    for (genvar j = 0; j < OUT_WIDTH; j++) begin : g_node
      logic [EVENT_COUNT_W-1:0] node_r;
      logic [EVENT_COUNT_W-1:0] node_sum;
      always_comb begin
        node_sum = '0;
        for (int unsigned k = 0; k < FANIN; k++) begin
          if (FANIN * j + k < IN_WIDTH) begin
            node_sum = node_sum + node[IN_BASE+FANIN*j+k];
          end
        end
      end
      always_ff @(posedge i_clk) begin
        node_r <= node_sum;
      end
      assign node[OUT_BASE+j] = node_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= LEVELS'({valid_r, i_valid});
    end
  end

  assign o_valid = valid_r[LEVELS-1];
  assign o_sum   = node[NODES-1];

  // Assertions
`ifndef SYNTHESIS
`ifndef FORMAL
  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sum));
`endif
`endif

endmodule
