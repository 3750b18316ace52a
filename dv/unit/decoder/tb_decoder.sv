// Unit testbench of the command decoder against a nibble-level model
// verilator lint_off UNUSEDSIGNAL
// The model helpers take whole ints and use only some of their bits.


module tb_decoder;
  import sgr_pkg::*;

  localparam int HALF_PERIOD = 1389;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Symbol table as the specification gives it
  localparam bit [7:0] SYM[32] = '{
      8'h2B,
      8'h2D,
      8'h33,
      8'h35,
      8'h36,
      8'h4B,
      8'h4D,
      8'h53,
      8'h56,
      8'h59,
      8'h5A,
      8'h65,
      8'h66,
      8'h69,
      8'h6A,
      8'h6C,
      8'h93,
      8'h95,
      8'h96,
      8'h99,
      8'h9A,
      8'hA5,
      8'hA6,
      8'hA9,
      8'hAC,
      8'hB2,
      8'hB4,
      8'hC9,
      8'hCA,
      8'hCC,
      8'hD2,
      8'hD4
  };

  localparam int V_NOOP = 0;
  localparam int V_SYNC = 16;
  localparam int V_BCR = 17;
  localparam int V_ECR = 18;
  localparam int V_CLEAR = 19;
  localparam int V_WRITE = 20;
  localparam int V_READ = 21;
  localparam int V_INJECT = 22;
  localparam int V_GPULSE = 23;
  localparam int V_CONT0 = 24;
  localparam int V_SYNC2 = 31;

  logic clk;
  logic rst_n = 1'b0;
  logic [3:0] cmd_data = '0;
  logic cmd_valid = 1'b0;
  timing_t timing = '0;

  logic frame_valid;
  frame_cmd_t frame;
  reg_cmd_t reg_cmd;
  logic gpulse_valid;
  logic [4:0] gpulse_targets;
  logic locked;
  logic cmd_error;
  logic lock_loss;

  sgr_cmd_decoder dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cmd_data      (cmd_data),
      .i_cmd_valid     (cmd_valid),
      .i_timing        (timing),
      .o_frame_valid   (frame_valid),
      .o_frame         (frame),
      .o_reg_cmd       (reg_cmd),
      .o_gpulse_valid  (gpulse_valid),
      .o_gpulse_targets(gpulse_targets),
      .o_locked        (locked),
      .o_cmd_error     (cmd_error),
      .o_lock_loss     (lock_loss)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Run state
  int unsigned seed;
  int nib_phase;
  longint cyc;
  int errors = 0;

  // Port-side timing of the current cycle
  bit port_running = 0;
  longint port_bx = 0;
  int port_phase = 0;
  int free_phase = 0;
  bit rst_prev = 0;
  bit run_pending = 0;

  // Nibble queue of the link
  bit [3:0] nib_q[$];
  bit have_prev_nib = 0;
  bit [3:0] prev_nib;
  longint prev_nib_bx;

  // Expected outputs per cycle
  typedef struct {
    bit fv;
    frame_cmd_t fr;
    bit wr;
    bit rd;
    bit [4:0] addr;
    bit [15:0] data;
    bit gp;
    bit [4:0] gpt;
    bit ll;
  } exp_t;
  exp_t exp_out[longint];
  int exp_err[longint];
  bit exp_locked = 0;
  bit lock_change_val[longint];

  // Scenario counters seen at the outputs
  int seen_triggers = 0;
  int seen_frames = 0;
  int seen_errors = 0;
  int seen_losses = 0;
  int seen_writes = 0;

  // Model state
  bit [15:0] m_window;
  longint m_bxh[3];
  longint m_count;
  bit m_locked;
  int m_align;
  int m_sc[4];
  int m_bad;
  int m_slip;
  bit m_wopen;
  int m_wnext;
  bit [4:0] m_waddr;
  bit [15:0] m_wdata;

  function automatic void lookup(input bit [7:0] code, output bit ok, output int value);
    ok = 0;
    value = 0;
    for (int v = 0; v < 32; v++) begin
      if (SYM[v] == code) begin
        ok = 1;
        value = v;
      end
    end
  endfunction

  function automatic void model_reset();
    m_window = '0;
    foreach (m_bxh[i]) m_bxh[i] = 0;
    m_count  = 0;
    m_locked = 0;
    m_align  = 0;
    foreach (m_sc[i]) m_sc[i] = 0;
    m_bad   = 0;
    m_slip  = 0;
    m_wopen = 0;
    m_wnext = 0;
    m_waddr = '0;
    m_wdata = '0;
  endfunction

  // One nibble taken by the decoder, decoded in cycle d
  function automatic void model_nibble(input bit [3:0] nib, input longint bx, input longint d);
    bit [15:0] fr;
    int pos;
    longint bx0;
    bit f_ok, s_ok;
    int fv, sv;
    bit   bad;
    bit   passes;
    bit   loss;
    int   errs;
    exp_t e;

    fr = {m_window[11:0], nib};
    pos = int'(m_count % 4);
    bx0 = m_bxh[2];
    m_window = fr;
    m_bxh[2] = m_bxh[1];
    m_bxh[1] = m_bxh[0];
    m_bxh[0] = bx;
    m_count++;
    lookup(fr[15:8], f_ok, fv);
    lookup(fr[7:0], s_ok, sv);
    bad = !f_ok || !s_ok || (fv >= 28) || (fv == V_SYNC && sv != V_SYNC2);

    if (!m_locked) begin
      if (!bad && fv == V_SYNC) begin
        m_sc[pos]++;
        if (m_sc[pos] == 32) begin
          m_locked = 1;
          m_align  = pos;
          foreach (m_sc[i]) m_sc[i] = 0;
          m_bad = 0;
          m_slip = 0;
          lock_change_val[d+2] = 1;
        end
      end else if (bad) begin
        m_sc[pos] = 0;
      end
      return;
    end
    if (pos != m_align) return;

    e = '{default: '0};
    e.fv = 1;
    e.fr.bx = bx_t'(bx0);
    errs = 0;
    loss = 0;
    if (bad) begin
      m_bad++;
      if (m_bad == 8) loss = 1;
    end else begin
      m_bad = 0;
    end
    if (!bad && fv == V_SYNC) m_slip = 0;
    else if (f_ok && fv == V_SYNC2) begin
      m_slip++;
      if (m_slip == 8) loss = 1;
    end

    passes = !bad && (fv <= V_SYNC || (fv >= V_CONT0 && fv <= V_CONT0 + 3 && m_wopen &&
                                       fv - V_CONT0 == m_wnext && sv < 16));
    if (m_wopen && !passes) begin
      errs++;
      m_wopen = 0;
    end
    if (bad) begin
      errs++;
    end else if (fv >= 1 && fv <= 15) begin
      e.fr.trig_pattern = 4'(fv);
      e.fr.trig_tag = 4'(sv);
      e.fr.bcr = sv[4];
    end else if (fv == V_BCR) e.fr.bcr = 1;
    else if (fv == V_ECR) e.fr.ecr = 1;
    else if (fv == V_CLEAR) e.fr.clear = 1;
    else if (fv == V_INJECT) e.fr.inject = 1;
    else if (fv == V_WRITE) begin
      m_wopen = 1;
      m_wnext = 0;
      m_waddr = 5'(sv);
      m_wdata = '0;
    end else if (fv == V_READ) begin
      e.rd   = 1;
      e.addr = 5'(sv);
    end else if (fv == V_GPULSE) begin
      e.gp  = 1;
      e.gpt = 5'(sv);
    end else if (fv >= V_CONT0 && fv <= V_CONT0 + 3) begin
      if (m_wopen && fv - V_CONT0 == m_wnext && sv < 16) begin
        m_wdata = {m_wdata[11:0], 4'(sv)};
        m_wnext++;
        if (m_wnext == 4) begin
          e.wr = 1;
          e.addr = m_waddr;
          e.data = m_wdata;
          m_wopen = 0;
        end
      end else begin
        errs++;
      end
    end
    if (loss) begin
      m_locked = 0;
      foreach (m_sc[i]) m_sc[i] = 0;
      m_wopen = 0;
      m_bad = 0;
      m_slip = 0;
      e.ll = 1;
      lock_change_val[d+2] = 0;
    end
    exp_out[d+1] = e;
    if (errs >= 1) exp_err[d+1] = 1;
    if (errs >= 2) exp_err[d+2] = 1;
  endfunction

  // Frame helpers
  function automatic void push_raw(input bit [7:0] b1, input bit [7:0] b2);
    nib_q.push_back(b1[7:4]);
    nib_q.push_back(b1[3:0]);
    nib_q.push_back(b2[7:4]);
    nib_q.push_back(b2[3:0]);
  endfunction

  function automatic void push_frame(input int fv, input int sv);
    push_raw(SYM[fv], SYM[sv]);
  endfunction

  function automatic void push_syncs(input int n);
    repeat (n) push_frame(V_SYNC, V_SYNC2);
  endfunction

  function automatic void push_write(input int addr, input bit [15:0] data);
    push_frame(V_WRITE, addr);
    for (int k = 0; k < 4; k++) push_frame(V_CONT0 + k, int'(data[15-4*k-:4]));
  endfunction

  // A frame with one to three bits of the 16 flipped (an odd count is always bad)
  function automatic void push_corrupt(input int fv, input int sv, input int bit_pos);
    bit [15:0] fr;
    fr = {SYM[fv], SYM[sv]};
    fr[bit_pos] = ~fr[bit_pos];
    push_raw(fr[15:8], fr[7:0]);
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("decoder seed=%0d phase=%0d cycle=%0d: %s", seed, nib_phase, cyc, what);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Checker: compare the registered outputs of this cycle
  task automatic check_outputs();
    exp_t e;
    bit   ee;
    e = '{default: '0};
    if (exp_out.exists(cyc)) e = exp_out[cyc];
    ee = exp_err.exists(cyc);
    if (exp_out.exists(cyc)) exp_out.delete(cyc);
    if (ee) exp_err.delete(cyc);
    if (lock_change_val.exists(cyc)) begin
      exp_locked = lock_change_val[cyc];
      lock_change_val.delete(cyc);
    end
    if (frame_valid !== e.fv) fail($sformatf("frame_valid exp %0b seen %0b", e.fv, frame_valid));
    else if (e.fv && frame !== e.fr) fail($sformatf("frame exp %p seen %p", e.fr, frame));
    if (reg_cmd.wr_valid !== e.wr || reg_cmd.rd_valid !== e.rd)
      fail($sformatf(
           "reg_cmd wr/rd exp %0b%0b seen %0b%0b", e.wr, e.rd, reg_cmd.wr_valid, reg_cmd.rd_valid));
    else if ((e.wr || e.rd) && reg_cmd.addr !== e.addr)
      fail($sformatf("reg addr exp %0h seen %0h", e.addr, reg_cmd.addr));
    else if (e.wr && reg_cmd.data !== e.data)
      fail($sformatf("reg data exp %0h seen %0h", e.data, reg_cmd.data));
    if (gpulse_valid !== e.gp) fail($sformatf("gpulse exp %0b seen %0b", e.gp, gpulse_valid));
    else if (e.gp && gpulse_targets !== e.gpt)
      fail($sformatf("gpulse targets exp %0h seen %0h", e.gpt, gpulse_targets));
    if (lock_loss !== e.ll) fail($sformatf("lock_loss exp %0b seen %0b", e.ll, lock_loss));
    if (cmd_error !== ee) fail($sformatf("cmd_error exp %0b seen %0b", ee, cmd_error));
    if (locked !== exp_locked) fail($sformatf("locked exp %0b seen %0b", exp_locked, locked));
    if (frame_valid) begin
      seen_frames++;
      if (frame.trig_pattern != 0) seen_triggers += $countones(frame.trig_pattern);
    end
    if (cmd_error) seen_errors++;
    if (lock_loss) seen_losses++;
    if (reg_cmd.wr_valid) seen_writes++;
  endtask

  // One cycle of stimulus, driven just after the rising edge
  bit rst_req = 0;
  bit checking = 0;

  task automatic drive_cycle();
    // Outputs of this cycle first, then inputs
    if (checking) check_outputs();
    else if (cyc > 2) checking = 1;

    // The nibble of the previous cycle is taken if the decoder was out of
    // reset then and now and its crossing was running
    if (have_prev_nib && rst_prev && !rst_req) model_nibble(prev_nib, prev_nib_bx, cyc);
    have_prev_nib = 0;

    // Reset: the DUT clears at the end of this cycle
    if (rst_req) begin
      model_reset();
      for (longint k = cyc + 1; k <= cyc + 4; k++) begin
        exp_out.delete(k);
        exp_err.delete(k);
        lock_change_val.delete(k);
      end
      lock_change_val[cyc+1] = 0;
    end

    // Timing of the previous port cycle
    timing.running <= port_running;
    timing.bx_start <= port_running && (port_phase == 0);
    timing.phase <= phase_t'(port_phase);
    timing.bx <= bx_t'(port_bx);

    // Advance the port cycle: the crossing count starts at the first
    // strobe after reset is released
    free_phase = (free_phase + 1) % PHASES;
    if (rst_req) begin
      port_running = 0;
      run_pending  = 1;
    end else if (run_pending && free_phase == 0) begin
      port_running = 1;
      run_pending = 0;
      port_bx = 0;
      port_phase = 0;
    end else if (port_running) begin
      port_phase = (port_phase + 1) % PHASES;
      if (port_phase == 0) port_bx++;
    end
    rst_n <= !rst_req;
    rst_prev = !rst_req;

    // Nibble of this port cycle
    if (port_running && free_phase == nib_phase && !rst_req) begin
      if (nib_q.size() == 0) push_frame(V_NOOP, 0);
      prev_nib = nib_q.pop_front();
      prev_nib_bx = port_bx;
      have_prev_nib = 1;
      cmd_valid <= 1'b1;
      cmd_data  <= prev_nib;
    end else begin
      cmd_valid <= 1'b0;
      cmd_data  <= 4'($urandom);
    end
  endtask

  initial begin
    cyc = 0;
    forever begin
      @(posedge clk);
      cyc++;
      #1;
      drive_cycle();
      if (cyc > WATCHDOG_CYCLES) $fatal(1, "decoder seed=%0d: watchdog at cycle %0d", seed, cyc);
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic drain();
    while (nib_q.size() != 0) wait_cycles(1);
    wait_cycles(4 * PHASES + 4);
  endtask

  task automatic do_reset(input int cycles);
    rst_req = 1;
    wait_cycles(cycles);
    rst_req = 0;
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) fail(what);
  endtask

  // Lock from reset with a given number of leading junk nibbles
  task automatic lock_at(input int junk);
    int frames_before;
    nib_q.delete();
    do_reset(3);
    for (int i = 0; i < junk; i++) nib_q.push_back(4'($urandom));
    push_syncs(31);
    drain();
    expect_true(!locked, $sformatf("locked after 31 syncs, junk %0d", junk));
    push_syncs(1);
    drain();
    expect_true(locked, $sformatf("not locked after 32 syncs, junk %0d", junk));
    frames_before = seen_frames;
    push_frame(V_NOOP, 3);
    drain();
    expect_true(seen_frames > frames_before, "first frame after lock not seen");
  endtask

  // Every frame kind, every pattern and second value
  task automatic test_frame_kinds();
    int trig_before;
    for (int p = 1; p < 16; p++) begin
      for (int s = 0; s < 32; s += 5) push_frame(p, s);
    end
    push_frame(V_BCR, 7);
    push_frame(V_ECR, 9);
    push_frame(V_CLEAR, 1);
    push_frame(V_INJECT, 30);
    for (int a = 0; a < 32; a++) push_frame(V_READ, a);
    for (int t = 0; t < 32; t++) push_frame(V_GPULSE, t);
    push_frame(V_NOOP, 31);
    trig_before = seen_triggers;
    push_frame(15, 5);
    push_frame(15, 16 + 10);
    drain();
    expect_true(seen_triggers >= trig_before + 8, "four-trigger frames lost");
  endtask

  // Single-bit errors at every bit of every frame kind
  task automatic test_bit_errors();
    int trig_before;
    int err_before;
    int kinds[13] = '{
        V_NOOP,
        1,
        15,
        V_SYNC,
        V_BCR,
        V_ECR,
        V_CLEAR,
        V_WRITE,
        V_READ,
        V_INJECT,
        V_GPULSE,
        V_CONT0,
        V_CONT0 + 3
    };
    trig_before = seen_triggers;
    err_before  = seen_errors;
    foreach (kinds[k]) begin
      for (int b = 0; b < 16; b++) begin
        push_corrupt(kinds[k], (kinds[k] == V_SYNC) ? V_SYNC2 : 5, b);
        push_syncs(1);
      end
    end
    drain();
    expect_true(seen_triggers == trig_before, "corrupted frame produced a trigger");
    expect_true(seen_errors == err_before + $size(kinds) * 16, $sformatf(
                "bit errors counted %0d, expected %0d", seen_errors - err_before, $size(kinds) * 16
                ));
    expect_true(locked, "lock lost during bit-error test");
  endtask

  // Loss after 8 bad frames, not after 7, and relock
  task automatic test_bad_loss();
    int losses_before;
    losses_before = seen_losses;
    for (int i = 0; i < 7; i++) push_corrupt(1, 2, i);
    push_frame(V_NOOP, 0);
    for (int i = 0; i < 7; i++) push_corrupt(V_SYNC, V_SYNC2, i + 3);
    push_syncs(1);
    drain();
    expect_true(locked && seen_losses == losses_before, "lock lost after 7 bad frames");
    for (int i = 0; i < 8; i++) push_raw(8'h00, 8'hFF);
    drain();
    expect_true(!locked && seen_losses == losses_before + 1, "lock kept after 8 bad frames");
    push_syncs(32);
    push_frame(V_NOOP, 1);
    drain();
    expect_true(locked, "no relock after loss");
  endtask

  // Two-nibble slip with single syncs between triggers and no-ops
  task automatic test_slip();
    int losses_before;
    losses_before = seen_losses;
    for (int i = 0; i < 6; i++) begin
      push_syncs(1);
      push_frame(1 + (i % 15), i % 16);
      push_syncs(1);
      push_frame(V_NOOP, (i * 3) % 16);
    end
    drain();
    expect_true(locked && seen_losses == losses_before, "lock lost before the slip");
    nib_q.push_back(4'h9);
    nib_q.push_back(4'h3);
    for (int i = 0; i < 12; i++) begin
      push_syncs(1);
      push_frame(1 + (i % 15), i % 16);
      push_syncs(1);
      push_frame(V_NOOP, (i * 5) % 16);
    end
    drain();
    expect_true(seen_losses == losses_before + 1, "two-nibble slip did not lose lock");
    push_syncs(32);
    drain();
  endtask

  // Register writes with other frames between, and the ways to cut them
  task automatic test_writes();
    int writes_before;
    int err_before;
    writes_before = seen_writes;
    push_write(3, 16'hA5C3);
    push_frame(V_WRITE, 5);
    push_frame(7, 3);
    push_frame(V_CONT0, 1);
    push_syncs(1);
    push_frame(V_CONT0 + 1, 2);
    push_frame(V_NOOP, 0);
    push_frame(V_CONT0 + 2, 3);
    push_frame(15, 16 + 2);
    push_syncs(2);
    push_frame(V_CONT0 + 3, 4);
    drain();
    expect_true(seen_writes == writes_before + 2, "write with frames between not completed");
    err_before = seen_errors;
    push_frame(V_WRITE, 1);
    push_frame(V_CONT0, 1);
    push_frame(V_BCR, 0);
    push_frame(V_CONT0 + 1, 2);
    push_frame(V_WRITE, 2);
    push_frame(V_CONT0, 1);
    push_frame(V_CONT0 + 2, 1);
    push_frame(V_WRITE, 2);
    push_frame(V_CONT0, 16 + 1);
    push_frame(V_CONT0 + 3, 1);
    push_frame(V_WRITE, 4);
    push_corrupt(V_CONT0, 2, 9);
    push_frame(V_WRITE, 4);
    push_frame(V_READ, 4);
    push_frame(V_WRITE, 6);
    push_frame(V_WRITE, 7);
    push_write(7, 16'h1234);
    drain();
    expect_true(seen_writes == writes_before + 3, "cut-short write completed");
    expect_true(seen_errors == err_before + 12, $sformatf(
                "cut writes counted %0d errors, expected 12", seen_errors - err_before));
  endtask

  // Random frames with corruption and slips
  task automatic test_random(input int frames);
    for (int i = 0; i < frames; i++) begin
      int r;
      r = $urandom_range(99);
      if (r < 30) push_frame($urandom_range(1, 15), $urandom_range(31));
      else if (r < 45) push_syncs(1);
      else if (r < 55) push_frame(V_NOOP, $urandom_range(31));
      else if (r < 65) push_write($urandom_range(31), 16'($urandom));
      else if (r < 75) push_frame($urandom_range(V_BCR, V_GPULSE), $urandom_range(31));
      else if (r < 82) push_frame($urandom_range(V_CONT0, V_CONT0 + 3), $urandom_range(31));
      else if (r < 92) push_corrupt($urandom_range(27), $urandom_range(31), $urandom_range(15));
      else if (r < 94) push_raw(8'($urandom), 8'($urandom));
      else if (r < 96) repeat ($urandom_range(1, 3)) nib_q.push_back(4'($urandom));
      else push_syncs(34);
    end
    drain();
  endtask

  // Reset in the middle of a write and of the lock search, then a frame
  // starting in the first cycle after reset
  task automatic test_reset();
    push_frame(V_WRITE, 3);
    push_frame(V_CONT0, 1);
    push_frame(V_CONT0 + 1, 2);
    wait_cycles(4 * PHASES * 2 + 5);
    do_reset(2);
    nib_q.delete();
    push_syncs(32);
    push_frame(V_CONT0 + 2, 3);
    push_frame(V_CONT0 + 3, 4);
    push_frame(1, 1);
    drain();
    expect_true(locked, "no lock from a sync train starting right after reset");
    push_syncs(10);
    wait_cycles(4 * PHASES * 5 + 3);
    do_reset(1);
    push_syncs(32);
    push_frame(3, 3);
    drain();
    expect_true(locked, "no lock after reset during traffic");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%d", nib_phase)) nib_phase = 0;
    void'($urandom(seed));
    model_reset();
    rst_req = 1;
    wait_cycles(5);

    for (int junk = 0; junk < 4; junk++) lock_at(junk);
    lock_at(int'(seed % 4));
    test_frame_kinds();
    test_bit_errors();
    test_writes();
    test_bad_loss();
    test_slip();
    test_reset();
    test_random(3000);
    drain();

    if (errors != 0) $fatal(1, "decoder seed=%0d phase=%0d: %0d errors", seed, nib_phase, errors);
    $display("decoder seed=%0d phase=%0d: %0d frames, %0d triggers, %0d errors, %0d losses", seed,
             nib_phase, seen_frames, seen_triggers, seen_errors, seen_losses);
    $display("PASS");
    $finish;
  end

endmodule
