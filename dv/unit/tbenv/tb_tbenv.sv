// Self-test of the clock model, command BFM and lane receiver

// Monitors update their state with blocking assignments at the clock edge,
// and the expected values mix 32-bit counts with 64-bit cycles and crossings,
// all of which fit.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_tbenv;
  timeunit 1ps;
  timeprecision 1ps;
  import sgr_tb_pkg::*;

  parameter int unsigned N_LANES = 4;
  parameter int unsigned STROBE_OFFSET = 0;
  parameter int unsigned FINE_W = 4;

  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned PHASES = 9;
  localparam int unsigned SYNC_FIRST = 16;
  localparam int unsigned SYNC_SECOND = 31;

  // Run settings
  int unsigned seed = 1;
  int unsigned active = N_LANES;
  int unsigned service_ratio = 16;
  int unsigned n_events = 1000;
  bit skew_on = 1'b1;
  int unsigned failures = 0;

  logic rst_n;
  logic clk;
  logic bx_strobe;
  longint unsigned cycle;
  longint crossing;
  int unsigned phase;
  logic [3:0] cmd_data;
  logic cmd_valid;
  logic [N_LANES*8-1:0] lane_data;

  sgr_pll_model #(
    .STROBE_OFFSET(STROBE_OFFSET)
  ) u_pll (
    .i_rst_n(rst_n),
    .o_clk(clk),
    .o_bx_strobe(bx_strobe),
    .o_cycle(cycle),
    .o_crossing(crossing),
    .o_phase(phase)
  );

  sgr_cmd_bfm u_cmd (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cycle(cycle),
    .i_crossing(crossing),
    .i_phase(phase),
    .o_cmd_data(cmd_data),
    .o_cmd_valid(cmd_valid)
  );

  tb_link_tx #(
    .N_LANES(N_LANES)
  ) u_tx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .o_lane_data(lane_data)
  );

  sgr_lane_rx #(
    .N_LANES(N_LANES),
    .FINE_W (FINE_W)
  ) u_rx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_lane_data(lane_data),
    .i_cycle(cycle)
  );

  function automatic void fail(input string message);
    failures++;
    $error("tbenv N_LANES=%0d active=%0d offset=%0d seed=%0d cycle=%0d: %s", N_LANES, active, STROBE_OFFSET, seed,
           cycle, message);
  endfunction

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 2778);
    $fatal(1, "tbenv seed=%0d: watchdog after %0d cycles", seed, WATCHDOG_CYCLES);
  end

  // ---------------------------------------------------------------------------
  // Reset as driven, one value per cycle

  bit rst_history[longint unsigned];

  task automatic drive_reset(input bit value);
    @(posedge clk);
    #1;
    rst_n = value;
  endtask

  function automatic bit rst_of(input longint unsigned c);
    return rst_history.exists(c) ? rst_history[c] : 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and crossing numbering

  bit pll_check = 1'b1;
  bit cmd_check = 1'b1;
  longint unsigned run_start = 0;
  longint unsigned first_strobe = 0;
  bit was_running = 1'b0;
  realtime last_edge = 0;
  longint unsigned last_cycle = 0;
  int unsigned pll_checked = 0;

  function automatic bit running_in(input longint unsigned c);
    return c > TB_RESET_DELAY && rst_of(c - TB_RESET_DELAY);
  endfunction

  always @(posedge clk) begin
    longint expected_crossing;
    int unsigned expected_phase;
    bit expected_strobe;

    if (last_edge != 0 && $realtime - last_edge != 2778) begin
      fail($sformatf("clock period %0t", $realtime - last_edge));
    end
    last_edge = $realtime;
    if (last_cycle != 0 && cycle != last_cycle + 1) begin
      fail($sformatf("cycle count %0d after %0d", cycle, last_cycle));
    end
    last_cycle = cycle;
    rst_history[cycle] = (rst_n === 1'b1);

    if (pll_check && cycle > 0) begin
      expected_strobe = (cycle % PHASES) == STROBE_OFFSET % PHASES;
      expected_phase = int'((cycle + PHASES - STROBE_OFFSET % PHASES) % PHASES);
      if (running_in(cycle) && !was_running) begin
        run_start = cycle;
        first_strobe = run_start + (longint'(STROBE_OFFSET % PHASES) - run_start % PHASES + PHASES) % PHASES;
      end
      was_running = running_in(cycle);
      if (!was_running || cycle < first_strobe) begin
        expected_crossing = -1;
      end else begin
        expected_crossing = longint'((cycle - first_strobe) / PHASES);
      end
      if (bx_strobe !== expected_strobe || phase != expected_phase || crossing != expected_crossing) begin
        fail($sformatf("pll: strobe %b phase %0d crossing %0d, expected %b %0d %0d", bx_strobe, phase, crossing,
                       expected_strobe, expected_phase, expected_crossing));
      end
      pll_checked++;
    end
  end

  // Reset released in each of the nine strobe phases, with pulses of 1 to 3 cycles
  task automatic test_pll();
    int unsigned releases;
    releases = 0;
    for (int offset = 0; offset < PHASES; offset++) begin
      drive_reset(1'b0);
      repeat (offset % 3) drive_reset(1'b0);
      while (((cycle + 1) + PHASES - STROBE_OFFSET % PHASES) % PHASES != offset) begin
        drive_reset(1'b0);
      end
      drive_reset(1'b1);
      if ((cycle + PHASES - STROBE_OFFSET % PHASES) % PHASES != offset) begin
        fail("pll test released reset in the wrong phase");
      end
      releases++;
      repeat (20 + offset) @(posedge clk);
      if (crossing < 0) begin
        fail("pll: no crossing after reset release");
      end
    end

    // One-cycle reset pulse in mid-crossing
    drive_reset(1'b0);
    drive_reset(1'b1);
    repeat (30) @(posedge clk);
    if (releases != PHASES || pll_checked < 300) begin
      fail($sformatf("pll test ran %0d releases, %0d checked cycles", releases, pll_checked));
    end
  endtask

  // Strobe error tasks, with the numbering they give: a missing strobe leaves
  // the phase to wrap by itself, an extra strobe starts a crossing at once
  task automatic test_strobe_errors();
    longint crossing_before;
    int unsigned wait_cycles;

    pll_check = 1'b0;
    cmd_check = 1'b0;
    @(posedge clk);
    #1;
    wait_cycles = u_pll.cycles_to_next_strobe();
    u_pll.skip_strobe();
    crossing_before = crossing;
    repeat (wait_cycles) @(posedge clk);
    #1;
    if (bx_strobe !== 1'b0 || phase != 0 || crossing != crossing_before + 1) begin
      fail($sformatf("skip_strobe: strobe %b phase %0d crossing %0d after %0d", bx_strobe, phase, crossing,
                     crossing_before));
    end

    repeat (2) @(posedge clk);
    #1;
    crossing_before = crossing;
    u_pll.add_strobe(3);
    repeat (3) @(posedge clk);
    #1;
    if (bx_strobe !== 1'b1 || phase != 0 || crossing != crossing_before + 1) begin
      fail($sformatf("add_strobe: strobe %b phase %0d crossing %0d after %0d", bx_strobe, phase, crossing,
                     crossing_before));
    end

    wait_cycles = u_pll.cycles_to_next_strobe();
    u_pll.delay_strobe(4);
    repeat (wait_cycles) @(posedge clk);
    #1;
    if (bx_strobe !== 1'b0) begin
      fail("delay_strobe: strobe not delayed");
    end
    repeat (4) @(posedge clk);
    #1;
    if (bx_strobe !== 1'b1 || phase != 0) begin
      fail($sformatf("delay_strobe: strobe %b phase %0d four cycles late", bx_strobe, phase));
    end
    u_pll.delay_strobe(PHASES - 4);
    repeat (2 * PHASES) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Command link: symbol table from its rule, and a decoder written from the
  // specification that watches the wire

  int spec_value[256];
  bit [7:0] spec_symbol[32];

  function automatic int longest_run(input bit [7:0] b);
    int longest;
    int run;
    longest = 1;
    run = 1;
    for (int i = 6; i >= 0; i--) begin
      run = (b[i] == b[i+1]) ? run + 1 : 1;
      if (run > longest) begin
        longest = run;
      end
    end
    return longest;
  endfunction

  task automatic build_symbol_table();
    int n;
    n = 0;
    for (int b = 0; b < 256; b++) begin
      spec_value[b] = -1;
      if ($countones(8'(b)) == 4 && longest_run(8'(b)) <= 2 && b != 'h55 && b != 'hAA) begin
        if (n < 32) begin
          spec_symbol[n] = 8'(b);
          spec_value[b] = n;
        end
        n++;
      end
    end
    if (n != 32) begin
      fail($sformatf("symbol rule gives %0d bytes", n));
    end
    for (int v = 0; v < 32; v++) begin
      if (TB_SYMBOLS[v] != spec_symbol[v] || tb_symbol(v) != spec_symbol[v] || tb_symbol_value(spec_symbol[v]) != v)
        begin
        fail($sformatf("symbol %0d is %02h, the rule gives %02h", v, TB_SYMBOLS[v], spec_symbol[v]));
      end
      for (int w = 0; w < v; w++) begin
        if ($countones(spec_symbol[v] ^ spec_symbol[w]) < 2) begin
          fail($sformatf("symbols %0d and %0d closer than distance 2", v, w));
        end
      end
    end
    if (spec_symbol[SYNC_FIRST] != 8'h93 || spec_symbol[SYNC_SECOND] != 8'hD4 || spec_symbol[0] != 8'h2B ||
        spec_symbol[23] != 8'hA9) begin
      fail("symbol table differs from the specification's");
    end
    if (tb_symbol_value(8'h55) != -1 || tb_symbol_value(8'h2C) != -1) begin
      fail("tb_symbol_value accepts a byte outside the table");
    end
  endtask

  typedef struct {
    longint crossing;
    bit [15:0] bits;
    longint unsigned decode_cycle;
    int unsigned phase;
  } wire_frame_t;

  // Wire capture
  bit [3:0] nibbles[4];
  longint nibble_crossings[4];
  int unsigned nibble_phases[4];
  longint unsigned nibble_count = 0;
  longint last_nibble_crossing = -1;
  bit [15:0] wire_bits[longint];
  longint unsigned wire_decode[longint];
  int unsigned wire_phase[longint];
  int unsigned expect_nibble_phase = 0;
  bit phase_check = 1'b1;

  // Decoder state
  int unsigned sync_count[4];
  bit locked = 1'b0;
  int unsigned lock_alignment = 0;
  longint unsigned decoder_lock_cycle = 0;
  int unsigned bad_run = 0;
  int unsigned misaligned_run = 0;
  int unsigned lock_losses = 0;
  int unsigned bad_frames = 0;
  wire_frame_t acted[$];

  function automatic void decoder_restart();
    locked = 1'b0;
    for (int a = 0; a < 4; a++) begin
      sync_count[a] = 0;
    end
    bad_run = 0;
    misaligned_run = 0;
  endfunction

  function automatic void decode_frame(input int unsigned alignment, input wire_frame_t frame);
    int first;
    int second;
    bit bad;
    bit is_sync;

    first = spec_value[frame.bits[15:8]];
    second = spec_value[frame.bits[7:0]];
    is_sync = first == SYNC_FIRST && second == SYNC_SECOND;
    bad = first < 0 || second < 0 || first >= 28 || (first == SYNC_FIRST && second != SYNC_SECOND);
    if (!locked) begin
      if (is_sync) begin
        sync_count[alignment]++;
        if (sync_count[alignment] == 32) begin
          locked = 1'b1;
          lock_alignment = alignment;
          decoder_lock_cycle = frame.decode_cycle;
          bad_run = 0;
          misaligned_run = 0;
        end
      end else if (bad) begin
        sync_count[alignment] = 0;
      end
      return;
    end
    if (alignment != lock_alignment) begin
      return;
    end
    acted.push_back(frame);
    if (bad) begin
      bad_frames++;
    end
    bad_run = bad ? bad_run + 1 : 0;
    if (is_sync) begin
      misaligned_run = 0;
    end else if (first == SYNC_SECOND) begin
      misaligned_run++;
    end
    if (bad_run >= 8 || misaligned_run >= 8) begin
      lock_losses++;
      decoder_restart();
    end
  endfunction

  always @(posedge clk) begin
    wire_frame_t frame;
    if (crossing < 0) begin
      nibble_count = 0;
      last_nibble_crossing = -1;
      decoder_restart();
    end else if (cmd_valid === 1'b1) begin
      if (cmd_check && last_nibble_crossing >= 0 && crossing != last_nibble_crossing + 1) begin
        fail($sformatf("cmd: nibble in crossing %0d after one in crossing %0d", crossing, last_nibble_crossing));
      end
      if (cmd_check && phase_check && phase != expect_nibble_phase) begin
        fail($sformatf("cmd: nibble at phase %0d, expected %0d", phase, expect_nibble_phase));
      end
      last_nibble_crossing = crossing;
      for (int i = 0; i < 3; i++) begin
        nibbles[i] = nibbles[i+1];
        nibble_crossings[i] = nibble_crossings[i+1];
        nibble_phases[i] = nibble_phases[i+1];
      end
      nibbles[3] = cmd_data;
      nibble_crossings[3] = crossing;
      nibble_phases[3] = phase;
      nibble_count++;
      if (nibble_count >= 4) begin
        frame.crossing = nibble_crossings[0];
        frame.bits = {nibbles[0], nibbles[1], nibbles[2], nibbles[3]};
        frame.decode_cycle = cycle + 1;
        frame.phase = nibble_phases[0];
        wire_bits[frame.crossing] = frame.bits;
        wire_decode[frame.crossing] = frame.decode_cycle;
        wire_phase[frame.crossing] = frame.phase;
        decode_frame(int'(nibble_count % 4), frame);
      end
    end
  end

  // Log entries from log_start on, each against the wire and the frame table
  task automatic check_log(input int unsigned log_start, input int unsigned slip_nibbles);
    tb_frame_t entry;
    int first;
    int second;
    longint previous;
    longint gaps;
    gaps = 0;
    previous = -1;
    for (int i = log_start; i < u_cmd.log.size(); i++) begin
      entry = u_cmd.log[i];
      if (!wire_bits.exists(longint'(entry.crossing))) begin
        fail($sformatf("log entry %0d at crossing %0d never seen on the wire", i, entry.crossing));
        continue;
      end
      if (wire_bits[longint'(entry.crossing)] != {entry.first, entry.second} ||
          wire_decode[longint'(entry.crossing)] != entry.decode_cycle) begin
        fail($sformatf("log entry %0d: %04h decoded %0d, wire %04h decoded %0d", i, {entry.first, entry.second},
                       entry.decode_cycle, wire_bits[longint'(entry.crossing)],
                       wire_decode[longint'(entry.crossing)]));
      end
      if (previous >= 0) begin
        if (longint'(entry.crossing) < previous + 4) begin
          fail($sformatf("log entries at crossings %0d and %0d overlap", previous, entry.crossing));
        end
        gaps += longint'(entry.crossing) - previous - 4;
      end
      previous = longint'(entry.crossing);

      first = spec_value[entry.first];
      second = spec_value[entry.second];
      if (entry.corrupted || entry.kind == FR_RAW) begin
        continue;
      end
      case (entry.kind)
        FR_TRIGGER: begin
          if (first < 1 || first > 15 || 4'(first) != entry.pattern || second != int'({entry.bcr_flag, entry.tag}))
            begin
            fail($sformatf("trigger entry %0d: symbols %0d %0d for pattern %h tag %h bcr %b", i, first, second,
                           entry.pattern, entry.tag, entry.bcr_flag));
          end
        end
        FR_SYNC: if (first != SYNC_FIRST || second != SYNC_SECOND) fail("sync frame symbols");
        FR_NOOP: if (first != 0 || second < 0) fail("no-op frame symbols");
        FR_BCR: if (first != 17 || second < 0) fail("BCR frame symbols");
        FR_ECR: if (first != 18 || second < 0) fail("ECR frame symbols");
        FR_CLEAR: if (first != 19 || second < 0) fail("clear frame symbols");
        FR_WRREG: if (first != 20 || second < 0) fail("write frame symbols");
        FR_RDREG: if (first != 21 || second < 0) fail("read frame symbols");
        FR_INJECT: if (first != 22 || second < 0) fail("injection frame symbols");
        FR_GPULSE: if (first != 23 || second < 0) fail("global pulse frame symbols");
        FR_CONT: if (first < 24 || first > 27 || second < 0 || second > 15) fail("continuation frame symbols");
        default: fail("unknown frame kind in the log");
      endcase
    end
    if (gaps != longint'(slip_nibbles)) begin
      fail($sformatf("log has %0d crossings between frames, %0d nibbles were slipped", gaps, slip_nibbles));
    end
  endtask

  // Every frame kind once, in order
  task automatic test_frame_kinds();
    int unsigned start;
    tb_frame_kind_e kinds[$];
    int values[$];
    start = u_cmd.log.size();
    u_cmd.send_noop();
    u_cmd.send_bcr();
    u_cmd.send_ecr();
    u_cmd.send_clear();
    u_cmd.send_inject();
    u_cmd.send_gpulse(5'h15);
    u_cmd.send_write(5'h03, 16'hA5C3);
    u_cmd.send_read(5'h10);
    u_cmd.send_raw(8'h55, 8'h2B);
    u_cmd.send_trigger(4'hB, 4'h6, 1'b1);
    u_cmd.send_sync(2);
    u_cmd.wait_idle();
    while (start < u_cmd.log.size() && u_cmd.log[start].kind != FR_NOOP) start++;
    if (u_cmd.log.size() < start + 16) begin
      fail("frame kinds: frames missing from the log");
      return;
    end
    if (cycle < u_cmd.log[u_cmd.log.size()-1].decode_cycle) begin
      fail("wait_idle returned before the last frame was decoded");
    end
    kinds = '{FR_NOOP, FR_BCR, FR_ECR, FR_CLEAR, FR_INJECT, FR_GPULSE, FR_WRREG, FR_CONT, FR_CONT, FR_CONT, FR_CONT,
              FR_RDREG, FR_RAW, FR_TRIGGER, FR_SYNC, FR_SYNC};
    values = '{0, 17, 18, 19, 22, 23, 20, 24, 25, 26, 27, 21, -1, 11, 16, 16};
    for (int i = 0; i < kinds.size(); i++) begin
      if (u_cmd.log[start+i].kind != kinds[i] || spec_value[u_cmd.log[start+i].first] != values[i]) begin
        fail($sformatf("frame kinds: entry %0d is %s with first value %0d, expected %s %0d", i,
                       u_cmd.log[start+i].kind.name(), spec_value[u_cmd.log[start+i].first], kinds[i].name(),
                       values[i]));
      end
    end
    if (spec_value[u_cmd.log[start+5].second] != 'h15 || spec_value[u_cmd.log[start+6].second] != 3 ||
        spec_value[u_cmd.log[start+7].second] != 'hA || spec_value[u_cmd.log[start+8].second] != 5 ||
        spec_value[u_cmd.log[start+9].second] != 'hC || spec_value[u_cmd.log[start+10].second] != 3 ||
        spec_value[u_cmd.log[start+11].second] != 'h10 || u_cmd.log[start+12].first != 8'h55 ||
        spec_value[u_cmd.log[start+13].second] != 'h16) begin
      fail("frame kinds: second symbols differ from the arguments");
    end
    for (int i = 0; i < kinds.size(); i++) begin
      if (!acted_at(u_cmd.log[start+i].crossing)) begin
        fail($sformatf("frame kinds: entry %0d not acted on by the decoder", i));
      end
    end
  endtask

  function automatic bit acted_at(input longint unsigned c0);
    foreach (acted[i]) begin
      if (acted[i].crossing == longint'(c0)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // trigger_at at one nibble phase: every requested crossing, and no other,
  // carries a pattern bit in a frame the decoder acts on
  task automatic test_trigger_at(input int unsigned nibble_phase);
    longint base;
    longint requested[$];
    longint t;
    longint frame_c0;
    bit wanted[longint];
    int unsigned acted_start;
    int first;

    phase_check = 1'b0;
    u_cmd.set_nibble_phase(nibble_phase);
    expect_nibble_phase = nibble_phase;
    repeat (2 * PHASES) @(posedge clk);
    phase_check = 1'b1;
    repeat (3 * PHASES) @(posedge clk);
    acted_start = acted.size();
    #1;
    base = u_cmd.next_frame_crossing() + 8;
    for (int i = 0; i < 10; i++) begin
      t = base + longint'($urandom_range(0, 60));
      if (!wanted.exists(t)) begin
        wanted[t] = 1'b1;
        requested.push_back(t);
      end
    end
    // four on consecutive crossings in one frame
    frame_c0 = u_cmd.frame_crossing_of(base + 70);
    for (int i = 0; i < 4; i++) begin
      wanted[frame_c0+i] = 1'b1;
      requested.push_back(frame_c0 + i);
    end
    foreach (requested[i]) begin
      frame_c0 = u_cmd.frame_crossing_of(requested[i]);
      u_cmd.trigger_at(requested[i], 4'(frame_c0 / 4), 1'b0);
    end
    u_cmd.wait_idle();
    repeat (8 * PHASES) @(posedge clk);

    for (int i = acted_start; i < acted.size(); i++) begin
      first = spec_value[acted[i].bits[15:8]];
      if (acted[i].phase != nibble_phase) begin
        fail($sformatf("trigger_at phase %0d: frame at crossing %0d sent at phase %0d", nibble_phase,
                       acted[i].crossing, acted[i].phase));
      end
      if (first >= 1 && first <= 15) begin
        if (spec_value[acted[i].bits[7:0]] != ((acted[i].crossing / 4) % 16)) begin
          fail($sformatf("trigger_at: frame at crossing %0d has tag %0d", acted[i].crossing,
                         spec_value[acted[i].bits[7:0]]));
        end
        for (int b = 0; b < 4; b++) begin
          if (first[b]) begin
            t = acted[i].crossing + b;
            if (!wanted.exists(t)) begin
              fail($sformatf("trigger_at phase %0d: unrequested trigger at crossing %0d", nibble_phase, t));
            end else begin
              wanted.delete(t);
            end
          end
        end
      end
    end
    if (wanted.num() != 0) begin
      void'(wanted.first(t));
      fail($sformatf("trigger_at phase %0d: %0d requested triggers missing, first at crossing %0d", nibble_phase,
                     wanted.num(), t));
    end
  endtask

  task automatic test_corrupt_and_slip(output int unsigned slipped);
    int unsigned start;
    int unsigned losses;
    slipped = 0;

    start = u_cmd.log.size();
    u_cmd.corrupt_next(16'h0100);
    u_cmd.send_noop();
    u_cmd.wait_idle();
    while (start < u_cmd.log.size() && u_cmd.log[start].kind != FR_NOOP) start++;
    if (start == u_cmd.log.size() || !u_cmd.log[start].corrupted || u_cmd.log[start].first != (spec_symbol[0] ^ 8'h01) ||
        spec_value[u_cmd.log[start].first] != -1) begin
      fail("corrupt_next: frame not corrupted as asked");
    end
    if (!locked) begin
      fail("one bad frame lost the lock");
    end

    for (int slip_nibbles = 1; slip_nibbles <= 3; slip_nibbles++) begin
      losses = lock_losses;
      u_cmd.slip(slip_nibbles);
      slipped += slip_nibbles;
      u_cmd.wait_locked_estimate();
      if (!locked || lock_losses != losses + 1) begin
        fail($sformatf("slip(%0d): decoder locked %b after %0d losses when the estimate says locked", slip_nibbles,
                       locked, lock_losses - losses));
      end
    end
  endtask

  task automatic test_cmd();
    int unsigned log_start;
    int unsigned slipped;
    log_start = u_cmd.log.size();
    u_cmd.wait_locked_estimate();
    if (!locked || decoder_lock_cycle != u_cmd.lock_cycle) begin
      fail($sformatf("lock estimate at cycle %0d, decoder locked %b at %0d", u_cmd.lock_cycle, locked,
                     decoder_lock_cycle));
    end
    if (u_cmd.log[log_start].crossing != 0) begin
      fail($sformatf("first frame after reset at crossing %0d", u_cmd.log[log_start].crossing));
    end
    test_frame_kinds();
    for (int p = 0; p < PHASES; p++) begin
      test_trigger_at((p + seed) % PHASES);
    end
    test_corrupt_and_slip(slipped);
    u_cmd.send_sync(3);
    u_cmd.wait_idle();
    check_log(log_start, slipped);
    if (u_cmd.log.size() - log_start < 200) begin
      fail("command test sent too few frames");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output link: record encoder written from the specification

  typedef bit bitq_t[$];

  function automatic void put(inout bitq_t bits, input int unsigned value, input int unsigned width);
    for (int i = width - 1; i >= 0; i--) begin
      bits.push_back(value[i]);
    end
  endfunction

  function automatic void put_node(inout bitq_t bits, input bit [15:0] hitmap, input bit [15:0] first_half,
                                   input bit [15:0] second_half);
    bit has_first;
    bit has_second;
    has_first = (hitmap & first_half) != 0;
    has_second = (hitmap & second_half) != 0;
    if (has_first && has_second) put(bits, 3, 2);
    else if (has_first) put(bits, 2, 2);
    else put(bits, 0, 1);
  endfunction

  function automatic void encode_record(inout bitq_t bits, input int unsigned prev_col, input int unsigned prev_row,
                                        input tb_record_t record, input bit fine = 1'b0, input int split = -1);
    bit [15:0] h;
    bit [15:0] half_mask;
    bit [15:0] pair_mask;
    bit [15:0] row_mask;
    bit same_phase;
    int unsigned first_phase;
    bit any;

    if (record.col == prev_col && record.row >= prev_row + 1 && record.row <= prev_row + 8) begin
      put(bits, 0, 1);
      put(bits, record.row - prev_row - 1, 3);
    end else if (record.col >= prev_col + 1 && record.col <= prev_col + 8) begin
      put(bits, 2, 2);
      put(bits, record.col - prev_col - 1, 3);
      put(bits, record.row, 7);
    end else begin
      put(bits, 3, 2);
      put(bits, record.col, 7);
      put(bits, record.row, 7);
    end

    if (split >= 0) bits.push_back(split != 0);
    encode_body(bits, record, fine);
  endfunction

  function automatic void encode_body(inout bitq_t bits, input tb_record_t record, input bit fine);
    bit [15:0] h;
    bit [15:0] half_mask;
    bit [15:0] pair_mask;
    bit [15:0] row_mask;
    bit same_phase;
    int unsigned first_phase;
    bit any;
    h = record.hitmap;
    put_node(bits, h, 16'h00FF, 16'hFF00);
    for (int half = 0; half < 2; half++) begin
      half_mask = 16'h00FF << (8 * half);
      if ((h & half_mask) == 0) continue;
      put_node(bits, h, half_mask & 16'h3333, half_mask & 16'hCCCC);
      for (int pair = 0; pair < 2; pair++) begin
        pair_mask = half_mask & (pair == 0 ? 16'h3333 : 16'hCCCC);
        if ((h & pair_mask) == 0) continue;
        put_node(bits, h, pair_mask & 16'h0F0F, pair_mask & 16'hF0F0);
        for (int r = 0; r < 2; r++) begin
          row_mask = pair_mask & (r == 0 ? 16'h0F0F : 16'hF0F0);
          if ((h & row_mask) == 0) continue;
          put_node(bits, h, row_mask & 16'h5555, row_mask & 16'hAAAA);
        end
      end
    end

    same_phase = 1'b1;
    any = 1'b0;
    first_phase = 0;
    for (int p = 0; p < 16; p++) begin
      if (h[p]) begin
        if (any && record.phase[p] != 4'(first_phase)) same_phase = 1'b0;
        if (!any) first_phase = record.phase[p];
        any = 1'b1;
      end
    end
    if (same_phase) begin
      put(bits, 0, 1);
      put(bits, first_phase, 4);
    end else begin
      put(bits, 1, 1);
      for (int p = 0; p < 16; p++) if (h[p]) put(bits, record.phase[p], 4);
    end
    for (int p = 0; p < 16; p++) if (h[p]) put(bits, record.tot[p], 4);
    if (fine) for (int p = 0; p < 16; p++) if (h[p]) put(bits, record.code[p], FINE_W);
  endfunction

  function automatic bitq_t literal(input string text);
    bitq_t bits;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "0") bits.push_back(1'b0);
      else if (text[i] == "1") bits.push_back(1'b1);
    end
    return bits;
  endfunction

  function automatic bit [63:0] header_word(input tb_event_t ev);
    return {2'b01, ev.count, ev.tag, ev.fine, ev.event_num, ev.dropped, ev.overflow, ev.truncated, ev.internal, ev.lost,
            ev.incomplete, 11'(ev.record_count)};
  endfunction

  // Header, then the bit string in words from bit 63, zero-filled
  task automatic send_event_bits(input tb_event_t ev, input bitq_t bits, input int unsigned word_limit);
    tb_link_frame_t frame;
    bit [63:0] word;
    int unsigned words;
    if (ev.record_count != 0) bits.push_front(ev.clustered);
    frame.sync = 2'b10;
    frame.payload = header_word(ev);
    u_tx.words.push_back(frame);
    words = 0;
    for (int i = 0; i < bits.size(); i += 64) begin
      word = '0;
      for (int j = 0; j < 64 && i + j < bits.size(); j++) word[63-j] = bits[i+j];
      frame.sync = 2'b01;
      frame.payload = word;
      if (words < word_limit) u_tx.words.push_back(frame);
      words++;
    end
  endtask

  function automatic tb_event_t random_header(input int unsigned records);
    tb_event_t ev;
    ev.count = $urandom;
    ev.tag = 6'($urandom);
    ev.event_num = 6'($urandom);
    ev.fine = 1'b0;
    {ev.dropped, ev.overflow, ev.truncated, ev.internal, ev.lost, ev.incomplete} = 6'($urandom);
    ev.record_count = records;
    ev.records.delete();
    ev.header_cycle = 0;
    return ev;
  endfunction

  function automatic tb_record_t random_record(input int unsigned prev_col, input int unsigned prev_row,
                                               input bit fine = 1'b0);
    tb_record_t record;
    int unsigned form;
    int unsigned n;
    form = $urandom_range(0, 9);
    if (form < 4 && prev_row + 8 < 80) begin
      record.col = prev_col;
      record.row = prev_row + 1 + $urandom_range(0, 7);
    end else if (form < 7 && prev_col + 8 < 96) begin
      record.col = prev_col + 1 + $urandom_range(0, 7);
      record.row = $urandom_range(0, 79);
    end else begin
      record.col = $urandom_range(0, 95);
      record.row = $urandom_range(0, 79);
    end
    n = $urandom_range(0, 3);
    record.hitmap = (n == 0) ? 16'(1 << $urandom_range(0, 15)) : (n == 1) ? 16'($urandom) : 16'($urandom) &
        16'($urandom);
    if (record.hitmap == 0) record.hitmap = 16'h8000;
    record.phase = '0;
    record.tot = '0;
    record.code = '0;
    n = $urandom_range(0, 8);
    for (int p = 0; p < 16; p++) begin
      if (record.hitmap[p]) begin
        record.phase[p] = ($urandom_range(0, 1) != 0) ? 4'(n) : 4'($urandom_range(0, 8));
        record.tot[p] = 4'($urandom);
        if (fine) record.code[p] = TB_FINE_W_MAX'($urandom_range(0, (1 << FINE_W) - 1));
      end
    end
    return record;
  endfunction

  tb_event_t expected_events[$];

  // A random event; with cut set, only the words holding its first records go out
  task automatic queue_random_event(input bit cut);
    tb_event_t ev;
    tb_event_t expected;
    tb_record_t record;
    bitq_t bits;
    int unsigned records;
    int unsigned keep;
    int unsigned keep_bits;
    int unsigned keep_words;
    tb_record_t all[$];
    int unsigned ends[$];
    int unsigned prev_col;
    int unsigned prev_row;

    case ($urandom_range(0, 9))
      0: records = 0;
      1: records = $urandom_range(40, 120);
      default: records = $urandom_range(1, 12);
    endcase
    if (cut && records < 3) records = 3;
    ev = random_header(records);
    ev.fine = 1'($urandom_range(0, 1));
    ev.clustered = records != 0 && $urandom_range(0, 1) == 1;
    expected = ev;
    keep = cut ? $urandom_range(0, records - 2) : records;
    keep_bits = 0;
    prev_col = 0;
    prev_row = 0;
    if (ev.clustered) begin
      int unsigned first_col = 0;
      int unsigned first_row = 0;
      int unsigned left = 0;
      tb_cluster_t cl;
      tb_cluster_t cls[$];
      for (int i = 0; i < records; i++) begin
        if (left == 0) begin
          left = $urandom_range(0, 3) == 0 ? $urandom_range(1, 9) : 1;
          if (left > records - i) left = records - i;
          record = random_record(first_col, first_row, ev.fine);
          cl.first = i;
          cl.size = left;
          cl.split = 1'($urandom_range(0, 1));
          cls.push_back(cl);
          encode_record(bits, first_col, first_row, record, ev.fine, cl.split);
          first_col = record.col;
          first_row = record.row;
        end else begin
          int unsigned code;
          int dcs[8];
          int drs[8];
          int nc;
          int nr;
          dcs = '{0, 1, 1, 1, 0, -1, -1, -1};
          drs = '{1, -1, 0, 1, -1, -1, 0, 1};
          code = $urandom_range(0, 7);
          nc = int'(prev_col) + dcs[code];
          nr = int'(prev_row) + drs[code];
          record = random_record(prev_col, prev_row, ev.fine);
          if ($urandom_range(0, 3) != 0 && nc >= 0 && nr >= 0 && nc < 96 && nr < 80) begin
            record.col = nc;
            record.row = nr;
            put(bits, 0, 1);
            put(bits, code, 3);
          end else begin
            do begin
              record.col = $urandom_range(0, 95);
              record.row = $urandom_range(0, 79);
            end while (record.col + 1 >= prev_col && record.col <= prev_col + 1 && record.row + 1 >= prev_row &&
                       record.row <= prev_row + 1);
            put(bits, 1, 1);
            put(bits, record.col, 7);
            put(bits, record.row, 7);
          end
          encode_body(bits, record, ev.fine);
        end
        left--;
        bits.push_back(left != 0);
        all.push_back(record);
        ends.push_back(bits.size() + 1);
        if (i < keep) keep_bits = bits.size() + 1;
        prev_col = record.col;
        prev_row = record.row;
      end
      keep_words = cut ? (keep_bits + 63) / 64 : 32'hFFFF_FFFF;
      foreach (all[i]) if (!cut || ends[i] <= 64 * keep_words) expected.records.push_back(all[i]);
      foreach (cls[k]) begin
        if (cls[k].first >= expected.records.size()) break;
        cl = cls[k];
        if (cl.first + cl.size > expected.records.size()) cl.size = expected.records.size() - cl.first;
        expected.clusters.push_back(cl);
      end
      send_event_bits(ev, bits, keep_words);
      expected_events.push_back(expected);
      return;
    end
    for (int i = 0; i < records; i++) begin
      record = random_record(prev_col, prev_row, ev.fine);
      encode_record(bits, prev_col, prev_row, record, ev.fine);
      all.push_back(record);
      ends.push_back(bits.size());
      if (i < keep) begin
        keep_bits = bits.size();
      end
      prev_col = record.col;
      prev_row = record.row;
    end
    // a cut event keeps every record that ends inside the words that went out
    keep_words = cut ? (keep_bits + 64) / 64 : 32'hFFFF_FFFF;
    foreach (all[i]) begin
      if (!cut || ends[i] + 1 <= 64 * keep_words) begin
        expected.records.push_back(all[i]);
        expected.clusters.push_back('{first: expected.records.size() - 1, size: 1, split: 1'b0});
      end
    end
    send_event_bits(ev, bits, keep_words);
    expected_events.push_back(expected);
  endtask

  function automatic bit same_record(input tb_record_t a, input tb_record_t b);
    return a.col == b.col && a.row == b.row && a.hitmap == b.hitmap && a.phase == b.phase && a.tot == b.tot &&
        a.code == b.code;
  endfunction

  int unsigned events_checked = 0;

  function automatic void compare_events(input string context_name);
    tb_event_t seen;
    tb_event_t want;
    if (u_rx.events.size() != expected_events.size()) begin
      fail($sformatf("%s: %0d events received, %0d sent", context_name, u_rx.events.size(), expected_events.size()));
    end
    while (u_rx.events.size() != 0 && expected_events.size() != 0) begin
      seen = u_rx.events.pop_front();
      want = expected_events.pop_front();
      if (header_word(seen) != header_word(want) || seen.records.size() != want.records.size()) begin
        fail($sformatf("%s: event header %016h with %0d records, sent %016h with %0d", context_name,
                       header_word(seen), seen.records.size(), header_word(want), want.records.size()));
        continue;
      end
      if (want.record_count != 0 && seen.records.size() != 0 && seen.clustered != want.clustered)
        fail($sformatf("%s: format %0d, sent %0d", context_name, seen.clustered, want.clustered));
      if (seen.clusters != want.clusters) begin
        fail($sformatf("%s: %0d clusters, sent %0d (clustered %0d)", context_name, seen.clusters.size(),
                       want.clusters.size(), want.clustered));
      end
      foreach (want.records[i]) begin
        if (!same_record(seen.records[i], want.records[i])) begin
          fail($sformatf("%s: event %016h record %0d at %0d/%0d map %04h codes %h, sent %0d/%0d map %04h codes %h",
                         context_name, header_word(want), i, seen.records[i].col, seen.records[i].row,
                         seen.records[i].hitmap, seen.records[i].code, want.records[i].col, want.records[i].row,
                         want.records[i].hitmap, want.records[i].code));
        end
      end
      events_checked++;
    end
    expected_events.delete();
    u_rx.events.delete();
  endfunction

  int unsigned services_checked = 0;

  function automatic void compare_services(input int unsigned must_have);
    tb_service_t sent;
    tb_service_t seen;
    if (u_rx.services.size() < must_have) begin
      fail($sformatf("%0d service frames received, at least %0d sent", u_rx.services.size(), must_have));
    end
    while (u_rx.services.size() != 0) begin
      seen = u_rx.services.pop_front();
      if (u_tx.services_sent.size() == 0) begin
        fail("service frame received that was never sent");
        break;
      end
      sent = u_tx.services_sent.pop_front();
      if (seen.is_reply != sent.is_reply || seen.addr != sent.addr || seen.value != sent.value) begin
        fail($sformatf("service %b %02h %04h received, sent %b %02h %04h", seen.is_reply, seen.addr, seen.value,
                       sent.is_reply, sent.addr, sent.value));
      end
      services_checked++;
    end
  endfunction

  task automatic drain();
    while (u_tx.words.size() != 0 || u_tx.replies.size() != 0) @(posedge clk);
    repeat (400 + 8 * N_LANES * 66) @(posedge clk);
    u_rx.flush_open_event();
  endtask

  // The specification's record example, as literal bits into the receiver
  task automatic test_worked_example();
    tb_event_t ev;
    tb_record_t first;
    tb_record_t second;
    bitq_t bits;
    bitq_t example;
    bitq_t encoded;

    example = literal("10 001 0000010  10  11  0 0  0 10  0 0100  0011 1100");
    first = '{col: 3, row: 9, hitmap: 16'h0001, phase: '0, tot: '0, code: '0};
    first.tot[0] = 4'd1;
    second = '{col: 5, row: 2, hitmap: 16'h0060, phase: '0, tot: '0, code: '0};
    second.phase[5] = 4'd4;
    second.phase[6] = 4'd4;
    second.tot[5] = 4'd3;
    second.tot[6] = 4'd12;

    encode_record(encoded, 3, 9, second);
    if (encoded != example) begin
      fail($sformatf("encoder gives %0d bits for the worked example, the example has %0d", encoded.size(),
                     example.size()));
    end

    bits = literal("10 010 0001001  10 10 10 10  0 0000  0001");
    foreach (example[i]) bits.push_back(example[i]);
    ev = random_header(2);
    send_event_bits(ev, bits, 32'hFFFF_FFFF);
    ev.records.push_back(first);
    ev.records.push_back(second);
    ev.clusters.push_back('{first: 0, size: 1, split: 1'b0});
    ev.clusters.push_back('{first: 1, size: 1, split: 1'b0});
    expected_events.push_back(ev);
    drain();
    compare_events("worked example");

    // Cluster format: first at 3/9 split, then 3/10 by neighbour code 000,
    // then 5/2 by escape, in one cluster
    bits = literal("10 010 0001001  1  10 10 10 10  0 0000  0001  1");
    bits = {bits, literal("0 000  10 10 10 10  0 0000  0001  1")};
    bits = {bits, literal("1 0000101 0000010  10  11  0 0  0 10  0 0100  0011 1100  0")};
    ev = random_header(3);
    ev.clustered = 1'b1;
    send_event_bits(ev, bits, 32'hFFFF_FFFF);
    ev.records.delete();
    ev.clusters.delete();
    ev.records.push_back(first);
    first.row = 10;
    ev.records.push_back(first);
    ev.records.push_back(second);
    ev.clusters.push_back('{first: 0, size: 3, split: 1'b1});
    expected_events.push_back(ev);
    drain();
    compare_events("cluster example");
    if (u_rx.errors != 0) fail($sformatf("cluster example: %s", u_rx.last_error));
    first.row = 9;

    // The same records with fine codes, pixel 0 all ones, pixel 5 code 1 and
    // pixel 6 code 2 when FINE_W allows
    first.code[0] = TB_FINE_W_MAX'((1 << FINE_W) - 1);
    second.code[5] = TB_FINE_W_MAX'(1);
    second.code[6] = TB_FINE_W_MAX'(2 % (1 << FINE_W));
    encoded.delete();
    encode_record(encoded, 3, 9, second, 1'b1);
    if (encoded.size() != example.size() + 2 * FINE_W) begin
      fail($sformatf("encoder gives %0d bits for the worked example with fine codes, expected %0d", encoded.size(),
                     example.size() + 2 * FINE_W));
    end
    for (int i = 0; i < example.size(); i++) begin
      if (encoded[i] != example[i]) fail("worked example with fine codes differs ahead of the fine field");
    end
    if (encoded[example.size()+FINE_W-1] != 1'b1 || (FINE_W > 1 && encoded[example.size()+2*FINE_W-2] != 1'b1))
      fail("fine field of the worked example is not pixel 5 then pixel 6, most significant bit first");
    bits = literal("10 010 0001001  10 10 10 10  0 0000  0001");
    for (int i = 0; i < FINE_W; i++) bits.push_back(1'b1);
    foreach (encoded[i]) bits.push_back(encoded[i]);
    ev = random_header(2);
    ev.fine = 1'b1;
    send_event_bits(ev, bits, 32'hFFFF_FFFF);
    ev.records.push_back(first);
    ev.records.push_back(second);
    ev.clusters.push_back('{first: 0, size: 1, split: 1'b0});
    ev.clusters.push_back('{first: 1, size: 1, split: 1'b0});
    expected_events.push_back(ev);
    drain();
    compare_events("worked example with fine codes");
  endtask

  // Each malformed input must raise the receiver's error count
  task automatic expect_rx_error(input string what, input bitq_t bits, input int unsigned records);
    int unsigned errors_before;
    tb_event_t ev;
    errors_before = u_rx.errors;
    ev = random_header(records);
    send_event_bits(ev, bits, 32'hFFFF_FFFF);
    drain();
    if (u_rx.errors != errors_before + 1) begin
      fail($sformatf("%s: receiver error count went from %0d to %0d", what, errors_before, u_rx.errors));
    end
    u_rx.events.delete();
  endtask

  // An event whose fine-time field disagrees with its header flag: three
  // records with codes that are never zero, sent with the field left out
  // under a set flag, or put in under a clear one. The receiver must flag an
  // error or give records other than those meant.
  task automatic expect_fine_mismatch(input string what, input bit flag, input bit with_codes);
    tb_event_t ev;
    tb_record_t record;
    tb_record_t meant[$];
    bitq_t bits;
    int unsigned prev_col;
    int unsigned prev_row;
    int unsigned errors_before;
    bit differs;
    errors_before = u_rx.errors;
    ev = random_header(3);
    ev.fine = flag;
    prev_col = 0;
    prev_row = 0;
    for (int i = 0; i < 3; i++) begin
      record = random_record(prev_col, prev_row, 1'b1);
      for (int p = 0; p < 16; p++) if (record.hitmap[p]) record.code[p][0] = 1'b1;
      encode_record(bits, prev_col, prev_row, record, with_codes);
      if (!flag) record.code = '0;
      meant.push_back(record);
      prev_col = record.col;
      prev_row = record.row;
    end
    send_event_bits(ev, bits, 32'hFFFF_FFFF);
    drain();
    differs = u_rx.errors != errors_before || u_rx.events.size() != 1;
    if (!differs) begin
      differs = u_rx.events[0].records.size() != meant.size();
      foreach (meant[i])
        if (i < u_rx.events[0].records.size() && !same_record(u_rx.events[0].records[i], meant[i])) differs = 1'b1;
    end
    if (!differs) fail($sformatf("%s: the receiver gave the records meant and no error", what));
    u_rx.events.delete();
  endtask

  task automatic test_rx_errors();
    tb_link_frame_t frame;
    int unsigned errors_before;

    // No service frames while frames may be lost, so the sent and received lists stay in step
    u_tx.service_ratio = 0;
    u_rx.region_cols = 96;
    u_rx.region_rows = 80;

    expect_rx_error("long address form", literal("11 0000000 0000001  10101010  0 0000  0001"), 1);
    expect_rx_error("equal phases listed", literal("0 000  10 10 10 11  1 0011 0011  0001 0010"), 1);
    expect_rx_error("phase 9", literal("0 000  10101010  0 1001  0001"), 1);
    expect_rx_error("non-zero fill", literal("0 000  10101010  0 0001  0001  0000 1"), 1);
    expect_rx_error("row outside the matrix", literal("10 000 1100100  10101010  0 0001  0001"), 1);
    expect_rx_error("stray data word", literal("1"), 0);
    begin
      tb_event_t cev;
      int unsigned eb;
      bitq_t cbits;
      cbits = literal("0 000 0 10101010 0 0001 0001 1 1 0000000 0000010 10101010 0 0001 0001 0");
      eb = u_rx.errors;
      cev = random_header(2);
      cev.clustered = 1'b1;
      send_event_bits(cev, cbits, 32'hFFFF_FFFF);
      drain();
      if (u_rx.errors != eb + 1) fail("escape for a neighbour not flagged");
      u_rx.events.delete();
      cbits = literal("0 000 0 10101010 0 0001 0001 1");
      eb = u_rx.errors;
      cev = random_header(1);
      cev.clustered = 1'b1;
      send_event_bits(cev, cbits, 32'hFFFF_FFFF);
      drain();
      if (u_rx.errors != eb + 1) fail("follow bit on the last record not flagged");
      u_rx.events.delete();
      cbits = literal("0 000 0 10101010 0 0001 0001 1 0 101 10101010 0 0001 0001 0");
      eb = u_rx.errors;
      cev = random_header(2);
      cev.clustered = 1'b1;
      send_event_bits(cev, cbits, 32'hFFFF_FFFF);
      drain();
      if (u_rx.errors != eb + 1) fail("neighbour code off the matrix not flagged");
      u_rx.events.delete();
    end
    expect_fine_mismatch("fine flag set, field missing", 1'b1, 1'b0);
    expect_fine_mismatch("fine flag clear, field present", 1'b0, 1'b1);

    errors_before = u_rx.errors;
    frame.sync = 2'b10;
    frame.payload = 64'h0000_0000_0000_0100;
    u_tx.words.push_back(frame);
    frame.payload = {2'b10, 1'b1, 36'd0, 5'h3, 4'h1, 16'h1234};
    u_tx.words.push_back(frame);
    drain();
    if (u_rx.errors != errors_before + 2) begin
      fail($sformatf("reserved bits: receiver error count went from %0d to %0d", errors_before, u_rx.errors));
    end
    for (int i = u_rx.services.size() - 1; i >= 0; i--) begin
      if (u_rx.services[i].value == 16'h1234 && u_rx.services[i].addr == 5'h3) u_rx.services.delete(i);
    end

    errors_before = u_rx.errors;
    u_tx.corrupt_header_lane = $urandom_range(0, active - 1);
    u_tx.corrupt_header_next = 1'b1;
    drain();
    if (u_rx.errors < errors_before + 1) begin
      fail("invalid sync header not flagged");
    end
  endtask

  // One lane's alignment frame replaced by idle; the receiver flags it and lines up again
  task automatic test_alignment_loss();
    int unsigned errors_before;
    errors_before = u_rx.errors;
    u_tx.drop_align_lane = $urandom_range(0, active - 1);
    u_tx.drop_align_next = 1'b1;
    while (u_tx.drop_align_next) @(posedge clk);
    repeat (300 * 9) @(posedge clk);
    if (u_rx.errors < errors_before + 1 || !u_rx.aligned) begin
      fail($sformatf("dropped alignment frame: errors %0d to %0d, aligned %b", errors_before, u_rx.errors, u_rx.aligned));
    end
  endtask

  task automatic test_prbs();
    int unsigned errors_before;
    u_tx.set_prbs(1'b1);
    u_rx.set_prbs(1'b1);
    repeat (2000) @(posedge clk);
    for (int lane = 0; lane < N_LANES; lane++) begin
      if (!u_rx.prbs_locked[lane]) fail($sformatf("PRBS checker on lane %0d not locked", lane));
    end
    if (u_rx.prbs_errors != 0 || u_rx.prbs_bits_checked < 1000 * N_LANES) begin
      fail($sformatf("PRBS: %0d errors in %0d bits", u_rx.prbs_errors, u_rx.prbs_bits_checked));
    end
    errors_before = u_rx.prbs_errors;
    u_tx.flip_prbs_bits = 1;
    repeat (100) @(posedge clk);
    if (u_rx.prbs_errors == errors_before) fail("PRBS bit error not counted");
    u_tx.set_prbs(1'b0);
    u_rx.set_prbs(1'b0);
  endtask

  task automatic run_events(input string name, input int unsigned count);
    int unsigned must_have;
    for (int i = 0; i < count; i++) begin
      queue_random_event(($urandom_range(0, 15) == 0));
      if ($urandom_range(0, 3) == 0) begin
        u_tx.replies.push_back('{is_reply: 1'b1, addr: 5'($urandom), value: 16'($urandom), cycle: 0, lane: 0,
                                 slot: 0, slot_known: 1'b0});
      end
      while (u_tx.words.size() > 200) @(posedge clk);
    end
    must_have = u_tx.services_sent.size();
    drain();
    compare_events(name);
    compare_services(must_have);
  endtask

  int unsigned before_final_errors;

  task automatic test_link();
    int unsigned waited;
    waited = 0;
    while (!u_rx.aligned && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!u_rx.aligned) fail("receiver never lined up the lanes");
    test_worked_example();
    run_events("random events", n_events);
    if (u_rx.errors != 0) fail($sformatf("receiver flagged %0d errors on clean traffic: %s", u_rx.errors,
                                         u_rx.last_error));
    if (u_rx.align_frames == 0 || u_rx.idle_frames == 0 || u_rx.cut_short_events == 0) begin
      fail($sformatf("receiver saw %0d alignment, %0d idle frames and %0d cut-short events", u_rx.align_frames,
                     u_rx.idle_frames, u_rx.cut_short_events));
    end
    test_rx_errors();
    test_alignment_loss();
    test_prbs();
    waited = 0;
    while (!u_rx.aligned && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    before_final_errors = u_rx.errors;
    u_rx.services.delete();
    u_tx.services_sent.delete();
    u_tx.service_ratio = service_ratio;
    run_events("events after PRBS", 30);
    if (u_rx.errors != before_final_errors) fail($sformatf("errors after PRBS mode: %s", u_rx.last_error));
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("active=%d", active));
    void'($value$plusargs("ratio=%d", service_ratio));
    void'($value$plusargs("events=%d", n_events));
    void'($value$plusargs("skew=%d", skew_on));
    if (active < 1 || active > N_LANES) active = N_LANES;
    void'($urandom(seed));
    if ($test$plusargs("verbose")) u_rx.verbose = 1'b1;

    rst_n = 1'b0;
    build_symbol_table();
    u_cmd.set_nibble_phase(seed % PHASES);
    expect_nibble_phase = seed % PHASES;
    repeat (5) drive_reset(1'b0);
    drive_reset(1'b1);
    test_pll();
    test_strobe_errors();

    // Fresh start for the link tests
    u_rx.set_active_lanes(active);
    u_tx.active_lanes = active;
    u_tx.service_ratio = service_ratio;
    if (skew_on) begin
      for (int lane = 1; lane < N_LANES; lane++) u_rx.set_skew(lane, $urandom_range(0, 6 * 66));
    end
    repeat (TB_RESET_DELAY + 2) drive_reset(1'b0);
    pll_check = 1'b1;
    cmd_check = 1'b1;
    was_running = 1'b0;
    drive_reset(1'b1);

    fork
      test_cmd();
      test_link();
    join

    if (pll_checked < 1000 || events_checked < n_events / 2 || services_checked == 0 && service_ratio != 0) begin
      fail($sformatf("too little checked: %0d cycles, %0d events, %0d services", pll_checked, events_checked,
                     services_checked));
    end
    if (failures != 0) $fatal(1, "tbenv: %0d failures", failures);
    $display("tbenv: N_LANES=%0d active=%0d seed=%0d: %0d events, %0d services, %0d command frames checked", N_LANES,
             active, seed, events_checked, services_checked, u_cmd.log.size());
    $display("PASS");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
