`timescale 1ps / 1ps

// Top-level testbench of Suttungr-ROC
module tb_top
  import sgr_tb_pkg::*;
  import sgr_model_pkg::*;
  import sgr_scoreboard_pkg::*;
#(
  parameter int unsigned REGION_COLS = 4,
  parameter int unsigned REGION_ROWS = 4,
  parameter int unsigned BUFFER_DEPTH = 12,
  parameter int unsigned N_LANES = 1,
  parameter int unsigned MAX_LATENCY = 511,
  parameter int unsigned FINE_W = 4
);

  localparam int unsigned PIXELS = REGION_COLS * REGION_ROWS * 16;

  logic rst_n;
  logic logic_rst_n;
  logic clk;
  logic bx_strobe;
  longint unsigned cycle;
  longint crossing;
  int unsigned phase;

  logic [3:0] bfm_cmd_data;
  logic bfm_cmd_valid;
  logic [3:0] poke_cmd_data;
  logic poke_cmd_valid;
  logic [3:0] cmd_data;
  logic cmd_valid;

  logic [PIXELS-1:0] disc;
  logic [PIXELS-1:0] tdc_hit;
  logic [PIXELS*FINE_W-1:0] tdc_code;
  logic [PIXELS-1:0] inject;
  logic [N_LANES*8-1:0] lane_data;

  // Clock, strobe and crossing numbering
  sgr_pll_model u_pll (
    .i_rst_n    (rst_n),
    .o_clk      (clk),
    .o_bx_strobe(bx_strobe),
    .o_cycle    (cycle),
    .o_crossing (crossing),
    .o_phase    (phase)
  );

  // Command link
  sgr_cmd_bfm u_cmd (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_crossing (crossing),
    .i_phase    (phase),
    .o_cmd_data (bfm_cmd_data),
    .o_cmd_valid(bfm_cmd_valid)
  );

  // A test can place one nibble of its own on the link, for the first cycle after reset
  assign cmd_data = poke_cmd_valid ? poke_cmd_data : bfm_cmd_data;
  assign cmd_valid = poke_cmd_valid | bfm_cmd_valid;

  // Front ends
  sgr_fe_bfm #(
    .REGION_COLS(REGION_COLS),
    .REGION_ROWS(REGION_ROWS),
    .FINE_W     (FINE_W)
  ) u_fe (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_cycle   (cycle),
    .i_crossing(crossing),
    .i_phase   (phase),
    .o_disc    (disc),
    .o_tdc_hit (tdc_hit),
    .o_tdc_code(tdc_code),
    .i_inject  (inject)
  );

  sgr_top #(
    .REGION_COLS (REGION_COLS),
    .REGION_ROWS (REGION_ROWS),
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .N_LANES     (N_LANES),
    .MAX_LATENCY (MAX_LATENCY),
    .FINE_W      (FINE_W)
  ) u_dut (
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

  // i_rst_n as the logic sees it: bit k holds i_rst_n of k + 1 cycles ago.
  // It starts high, because the logic's state is unknown until the first
  // reset has reached it.
  bit [TB_RESET_DELAY:0] rst_n_history = '1;
  logic logic_rst_n_before;

  always @(posedge clk) rst_n_history <= {rst_n_history[TB_RESET_DELAY-1:0], rst_n === 1'b1};

  assign logic_rst_n = rst_n_history[TB_RESET_DELAY-1];
  assign logic_rst_n_before = rst_n_history[TB_RESET_DELAY];

  // Lane receiver. It restarts while the logic is in reset, because until
  // then the lanes still carry the stream from before the reset.
  sgr_lane_rx #(
    .N_LANES(N_LANES),
    .FINE_W (FINE_W)
  ) u_rx (
    .i_clk      (clk),
    .i_rst_n    (logic_rst_n),
    .i_lane_data(lane_data),
    .i_cycle    (cycle)
  );

  // Words and headers entering the framer, the observation point of the
  // empty-event latency. The receiver also gets each header word with its
  // cycle, which bounds the cycle its fine flag was chosen in.
  longint unsigned framer_headers[$];
  longint unsigned framer_words[$];

  // The flat netlist has no framer scope, so the tests that read these queues need the RTL
`ifndef SGR_NETLIST
  always @(posedge clk) begin
    if (u_dut.u_framer.i_word_valid && u_dut.u_framer.o_word_ready) begin
      framer_words.push_back(cycle);
      if (u_dut.u_framer.i_word.control) begin
        tb_framer_entry_t entry;
        entry.cycle = cycle;
        entry.word = u_dut.u_framer.i_word.word;
        framer_headers.push_back(cycle);
        u_rx.framer_entries.push_back(entry);
      end
    end
  end
`endif

  // Run control
  string test_name;
  int unsigned seed = 1;
  longint unsigned max_cycles = 2000000;
  string setup;
  bit test_started = 1'b0;
  bit test_claimed = 1'b0;
  bit test_passed = 1'b0;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "exact_hits";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    setup = $sformatf("%s %0dx%0d depth %0d lanes %0d max latency %0d fine %0d", test_name, REGION_COLS,
                      REGION_ROWS, BUFFER_DEPTH, N_LANES, MAX_LATENCY, FINE_W);
    void'($urandom(seed));
    rst_n = 1'b0;
    poke_cmd_valid = 1'b0;
    poke_cmd_data = 4'h0;
    $display("tb_top: %s seed %0d", setup, seed);
    test_started = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "FAIL [%s seed %0d]: unknown test %s", setup, seed, test_name);
    wait (test_passed);
    $display("PASS");
    $finish;
  end

  // Injection pulses seen at the port
  typedef struct {
    longint unsigned cycle;
    longint crossing;
    int unsigned phase;
    logic [PIXELS-1:0] pixels;
  } inject_seen_t;

  inject_seen_t inject_log[$];

  // Every flop holds its reset value in the cycle after one in which the
  // logic was in reset, so o_inject is low and every lane byte is zero then.
  // The first frame must start within 16 cycles of the logic leaving reset.
  localparam int unsigned FIRST_FRAME_CYCLES = 16;

  longint unsigned logic_running_since = 0;
  bit first_frame_due = 1'b0;

  always @(posedge clk) begin
    #1;
    if (logic_rst_n_before === 1'b0 && inject !== '0)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: o_inject expected low after a cycle in reset, seen %h", setup, seed,
             cycle, inject);
    if (logic_rst_n_before === 1'b0 && lane_data !== '0)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: o_lane_data expected zero after a cycle in reset, seen %h", setup,
             seed, cycle, lane_data);
    if (logic_rst_n !== 1'b1) first_frame_due = 1'b0;
    if (logic_rst_n_before === 1'b0 && logic_rst_n === 1'b1) begin
      logic_running_since = cycle;
      first_frame_due = 1'b1;
    end
    if (first_frame_due && logic_rst_n_before === 1'b1 && lane_data !== '0) first_frame_due = 1'b0;
    if (first_frame_due && cycle > logic_running_since + FIRST_FRAME_CYCLES)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: no frame on the lanes by cycle %0d, %0d cycles after the logic left reset",
             setup, seed, cycle, logic_running_since + FIRST_FRAME_CYCLES, FIRST_FRAME_CYCLES);
    if (rst_n === 1'b1 && inject !== '0) begin
      inject_seen_t seen;
      seen.cycle = cycle;
      seen.crossing = crossing;
      seen.phase = phase;
      seen.pixels = inject;
      inject_log.push_back(seen);
    end
  end

  // The design's assertions see random state until the first reset has
  // reached every flop, so they are held off until two cycles after that.
  initial begin
    $assertoff;
    repeat (TB_RESET_DELAY + 2) @(posedge clk);
    $asserton;
  end

`include "sgr_tests.svh"
`include "sgr_rate_tests.svh"
`include "sgr_calib_tests.svh"
`include "sgr_cover_tests.svh"
`include "sgr_queue_tests.svh"
`include "sgr_lane_tests.svh"
`include "sgr_cluster_tests.svh"
`include "sgr_prbs_tests.svh"
`include "sgr_reset_tests.svh"

  // Watchdogs and progress
  longint unsigned progress_cycles = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned waiting_since = 0;
  int unsigned events_before = 0;

  initial begin
    void'($value$plusargs("progress=%d", progress_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
  end

  function automatic string progress_text();
    return $sformatf("cycle %0d crossing %0d: %0d of %0d events received, %0d hits driven", cycle, crossing,
                     u_rx.events.size() - epoch_first_event, u_cmd.triggers_sent - epoch_first_trigger,
                     u_fe.hits.size() - epoch_first_hit);
  endfunction

  // The stall watchdog fires when triggers are waiting for their events and
  // none has arrived for stall_cycles. It is off unless given.
  always @(posedge clk) begin
    int unsigned received;
    int unsigned expected;
    received = u_rx.events.size() - epoch_first_event;
    expected = u_cmd.triggers_sent - epoch_first_trigger;
    if (cycle > max_cycles)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: watchdog, test did not finish (%s)", setup, seed, cycle,
             progress_text());
    if (received != events_before || expected <= received || rst_n !== 1'b1) waiting_since = cycle;
    events_before = received;
    if (stall_cycles != 0 && cycle - waiting_since > stall_cycles)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: no event for %0d cycles with triggers outstanding (%s)", setup, seed,
             cycle, stall_cycles, progress_text());
    if (progress_cycles != 0 && cycle % progress_cycles == 0) $display("progress: %s", progress_text());
  end

  // Coverage tests
  `SGR_TEST(lanes_ratio)
  `SGR_TEST(commands)

endmodule
