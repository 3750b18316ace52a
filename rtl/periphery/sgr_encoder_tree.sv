// Binary-tree code of a region hitmap, two register stages
module sgr_encoder_tree
  import sgr_pkg::*;
#(
    parameter int unsigned CODE_W   = 30,
    parameter int unsigned LENGTH_W = 5
) (
    input  logic                   i_clk,
    input  logic                   i_enable,
    input  hitmap_t                i_hitmap,
    output logic    [  CODE_W-1:0] o_code,
    output logic    [LENGTH_W-1:0] o_length
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned QUADS = 4;
  localparam int unsigned QUAD_CODE_W = 6;
  localparam int unsigned QUAD_LENGTH_W = 3;
  localparam int unsigned HALF_CODE_W = 14;
  localparam int unsigned HALF_LENGTH_W = 4;
  localparam int unsigned NODE_W = 2;

  // Node code for the two halves of a node, left-aligned
  function automatic logic [NODE_W-1:0] node_code(input logic first_any, input logic second_any);
    logic [NODE_W-1:0] code;
    if (first_any && second_any) begin
      code = 2'b11;
    end else if (first_any) begin
      code = 2'b10;
    end else begin
      code = 2'b00;
    end
    return code;
  endfunction

  function automatic logic [1:0] node_length(input logic first_any, input logic second_any);
    logic [1:0] length;
    if (first_any) begin
      length = 2'd2;
    end else if (second_any) begin
      length = 2'd1;
    end else begin
      length = 2'd0;
    end
    return length;
  endfunction

  // Quads: rows 2h and 2h+1, columns 2c and 2c+1 (quad index 2h + c)
  logic [QUADS-1:0][QUAD_CODE_W-1:0] quad_code;
  logic [QUADS-1:0][QUAD_LENGTH_W-1:0] quad_length;
  logic [QUADS-1:0] quad_any;

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      logic [1:0] low_pair;
      logic [1:0] high_pair;
      logic [1:0] low_length;
      logic [1:0] high_length;
      logic [1:0] own_length;
      logic [QUAD_CODE_W-1:0] code;
      int unsigned low_base;
      low_base = 8 * (q / 2) + 2 * (q % 2);
      low_pair = {i_hitmap[low_base], i_hitmap[low_base+1]};
      high_pair = {i_hitmap[low_base+4], i_hitmap[low_base+5]};
      low_length = node_length(low_pair[1], low_pair[0]);
      high_length = node_length(high_pair[1], high_pair[0]);
      own_length = node_length(|low_pair, |high_pair);
      code = {node_code(|low_pair, |high_pair), 4'b0};
      code = code | ({node_code(low_pair[1], low_pair[0]), 4'b0} >> own_length);
      code = code | ({node_code(high_pair[1], high_pair[0]), 4'b0} >>
                     (QUAD_LENGTH_W'(own_length) + QUAD_LENGTH_W'(low_length)));
      quad_code[q] = code;
      quad_length[q] = QUAD_LENGTH_W'(own_length) + QUAD_LENGTH_W'(low_length) +
          QUAD_LENGTH_W'(high_length);
      quad_any[q] = |{low_pair, high_pair};
    end
  end

  // Stage 1
  logic [QUADS-1:0][QUAD_CODE_W-1:0] quad_code_r;
  logic [QUADS-1:0][QUAD_LENGTH_W-1:0] quad_length_r;
  logic [QUADS-1:0] quad_any_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      quad_code_r <= quad_code;
      quad_length_r <= quad_length;
      quad_any_r <= quad_any;
    end
  end

  // Halves and root
  logic [HALVES-1:0][HALF_CODE_W-1:0] half_code;
  logic [HALVES-1:0][HALF_LENGTH_W-1:0] half_length;
  logic [CODE_W-1:0] root_code;
  logic [LENGTH_W-1:0] root_length;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      logic [1:0] own_length;
      logic [HALF_CODE_W-1:0] code;
      own_length = node_length(quad_any_r[2*h], quad_any_r[2*h+1]);
      code = {node_code(quad_any_r[2*h], quad_any_r[2*h+1]), 12'b0};
      code = code | ({quad_code_r[2*h], 8'b0} >> own_length);
      code = code | ({quad_code_r[2*h+1], 8'b0} >> (HALF_LENGTH_W'(own_length) +
          HALF_LENGTH_W'(quad_length_r[2*h])));
      half_code[h] = code;
      half_length[h] = HALF_LENGTH_W'(own_length) + HALF_LENGTH_W'(quad_length_r[2*h]) +
          HALF_LENGTH_W'(quad_length_r[2*h+1]);
    end
  end

  always_comb begin
    logic first_any;
    logic second_any;
    logic [1:0] own_length;
    first_any = |quad_any_r[1:0];
    second_any = |quad_any_r[3:2];
    own_length = node_length(first_any, second_any);
    root_code = {node_code(first_any, second_any), 28'b0};
    root_code = root_code | ({half_code[0], 16'b0} >> own_length);
    root_code = root_code | ({half_code[1], 16'b0} >> (LENGTH_W'(own_length) +
        LENGTH_W'(half_length[0])));
    root_length = LENGTH_W'(own_length) + LENGTH_W'(half_length[0]) + LENGTH_W'(half_length[1]);
  end

  // Stage 2
  logic [  CODE_W-1:0] code_r;
  logic [LENGTH_W-1:0] length_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      code_r   <= root_code;
      length_r <= root_length;
    end
  end

  assign o_code   = code_r;
  assign o_length = length_r;

  // Assertions
`ifndef SYNTHESIS
  logic [QUADS-1:0] quad_aligned;

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      quad_aligned[q] = (quad_length[q] <= QUAD_LENGTH_W'(QUAD_CODE_W)) &&
          ((quad_code[q] << quad_length[q]) == '0);
    end
  end

  a_quad_aligned :
  assert property (@(posedge i_clk) i_enable |-> quad_aligned == '1);
  a_root_fits :
  assert property (@(posedge i_clk) i_enable |=> root_length <= LENGTH_W'(CODE_W));
  a_root_aligned :
  assert property (@(posedge i_clk) i_enable |=> (root_code << root_length) == '0);
  a_root_empty :
  assert property (@(posedge i_clk) i_enable |=> (root_length == '0) == (quad_any_r == '0));
`endif

endmodule
