// One-read, one-write RAM with registered read data. A read of the word
// written in the same cycle returns undefined data, as in the macro.
module sgr_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

`ifdef SGR_RAM_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_WORDS = 64;
    localparam int unsigned MACRO_BITS = 64;
    localparam int unsigned MACRO_ADDR_W = 6;
    localparam int unsigned MACROS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

    // Data is padded to whole macros and the spare bits read back unused
    logic [MACROS*MACRO_BITS-1:0] wr_data;
    logic [MACROS*MACRO_BITS-1:0] rd_data;

    if (DEPTH != MACRO_WORDS) begin : g_depth_check
      $error("sgr_ram_1r1w: the register file macro holds exactly 64 words");
    end

    assign wr_data = (MACROS * MACRO_BITS)'(i_wr_data);

    for (genvar m = 0; m < MACROS; m++) begin : g_bank
      fakeregfile_64x64 u_regfile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_rd_en),
          .raddr_in (MACRO_ADDR_W'(i_rd_addr)),
          .rdata_out(rd_data[m*MACRO_BITS+:MACRO_BITS]),
          .wen_in   (i_wr_en),
          .waddr_in (MACRO_ADDR_W'(i_wr_addr)),
          .wdata_in (wr_data[m*MACRO_BITS+:MACRO_BITS]),
          .wmask_in ({MACRO_BITS{1'b1}})
      );
    end

    assign o_rd_data = rd_data[WIDTH-1:0];

    if (MACROS * MACRO_BITS > WIDTH) begin : g_spare
      logic [MACROS*MACRO_BITS-WIDTH-1:0] spare_unused;
      assign spare_unused = rd_data[MACROS*MACRO_BITS-1:WIDTH];
    end
  end else begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_write_in_range :
  assert property (@(posedge i_clk) !i_wr_en || 32'(i_wr_addr) < DEPTH);
  a_read_in_range :
  assert property (@(posedge i_clk) !i_rd_en || 32'(i_rd_addr) < DEPTH);
`endif

endmodule
