// Unit testbench of sgr_timing against a port-cycle model of the strobe rules
module tb_timing;
  import sgr_pkg::*;

  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n;
  logic strobe;
  timing_t timing;
  logic strobe_error;

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned strobe_errors_seen;
  int unsigned strobe_errors_expected;

  // Model of the port cycle just driven
  logic model_running;
  int unsigned model_phase;
  bx_t model_bx;
  logic model_start;
  logic model_error;

  // What the DUT must show in the next cycle
  timing_t expected;
  logic expected_error;

  sgr_timing u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bx_strobe   (strobe),
      .o_timing      (timing),
      .o_strobe_error(strobe_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_timing seed %0d: watchdog at cycle %0d", seed, cycle);
    end
  end

  // One port cycle: drive, then advance the model the way the specification reads
  task automatic port_cycle(input logic rst_value, input logic strobe_value);
    @(negedge clk);
    // Check what the DUT shows for the previous port cycle
    checks++;
    if (timing !== expected || strobe_error !== expected_error) begin
      errors++;
      $error(
          "tb_timing seed %0d cycle %0d: expected run %0b start %0b phase %0d bx %0d err %0b, seen run %0b start %0b phase %0d bx %0d err %0b",
          seed, cycle, expected.running, expected.bx_start, expected.phase, expected.bx,
          expected_error, timing.running, timing.bx_start, timing.phase, timing.bx, strobe_error);
    end
    if (strobe_error === 1'b1) strobe_errors_seen++;

    rst_n = rst_value;
    strobe = strobe_value;

    model_start = 1'b0;
    model_error = 1'b0;
    if (!rst_value) begin
      model_running = 1'b0;
      model_phase = 0;
      model_bx = '0;
    end else if (strobe_value) begin
      model_error = model_running && (model_phase != PHASES - 1);
      model_bx = model_running ? model_bx + 1 : '0;
      model_running = 1'b1;
      model_phase = 0;
      model_start = 1'b1;
    end else if (model_running) begin
      if (model_phase == PHASES - 1) begin
        model_error = 1'b1;
        model_phase = 0;
        model_bx = model_bx + 1;
        model_start = 1'b1;
      end else begin
        model_phase = model_phase + 1;
      end
    end
    if (model_error) strobe_errors_expected++;

    expected = '0;
    expected.running = model_running;
    expected.bx_start = model_start;
    expected.phase = phase_t'(model_phase);
    expected.bx = model_bx;
    expected_error = model_error;
  endtask

  task automatic regular(input int unsigned crossings, input int unsigned offset);
    for (int unsigned i = 0; i < crossings * PHASES; i++) begin
      port_cycle(1'b1, (i % PHASES) == offset);
    end
  endtask

  task automatic reset_for(input int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      port_cycle(1'b0, ($urandom % PHASES) == 0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checks = 0;
    strobe_errors_seen = 0;
    strobe_errors_expected = 0;
    rst_n = 1'b0;
    strobe = 1'b0;
    model_running = 1'b0;
    model_phase = 0;
    model_bx = '0;
    expected = '0;
    expected_error = 1'b0;

    // The first checks come after the DUT has seen reset
    @(negedge clk);
    @(negedge clk);
    expected = '0;
    expected_error = 1'b0;
    reset_for(3);

    // Start at every offset from reset release, with a strobe in the first cycle too
    for (int unsigned offset = 0; offset < PHASES; offset++) begin
      for (int unsigned i = 0; i < offset; i++) port_cycle(1'b1, 1'b0);
      regular(6, 0);
      if (!model_running || model_bx != 5) begin
        $error("tb_timing seed %0d: after six crossings from offset %0d count is %0d", seed,
               offset, model_bx);
        errors++;
      end
      reset_for(2 + offset % 3);
    end

    // Extra strobe at every phase of a running crossing
    regular(3, 0);
    for (int unsigned extra = 1; extra < PHASES; extra++) begin
      port_cycle(1'b1, 1'b1);
      for (int unsigned i = 1; i < extra; i++) port_cycle(1'b1, 1'b0);
      regular(2, 0);
    end

    // Missing strobes, single and several in a row
    for (int unsigned missing = 1; missing <= 3; missing++) begin
      for (int unsigned i = 0; i < missing * PHASES; i++) port_cycle(1'b1, 1'b0);
      regular(2, 0);
    end

    // Reset in mid-run, then a strobe in the first cycle after it
    regular(4, 0);
    for (int unsigned i = 0; i < 4; i++) port_cycle(1'b1, 1'b0);
    reset_for(3);
    regular(3, 0);

    // Random strobe streams with occasional resets
    for (int unsigned i = 0; i < 30000; i++) begin
      int unsigned pick;
      pick = $urandom % 1000;
      if (pick < 3) begin
        port_cycle(1'b0, 1'b0);
      end else if (pick < 40) begin
        port_cycle(1'b1, 1'b1);
      end else begin
        port_cycle(1'b1, (model_phase == PHASES - 1) && (pick < 990));
      end
    end
    port_cycle(1'b1, 1'b0);

    if (strobe_errors_seen != strobe_errors_expected) begin
      errors++;
      $error("tb_timing seed %0d: strobe errors expected %0d seen %0d", seed,
             strobe_errors_expected, strobe_errors_seen);
    end
    if (errors != 0 || checks < 30000) begin
      $fatal(1, "tb_timing seed %0d: %0d errors in %0d checks", seed, errors, checks);
    end
    $display("tb_timing seed %0d: %0d checks, %0d strobe errors", seed, checks, strobe_errors_seen);
    $display("PASS");
    $finish;
  end

endmodule
