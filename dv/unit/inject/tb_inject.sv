// Unit testbench of injection timing, auto-trigger and self-trigger marks
// verilator lint_off UNUSEDSIGNAL
// The model helpers take whole ints and use only some of their bits.
// verilator lint_off WIDTHEXPAND
// Crossing arithmetic mixes int and longint on purpose.
module tb_inject;
  import sgr_pkg::*;

  localparam int HALF_PERIOD = 1389;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int MARK_WINDOW = 6;
  localparam longint CROSSING_CYCLES = PHASES;
  // Specification: a clear frame decoded in cycle d cancels a pending
  // injection whose port cycle is d + 11 or later
  localparam longint CLEAR_CUTOFF = 11;
  localparam longint CLEAR_CYCLES = CLEAR_CROSSINGS * PHASES;

  logic clk;
  logic rst_n;
  timing_t timing;
  logic frame_valid;
  frame_cmd_t frame;
  logic clear;
  inj_conf_t inj_conf;
  ctrl_reg_t ctrl;
  logic [15:0] selftrig_table;
  logic summary_valid;
  matrix_summary_t summary;
  logic inject;
  logic int_trig_valid;
  stamp_t int_trig_stamp;

  sgr_inject dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_timing        (timing),
      .i_frame_valid   (frame_valid),
      .i_frame         (frame),
      .i_clear         (clear),
      .i_inj_conf      (inj_conf),
      .i_ctrl          (ctrl),
      .i_selftrig_table(selftrig_table),
      .i_summary_valid (summary_valid),
      .i_summary       (summary),
      .o_inject        (inject),
      .o_int_trig_valid(int_trig_valid),
      .o_int_trig_stamp(int_trig_stamp)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  int unsigned seed;
  longint cyc;
  int errors = 0;

  // Port timing: crossing 0 starts at run_start
  longint run_start;
  bit running = 0;

  // Stimulus requests, applied in the next driven cycle
  bit req_frame = 0;
  longint req_frame_bx;
  bit req_summary = 0;
  bit [3:0] req_hitor;
  longint req_summary_bx;
  bit req_clear = 0;
  bit req_clear_frame = 0;
  longint clear_from = -1;
  longint clear_until = -1;
  int summary_phase = -1;

  // Expected injections and marks
  longint exp_inject[$];
  typedef struct {
    int stamp;
    longint first;
    longint last;
  } mark_t;
  mark_t exp_marks[$];
  int seen_injects = 0;
  int seen_marks = 0;
  longint inj_busy_until = -1;

  function automatic longint port_crossing(input longint c);
    return (c - run_start) / CROSSING_CYCLES;
  endfunction

  function automatic longint cycle_of(input longint crossing, input int phase);
    return run_start + crossing * CROSSING_CYCLES + phase;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("inject seed=%0d cycle=%0d: %s", seed, cyc, what);
  endfunction

  // Model of an injection frame seen in this cycle
  function automatic void model_frame(input longint bx);
    int delay;
    int phase;
    longint target;
    longint x;
    delay = (int'(inj_conf.delay) < 4) ? 4 : int'(inj_conf.delay);
    phase = (int'(inj_conf.phase) > 8) ? 8 : int'(inj_conf.phase);
    target = bx + 3 + delay;
    x = cycle_of(target, phase);
    if (cyc - 1 < inj_busy_until) return;
    inj_busy_until = x;
    exp_inject.push_back(x - (FANOUT_DELAY + 1));
    if (ctrl.autotrig_enable)
      exp_marks.push_back('{int'(target % 1024), x - FANOUT_DELAY - 3, x + MARK_WINDOW});
  endfunction

  // Model of a clear frame decoded in cycle d: later injections are cancelled
  // with their marks, earlier ones fire
  function automatic void model_clear_frame(input longint d);
    for (int i = exp_inject.size() - 1; i >= 0; i--) begin
      longint port;
      port = exp_inject[i] + FANOUT_DELAY + 1;
      if (port >= d + CLEAR_CUTOFF) begin
        for (int m = exp_marks.size() - 1; m >= 0; m--)
        if (exp_marks[m].first == port - FANOUT_DELAY - 3) exp_marks.delete(m);
        exp_inject.delete(i);
        inj_busy_until = -1;
      end
    end
  endfunction

  // Checks of this cycle's outputs
  task automatic check_outputs();
    if (inject) begin
      seen_injects++;
      if (exp_inject.size() == 0) fail("unexpected injection strobe");
      else if (exp_inject[0] != cyc)
        fail($sformatf("injection strobe expected in cycle %0d", exp_inject[0]));
      if (exp_inject.size() != 0) void'(exp_inject.pop_front());
    end else if (exp_inject.size() != 0 && exp_inject[0] < cyc) begin
      fail($sformatf("injection strobe missing in cycle %0d", exp_inject[0]));
      void'(exp_inject.pop_front());
    end
    if (int_trig_valid) begin
      int hit;
      seen_marks++;
      hit = -1;
      foreach (exp_marks[i]) begin
        if (hit < 0 && exp_marks[i].stamp == int'(int_trig_stamp) && cyc >= exp_marks[i].first &&
            cyc <= exp_marks[i].last)
          hit = i;
      end
      if (hit < 0) fail($sformatf("unexpected mark of stamp %0d", int_trig_stamp));
      else exp_marks.delete(hit);
    end
    foreach (exp_marks[i]) begin
      if (exp_marks[i].last < cyc) begin
        fail($sformatf("mark of stamp %0d missing", exp_marks[i].stamp));
        exp_marks.delete(i);
        break;
      end
    end
  endtask

  // One cycle of stimulus, just after the rising edge
  longint prev_bx;
  int prev_phase;
  bit prev_running = 0;
  task automatic drive_cycle();
    longint crossing;
    int phase;
    bit now_running;
    if (rst_n) check_outputs();

    timing.running <= prev_running;
    timing.bx_start <= prev_running && prev_phase == 0;
    timing.phase <= phase_t'(prev_phase);
    timing.bx <= bx_t'(prev_bx);
    now_running = running && cyc >= run_start;
    crossing = now_running ? port_crossing(cyc) : 0;
    phase = now_running ? int'((cyc - run_start) % CROSSING_CYCLES) : 0;
    prev_bx = crossing;
    prev_phase = phase;
    prev_running = now_running;

    frame_valid <= 1'b0;
    frame <= '0;
    if (req_frame) begin
      frame_valid <= 1'b1;
      frame.bx <= bx_t'(req_frame_bx);
      frame.inject <= 1'b1;
      frame.trig_pattern <= 4'($urandom);
      if (!clear) model_frame(req_frame_bx);
      req_frame = 0;
    end else if (req_clear_frame) begin
      // The trigger control raises its clear two cycles after the frame
      frame_valid <= 1'b1;
      frame.bx <= bx_t'(crossing - 3);
      frame.clear <= 1'b1;
      model_clear_frame(cyc - 1);
      clear_from = cyc + 2;
      clear_until = clear_from + CLEAR_CYCLES;
      req_clear_frame = 0;
    end else if ($urandom_range(19) == 0) begin
      // Other frames never inject
      frame_valid <= 1'b1;
      frame.bx <= bx_t'(crossing);
      frame.bcr <= 1'($urandom);
      frame.trig_pattern <= 4'($urandom);
    end

    summary_valid <= 1'b0;
    summary <= '0;
    if (req_summary || (now_running && phase == summary_phase)) begin
      bit [3:0] h;
      longint sbx;
      h   = req_summary ? req_hitor : 4'($urandom);
      sbx = req_summary ? req_summary_bx : crossing - 3;
      summary_valid <= 1'b1;
      summary.stamp <= stamp_t'(sbx);
      summary.hitor <= h;
      summary.overflows <= 13'($urandom);
      if (!clear && ctrl.selftrig_enable && h != 0 && selftrig_table[h])
        exp_marks.push_back('{int'(sbx % 1024), cyc + 1, cyc + MARK_WINDOW});
      req_summary = 0;
    end

    clear <= req_clear || (cyc >= clear_from && cyc < clear_until);
    if (req_clear) begin
      exp_inject.delete();
      exp_marks.delete();
      inj_busy_until = -1;
    end
  endtask

  initial begin
    cyc = 0;
    forever begin
      @(posedge clk);
      cyc++;
      #1;
      drive_cycle();
      if (cyc > WATCHDOG_CYCLES) $fatal(1, "inject seed=%0d: watchdog at cycle %0d", seed, cyc);
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  // Wait until port cycle (crossing, phase) is being driven
  task automatic wait_until(input longint c);
    while (cyc < c) wait_cycles(1);
  endtask

  // An injection frame as the decoder delivers it: n3 in crossing c0 + 3 at
  // the nibble phase, o_frame two cycles later
  task automatic send_inject(input int nib_phase);
    longint c0;
    c0 = port_crossing(cyc) + 1;
    wait_until(cycle_of(c0 + 3, nib_phase) + 1);
    req_frame = 1;
    req_frame_bx = c0;
    wait_cycles(1);
  endtask

  task automatic settle();
    wait_cycles(300 * PHASES);
  endtask

  // All phases and several delays, auto-trigger on and off
  task automatic test_timing();
    int delays[8] = '{0, 1, 3, 4, 5, 17, 100, 255};
    int start_count;
    start_count = seen_injects;
    for (int p = 0; p < 16; p++) begin
      foreach (delays[d]) begin
        inj_conf.phase <= 4'(p);
        inj_conf.delay <= 8'(delays[d]);
        ctrl.autotrig_enable <= 1'(p + d);
        wait_cycles(1);
        send_inject(int'((p + d) % PHASES));
        wait_cycles((delays[d] + 8) * PHASES);
      end
    end
    settle();
    if (seen_injects != start_count + 16 * 8) fail("injection count");
  endtask

  // A second injection while one is pending, and the exact boundary
  task automatic test_pending();
    longint c0;
    longint x;
    int start_count;
    start_count = seen_injects;
    inj_conf.phase <= 4'd5;
    inj_conf.delay <= 8'd20;
    ctrl.autotrig_enable <= 1'b1;
    wait_cycles(1);
    send_inject(2);
    wait_cycles(5 * PHASES);
    send_inject(7);
    settle();
    if (seen_injects != start_count + 1) fail("second injection while pending was not ignored");

    // Frames in the injection cycle and in the one after
    for (int offset = 0; offset < 2; offset++) begin
      start_count = seen_injects;
      c0 = port_crossing(cyc) + 1;
      x = cycle_of(c0 + 3 + 20, 5);
      send_inject(0);
      wait_until(x - 1 + offset);
      req_frame = 1;
      req_frame_bx = port_crossing(cyc) - 2;
      wait_until(x + offset);
      wait_cycles(1);
      settle();
      if (seen_injects != start_count + 1 + offset)
        fail($sformatf(
             "frame at injection cycle + %0d: %0d strobes", offset, seen_injects - start_count));
    end
  endtask

  // Truth table with every index and both enables
  task automatic test_selftrig();
    int start_count;
    summary_phase = -1;
    for (int en = 0; en < 2; en++) begin
      for (int t = 0; t < 4; t++) begin
        selftrig_table <= (t == 0) ? 16'hFFFF : (t == 1) ? 16'h0001 : 16'($urandom);
        ctrl.selftrig_enable <= 1'(en);
        wait_cycles(1);
        for (int h = 0; h < 16; h++) begin
          start_count = seen_marks;
          req_summary = 1;
          req_hitor = 4'(h);
          req_summary_bx = port_crossing(cyc) + h;
          wait_cycles(PHASES);
          if (seen_marks != start_count + ((en == 1 && h != 0 && selftrig_table[h]) ? 1 : 0))
            fail($sformatf("self-trigger en=%0d h=%0d table=%04h", en, h, selftrig_table));
        end
      end
    end
  endtask

  // Injection marks and self-trigger marks competing for one cycle
  task automatic test_collision();
    selftrig_table <= 16'hFFFE;
    ctrl.selftrig_enable <= 1'b1;
    ctrl.autotrig_enable <= 1'b1;
    inj_conf.delay <= 8'd6;
    for (int sp = 0; sp < PHASES; sp++) begin
      for (int p = 0; p < PHASES; p++) begin
        summary_phase = sp;
        inj_conf.phase <= 4'(p);
        wait_cycles(1);
        send_inject(int'(($urandom) % PHASES));
        wait_cycles(12 * PHASES);
      end
    end
    summary_phase = -1;
    settle();
  endtask

  // Clear drops a pending injection
  task automatic test_clear();
    int start_count;
    inj_conf.delay <= 8'd30;
    inj_conf.phase <= 4'd3;
    ctrl.autotrig_enable <= 1'b1;
    start_count = seen_injects;
    send_inject(4);
    wait_cycles(10 * PHASES);
    req_clear = 1;
    wait_cycles(1);
    req_clear = 0;
    settle();
    if (seen_injects != start_count) fail("clear did not drop the pending injection");
    send_inject(1);
    settle();
    if (seen_injects != start_count + 1) fail("no injection after clear");
  endtask

  // A clear frame decoded in cycle d, swept across the cut-off: the pending
  // injection in port cycle d + k fires for k up to 10 and is cancelled from 11
  task automatic test_clear_cutoff();
    longint c0;
    longint x;
    int start_count;
    int start_marks;
    bit fires;
    inj_conf.delay <= 8'd12;
    ctrl.autotrig_enable <= 1'b1;
    for (longint k = CLEAR_CUTOFF - 5; k <= CLEAR_CUTOFF + 5; k++) begin
      inj_conf.phase <= 4'(k % PHASES);
      wait_cycles(1);
      start_count = seen_injects;
      start_marks = seen_marks;
      c0 = port_crossing(cyc) + 1;
      x = cycle_of(c0 + 3 + 12, int'(k % PHASES));
      send_inject(int'(k % PHASES));
      wait_until(x - k);
      req_clear_frame = 1;
      wait_until(x + 2);
      while (cyc < clear_until) wait_cycles(1);
      settle();
      fires = (k < CLEAR_CUTOFF);
      if (seen_injects != start_count + int'(fires) || seen_marks != start_marks + int'(fires))
        fail($sformatf(
             "clear frame %0d cycles before the injection: %0d strobes, %0d marks",
             k,
             seen_injects - start_count,
             seen_marks - start_marks
             ));
    end
  endtask

  // Reset with an injection pending
  task automatic test_reset();
    int start_count;
    inj_conf.delay <= 8'd40;
    send_inject(3);
    wait_cycles(5 * PHASES);
    rst_n <= 1'b0;
    running = 0;
    exp_inject.delete();
    exp_marks.delete();
    inj_busy_until = -1;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    run_start = cyc + 1;
    running = 1;
    start_count = seen_injects;
    send_inject(0);
    settle();
    if (seen_injects != start_count + 1) fail("no injection after reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    timing = '0;
    frame_valid = 1'b0;
    frame = '0;
    clear = 1'b0;
    inj_conf = '0;
    ctrl = '0;
    selftrig_table = '0;
    summary_valid = 1'b0;
    summary = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(1);
    run_start = cyc + 1 + $urandom_range(8);
    running   = 1;
    wait_cycles(20);

    test_timing();
    test_pending();
    test_selftrig();
    test_collision();
    test_clear();
    test_clear_cutoff();
    test_reset();
    settle();
    if (exp_inject.size() != 0 || exp_marks.size() != 0) fail("expected output never came");
    if (errors != 0) $fatal(1, "inject seed=%0d: %0d errors", seed, errors);
    $display("inject seed=%0d: %0d injections, %0d marks", seed, seen_injects, seen_marks);
    $display("PASS");
    $finish;
  end

endmodule
