// Gate-level reset check of the 4 x 4 region, one-lane netlist, started from X
`timescale 1ns / 10ps
module tb_gate_reset;

  localparam int REGION_COLS = 4;
  localparam int REGION_ROWS = 4;
  localparam int N_LANES = 1;
  localparam int PIXELS = REGION_COLS * REGION_ROWS * 16;
  localparam int FINE_W = 4;
  localparam int CROSSING_CYCLES = 9;
  localparam int CMD_PHASE = 4;
  // Synchronizer and distribution stages between i_rst_n and every flop
  localparam int RESET_LATENCY = 11;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 3000;

  // Sync frame 93 D4, one nibble per crossing
  localparam logic [15:0] SYNC_FRAME = 16'h93D4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe = 1'b0;
  logic [3:0] cmd_data = 4'h0;
  logic cmd_valid = 1'b0;
  logic [PIXELS-1:0] disc = '0;
  logic [PIXELS-1:0] tdc_hit = '0;
  logic [PIXELS*FINE_W-1:0] tdc_code = '0;
  wire [PIXELS-1:0] inject;
  wire [N_LANES*8-1:0] lane_data;

  sgr_top_netlist u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_strobe(bx_strobe),
      .i_cmd_data (cmd_data),
      .i_cmd_valid(cmd_valid),
      .i_disc     (disc),
      .i_tdc_hit  (tdc_hit),
      .i_tdc_code (tdc_code),
      .o_inject   (inject),
      .o_lane_data(lane_data)
  );

  always #1.389 clk = ~clk;

  // Strobe and idle command stream
  int cycle = 0;
  int nibble = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    bx_strobe <= ((cycle + 1) % CROSSING_CYCLES) == 0;
    cmd_valid <= ((cycle + 1) % CROSSING_CYCLES) == CMD_PHASE;
    if (((cycle + 1) % CROSSING_CYCLES) == CMD_PHASE) begin
      cmd_data <= SYNC_FRAME[15-4*(nibble%4)-:4];
      nibble <= nibble + 1;
    end
  end

  // Outputs from the first cycle that the reset has reached every flop,
  // sampled before each rising edge. i_rst_n is low in cycle 0, so the flops
  // are reset at the end of cycle RESET_LATENCY. With i_rst_n high from cycle
  // RESET_CYCLES, the lanes stay all zeros up to RESET_CYCLES + RESET_LATENCY.
  int unknown_cycles = 0;
  int lane_errors = 0;
  int checked = 0;
  int lane_changes = 0;
  logic [N_LANES*8-1:0] lane_last;

  always @(negedge clk) begin
    if (cycle > RESET_LATENCY) begin
      checked++;
      if ($isunknown(lane_data) || $isunknown(inject)) begin
        if (unknown_cycles < 5) begin
          $display("tb_gate_reset: cycle %0d lane %b inject has X or Z: %0d", cycle, lane_data,
                   $isunknown(inject));
        end
        unknown_cycles++;
      end
      if (cycle <= RESET_CYCLES + RESET_LATENCY && lane_data !== '0) begin
        if (lane_errors < 5) begin
          $display("tb_gate_reset: cycle %0d lane %b in reset", cycle, lane_data);
        end
        lane_errors++;
      end
      if (checked > 1 && lane_data !== lane_last) lane_changes++;
      lane_last = lane_data;
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.3 rst_n = 1'b1;
    wait (checked == CHECK_CYCLES);
    $display("tb_gate_reset: %0d cycles checked, %0d with an unknown output, %0d with lanes not zero in reset, %0d lane changes",
             checked, unknown_cycles, lane_errors, lane_changes);
    if (unknown_cycles == 0 && lane_errors == 0 && lane_changes > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
