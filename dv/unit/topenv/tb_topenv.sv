`timescale 1ps / 1ps

// Self-test of the front-end model, the reference model and the scoreboard, without the chip
module tb_topenv
  import sgr_tb_pkg::*;
  import sgr_model_pkg::*;
  import sgr_scoreboard_pkg::*;
#(
  parameter int unsigned REGION_COLS = 4,
  parameter int unsigned REGION_ROWS = 4,
  parameter int unsigned FINE_W = 4
);

  localparam int unsigned PIXELS = REGION_COLS * REGION_ROWS * 16;
  localparam longint unsigned MAX_CYCLES = 300000;

  logic rst_n;
  logic clk;
  logic bx_strobe;
  longint unsigned cycle;
  longint crossing;
  int unsigned phase;
  logic [PIXELS-1:0] disc;
  logic [PIXELS-1:0] tdc_hit;
  logic [PIXELS*FINE_W-1:0] tdc_code;
  logic [PIXELS-1:0] inject;
  int unsigned seed = 1;
  int unsigned checks = 0;

  sgr_pll_model u_pll (
    .i_rst_n    (rst_n),
    .o_clk      (clk),
    .o_bx_strobe(bx_strobe),
    .o_cycle    (cycle),
    .o_crossing (crossing),
    .o_phase    (phase)
  );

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

  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) $fatal(1, "FAIL [topenv seed %0d] cycle %0d: watchdog", seed, cycle);
  end

  function automatic void expect_equal(string what, longint unsigned expected, longint unsigned seen);
    checks++;
    if (expected != seen)
      $fatal(1, "FAIL [topenv %0dx%0d seed %0d] cycle %0d: %s expected %0d, seen %0d", REGION_COLS, REGION_ROWS,
             seed, cycle, what, expected, seen);
  endfunction

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  function automatic int unsigned pixel_index(int unsigned col, int unsigned row, int unsigned pixel);
    return 16 * (col * REGION_ROWS + row) + pixel;
  endfunction

  // Find the hits of one pixel
  function automatic void hits_of(int unsigned col, int unsigned row, int unsigned pixel, ref tb_hit_t found[$]);
    found.delete();
    foreach (u_fe.hits[n])
      if (u_fe.hits[n].col == col && u_fe.hits[n].row == row && u_fe.hits[n].pixel == pixel) found.push_back(u_fe.hits[n]);
  endfunction

  task automatic expect_hits(string what, int unsigned col, int unsigned row, int unsigned pixel,
                             longint crossings[$], int unsigned phases[$], int unsigned tots[$]);
    tb_hit_t found[$];
    hits_of(col, row, pixel, found);
    expect_equal({what, ": hits"}, crossings.size(), found.size());
    foreach (found[n]) begin
      expect_equal({what, ": crossing"}, crossings[n], found[n].crossing);
      expect_equal({what, ": phase"}, phases[n], found[n].phase);
      expect_equal({what, ": ToT"}, tots[n], found[n].tot);
    end
  endtask

  // Front-end model against the hit and ToT rules
  task automatic test_fe();
    longint c;
    longint unsigned start_cycle;

    // a pulse high when crossing 0 starts gives no hit
    rst_n = 1'b0;
    inject = '0;
    tick(4);
    u_fe.pulse_at_cycle(pixel_index(0, 0, 0), cycle + 2, 200);
    tick(4);
    rst_n = 1'b1;
    while (crossing < 0) tick();
    c = crossing + 3;

    // single pulses: phase 3 for 18 cycles, phase 0 for 5, phase 1 for 5, phase 5 for 5
    u_fe.drive_pulse(1, 2, 5, c, 3, 18);
    u_fe.drive_pulse(1, 2, 6, c, 0, 5);
    u_fe.drive_pulse(1, 2, 7, c, 1, 5);
    u_fe.drive_pulse(1, 2, 8, c, 5, 5);

    // overlapping pulses make one hit: phase 2 for 10 and phase 8 for 20
    u_fe.drive_pulse(2, 1, 0, c, 2, 10);
    u_fe.drive_pulse(2, 1, 0, c, 8, 20);

    // back to back over a crossing boundary, then saturation
    u_fe.drive_pulse(2, 1, 1, c, 0, 9);
    u_fe.drive_pulse(2, 1, 1, c + 1, 0, 9);
    u_fe.drive_pulse(2, 1, 2, c, 4, 300);

    // a second edge in the same crossing makes no hit and adds no ToT, one in the next crossing does
    u_fe.drive_pulse(3, 3, 15, c, 1, 2);
    u_fe.drive_pulse(3, 3, 15, c, 5, 30);
    u_fe.drive_pulse(3, 3, 15, c + 6, 2, 9);

    // masked pixel
    u_fe.set_mask(0, 3, 9, 1'b1);
    u_fe.drive_pulse(0, 3, 9, c, 0, 40);

    // the waveform of the phase-3 pulse: high for exactly 18 cycles
    start_cycle = u_fe.cycle_of(c, 3);
    while (cycle < start_cycle - 1) tick();
    for (int n = 0; n < 21; n++) begin
      expect_equal("waveform", (cycle >= start_cycle && cycle < start_cycle + 18), disc[pixel_index(1, 2, 5)]);
      tick();
    end

    // injection: one cycle at phase 4 answered in the same cycle, 27 cycles long
    u_fe.set_inject_length(27);
    while (!(crossing == c + 10 && phase == 3)) tick();
    @(posedge clk);
    inject[pixel_index(1, 1, 3)] <= 1'b1;
    #5;
    expect_equal("injection answered in the same cycle", 1, disc[pixel_index(1, 1, 3)]);
    @(posedge clk);
    inject <= '0;
    tick(400);

    expect_hits("before crossing 0", 0, 0, 0, '{}, '{}, '{});
    expect_hits("phase 3 for 18", 1, 2, 5, '{c}, '{3}, '{2});
    expect_hits("phase 0 for 5", 1, 2, 6, '{c}, '{0}, '{1});
    expect_hits("phase 1 for 5", 1, 2, 7, '{c}, '{1}, '{0});
    expect_hits("phase 5 for 5", 1, 2, 8, '{c}, '{5}, '{1});
    expect_hits("overlap", 2, 1, 0, '{c}, '{2}, '{3});
    expect_hits("back to back", 2, 1, 1, '{c}, '{0}, '{2});
    expect_hits("saturation", 2, 1, 2, '{c}, '{4}, '{15});
    expect_hits("two edges in a crossing", 3, 3, 15, '{c, c + 6}, '{1, 2}, '{0, 1});
    expect_hits("masked", 0, 3, 9, '{}, '{}, '{});
    expect_hits("injection", 1, 1, 3, '{c + 10}, '{4}, '{3});
    expect_equal("total hits", 10, u_fe.hits.size());
    expect_equal("front end idle", 1, u_fe.idle());
  endtask

  // Fine TDC model: conversions, codes and the hits they make
  function automatic void expect_hit(string what, int unsigned col, int unsigned row, int unsigned pixel,
                                     longint c, int unsigned phase, int unsigned tot, int unsigned code);
    tb_hit_t found[$];
    hits_of(col, row, pixel, found);
    expect_equal({what, ": hits"}, 1, found.size());
    if (found.size() == 0) return;
    expect_equal({what, ": crossing"}, c, found[0].crossing);
    expect_equal({what, ": phase"}, phase, found[0].phase);
    expect_equal({what, ": ToT"}, tot, found[0].tot);
    expect_equal({what, ": code"}, code, found[0].code);
  endfunction

  task automatic test_fe_fine();
    longint c;
    longint unsigned start;
    int unsigned index;
    int unsigned held;
    tb_hit_t found[$];

    u_fe.clear_hits();
    c = crossing + 3;

    // a queued code, a code given with the pulse, and a random one
    u_fe.queue_code(0, 0, 1, 5);
    u_fe.drive_pulse(0, 0, 1, c, 2, 20);
    u_fe.pulse_with_code(pixel_index(0, 0, 2), u_fe.cycle_of(c, 6), 9, 11);
    u_fe.drive_pulse(0, 0, 3, c, 0, 9);

    // a hit in the last cycle of a crossing keeps the next phase 0 in its ToT
    u_fe.pulse_with_code(pixel_index(0, 0, 4), u_fe.cycle_of(c, 8), 11, 7);

    // a discriminator pulse without conversion makes no hit
    u_fe.pulse_with_code(pixel_index(0, 0, 5), u_fe.cycle_of(c, 1), 30, -1, 1'b1);

    // a conversion without a discriminator pulse is a hit of the cycle before, with ToT 0
    u_fe.convert(0, 0, 6, c, 4, 9);

    // a second conversion in the crossing is ignored, and its code is not taken
    u_fe.pulse_with_code(pixel_index(0, 0, 7), u_fe.cycle_of(c, 1), 40, 3);
    u_fe.convert(0, 0, 7, c, 7, 12);

    // a conversion in a later crossing inside the same pulse ends the first hit's count
    u_fe.pulse_with_code(pixel_index(0, 1, 0), u_fe.cycle_of(c, 3), 40, 1);
    u_fe.convert(0, 1, 0, c + 2, 5, 2);

    // one-cycle pulses with one-cycle gaps, in two crossings
    u_fe.pulse_with_code(pixel_index(0, 1, 1), u_fe.cycle_of(c, 7), 1, 4);
    u_fe.pulse_with_code(pixel_index(0, 1, 1), u_fe.cycle_of(c + 1, 0), 1, 6);
    u_fe.pulse_with_code(pixel_index(0, 1, 1), u_fe.cycle_of(c + 1, 2), 1, 8);

    // a code wider than FINE_W is driven and listed in its low bits, and two
    // conversions of one pixel in one cycle are one pulse with the last code
    u_fe.convert(0, 1, 2, c, 5, (1 << FINE_W) + 3);
    u_fe.convert(0, 1, 3, c, 6, 1);
    u_fe.convert(0, 1, 3, c, 6, 2);

    // waveform: the pulse one cycle after the first high cycle, the code held after it
    index = pixel_index(0, 0, 1);
    start = u_fe.cycle_of(c, 2);
    while (cycle < start - 1) tick();
    for (int n = 0; n < 6; n++) begin
      expect_equal("conversion one cycle after the edge", cycle == start + 1, tdc_hit[index]);
      if (cycle > start) expect_equal("code held", 5, tdc_code[FINE_W*index+:FINE_W]);
      tick();
    end
    held = 0;
    while (!u_fe.idle()) begin
      tick();
      held++;
      if (held > 2000) $fatal(1, "FAIL [topenv seed %0d]: fine front end never idle", seed);
    end
    tick(2);

    expect_hit("queued code", 0, 0, 1, c, 2, 2, 5);
    expect_hit("code with the pulse", 0, 0, 2, c, 6, 1, 11);
    hits_of(0, 0, 3, found);
    expect_equal("random code: hits", 1, found.size());
    expect_equal("random code within FINE_W", 1, found.size() == 1 && found[0].code < (1 << FINE_W));
    expect_hit("last cycle of a crossing", 0, 0, 4, c, 8, 2, 7);
    hits_of(0, 0, 5, found);
    expect_equal("pulse without conversion: hits", 0, found.size());
    expect_hit("conversion alone", 0, 0, 6, c, 3, 0, 9);
    expect_hit("second conversion in a crossing", 0, 0, 7, c, 1, 4, 3);
    hits_of(0, 1, 0, found);
    expect_equal("later conversion in a pulse: hits", 2, found.size());
    if (found.size() == 2) begin
      expect_equal("later conversion: first ToT", 2, found[0].tot);
      expect_equal("later conversion: first code", 1, found[0].code);
      expect_equal("later conversion: second crossing", c + 2, found[1].crossing);
      expect_equal("later conversion: second phase", 4, found[1].phase);
      expect_equal("later conversion: second ToT", 2, found[1].tot);
      expect_equal("later conversion: second code", 2, found[1].code);
    end
    hits_of(0, 1, 1, found);
    expect_equal("one-cycle pulses: hits", 2, found.size());
    if (found.size() == 2) begin
      expect_equal("one-cycle pulses: first phase", 7, found[0].phase);
      expect_equal("one-cycle pulses: first ToT", 0, found[0].tot);
      expect_equal("one-cycle pulses: first code", 4, found[0].code);
      expect_equal("one-cycle pulses: second crossing", c + 1, found[1].crossing);
      expect_equal("one-cycle pulses: second phase", 0, found[1].phase);
      expect_equal("one-cycle pulses: second ToT", 1, found[1].tot);
      expect_equal("one-cycle pulses: second code", 6, found[1].code);
    end
    expect_hit("code wider than FINE_W", 0, 1, 2, c, 4, 0, 3 & ((1 << FINE_W) - 1));
    expect_hit("two conversions in one cycle", 0, 1, 3, c, 5, 0, 2 & ((1 << FINE_W) - 1));
    expect_equal("fine hits", 12, u_fe.hits.size());
  endtask

  // Frames for the model, built by hand
  function automatic tb_frame_t frame(int unsigned first, int unsigned second, longint c0);
    tb_frame_t f;
    f.kind = FR_RAW;
    f.first = tb_symbol(first);
    f.second = tb_symbol(second);
    f.pattern = 0;
    f.tag = 0;
    f.bcr_flag = 0;
    f.corrupted = 0;
    f.crossing = longint'(c0);
    f.decode_cycle = 100 + 9 * longint'(c0 + 3) + 1;
    return f;
  endfunction

  function automatic tb_hit_t hit(int unsigned col, int unsigned row, int unsigned pixel, longint c,
                                  int unsigned phase, int unsigned tot, int unsigned code = 0);
    tb_hit_t h;
    h.col = col;
    h.row = row;
    h.pixel = pixel;
    h.crossing = longint'(c);
    h.phase = phase;
    h.tot = tot;
    h.cycle = 100 + 9 * longint'(c) + phase;
    h.code = code;
    return h;
  endfunction

  function automatic tb_record_t record_of(exp_record_t item);
    return item.rec;
  endfunction

  // Received events that are exactly the expected ones
  function automatic void as_received(exp_event_t exp[$], ref tb_event_t got[$]);
    got.delete();
    foreach (exp[k]) begin
      tb_event_t ev;
      ev.count = exp[k].count;
      ev.tag = exp[k].tag;
      ev.event_num = exp[k].event_num;
      ev.dropped = 0;
      ev.overflow = exp[k].certain_lost > 0;
      ev.truncated = 0;
      ev.internal = 0;
      ev.lost = 0;
      ev.incomplete = 0;
      ev.records.delete();
      foreach (exp[k].records[r]) ev.records.push_back(record_of(exp[k].records[r]));
      ev.record_count = ev.records.size();
      ev.header_cycle = exp[k].decode_cycle + 100;
      ev.fine = 0;
      ev.data_words = 0;
      ev.fill_known = 0;
      ev.tenth_known = 0;
      ev.framer_known = 0;
      got.push_back(ev);
    end
  endfunction

  // Reference model against hand-worked cases
  task automatic test_model();
    sgr_ref_model model = new(4, 4, 12, 1, 511);
    sgr_scoreboard board;
    tb_event_t got[$];
    tb_service_t services[$];
    longint unsigned rx[$];

    model.reset(100);

    // lock, then LATENCY = 100
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));
    model.add_frame(frame(20, 1, 128));
    model.add_frame(frame(24, 0, 132));
    model.add_frame(frame(25, 0, 136));
    model.add_frame(frame(26, 6, 140));
    model.add_frame(frame(27, 4, 144));

    // region (0,0) gets 13 records in 13 crossings, so the last finds no entry
    for (int n = 0; n < 13; n++) model.add_hit(hit(0, 0, 0, 200 + n, 0, 1));

    // the record of the interface example, pixels 5 and 6 at phase 4, ToT 3 and 12
    model.add_hit(hit(1, 2, 5, 300, 4, 3));
    model.add_hit(hit(1, 2, 6, 300, 4, 12));
    model.add_hit(hit(3, 0, 15, 323, 8, 0));

    // triggers, BCR, ECR
    model.add_frame(frame(3, 2, 312));
    model.add_frame(frame(5, 5, 400));
    model.add_frame(frame(17, 0, 404));
    model.add_frame(frame(2, 1, 408));
    model.add_frame(frame(1, 16 + 7, 412));
    model.add_frame(frame(18, 0, 416));
    model.add_frame(frame(8, 0, 420));

    // reads, errors and a rejected latency write
    model.add_frame(frame(21, 1, 424));
    model.add_frame(frame(21, 0, 428));
    model.add_frame(frame(21, 9, 432));
    model.add_frame(frame(16, 30, 436));
    model.add_frame(frame(21, 22, 440));
    model.add_frame(frame(21, 16, 444));
    model.add_frame(frame(20, 1, 448));
    model.add_frame(frame(24, 0, 452));
    model.add_frame(frame(25, 0, 456));
    model.add_frame(frame(26, 1, 460));
    model.add_frame(frame(27, 4, 464));
    model.add_frame(frame(21, 8, 468));
    model.add_frame(frame(21, 26, 472));

    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);

    expect_equal("events", 7, model.events.size());
    expect_equal("event 0 count", 212, model.events[0].count);
    expect_equal("event 0 tag", 8, model.events[0].tag);
    expect_equal("event 0 surely lost records", 1, model.events[0].certain_lost);
    expect_equal("event 0 records", 0, model.events[0].records.size());
    expect_equal("event 1 count", 213, model.events[1].count);
    expect_equal("event 1 tag", 9, model.events[1].tag);
    expect_equal("event 2 count", 300, model.events[2].count);
    expect_equal("event 2 tag", 20, model.events[2].tag);
    expect_equal("event 2 number", 2, model.events[2].event_num);
    expect_equal("event 2 records", 1, model.events[2].records.size());
    expect_equal("event 2 hitmap", 16'h0060, model.events[2].records[0].rec.hitmap);
    expect_equal("event 2 phase 5", 4, model.events[2].records[0].rec.phase[5]);
    expect_equal("event 2 ToT 6", 12, model.events[2].records[0].rec.tot[6]);
    expect_equal("event 2 record must appear", REC_MUST, model.events[2].records[0].status);
    expect_equal("event 3 count", 302, model.events[3].count);
    expect_equal("event 3 tag", 22, model.events[3].tag);
    expect_equal("event 4 count after BCR", 32'hFFFF_FFA1, model.events[4].count);
    expect_equal("event 4 tag", 5, model.events[4].tag);
    expect_equal("event 5 count with BCR flag", 32'hFFFF_FF9C, model.events[5].count);
    expect_equal("event 5 tag", 28, model.events[5].tag);
    expect_equal("event 5 number", 5, model.events[5].event_num);
    expect_equal("event 6 number after ECR", 0, model.events[6].event_num);
    expect_equal("event 6 tag", 3, model.events[6].tag);
    expect_equal("event 6 record", 1, model.events[6].records.size());
    expect_equal("event 6 may not be incomplete", 0, model.events[6].may_incomplete);

    expect_equal("replies", 6, model.replies.size());
    expect_equal("reply LATENCY", 100, model.replies[0].lo);
    expect_equal("reply CHIP_ID", 16'h5347, model.replies[1].lo);
    expect_equal("reply CNT_CMD_ERRORS", 2, model.replies[2].lo);
    expect_equal("reply CNT_TRIGGERS", 7, model.replies[3].lo);
    expect_equal("reply CNT_TRIGGERS upper", 7, model.replies[3].hi);
    expect_equal("reply STATUS", 3, model.replies[4].lo);
    expect_equal("reply CNT_LATENCY_REJECTS", 1, model.replies[5].lo);
    expect_equal("reply address", 26, model.replies[5].addr);
    expect_equal("lost records lower bound", 1, model.counter_lo[4]);
    expect_equal("LATENCY kept", 100, model.regs[1]);

    // the scoreboard passes the expected stream and catches each fault
    as_received(model.events, got);
    board = new("topenv", seed);
    board.count_only = 1;
    board.check_events(model.events, got, 0);
    expect_equal("scoreboard on a clean stream", 0, board.failures);
    for (int fault = 0; fault < 8; fault++) begin
      as_received(model.events, got);
      case (fault)
        0: got[2].records[0].tot[6] = 11;
        1: got[2].records[0].phase[5] = 3;
        2: got[3].tag = 0;
        3: got[4].count++;
        4: got.delete(1);
        5: got[2].records.push_back(got[2].records[0]);
        6: got[0].overflow = 0;
        default: got[6].incomplete = 1;
      endcase
      if (fault == 5) got[2].record_count = 2;
      board = new("topenv", seed);
      board.count_only = 1;
      board.check_events(model.events, got, 0);
      checks++;
      if (board.failures == 0) $fatal(1, "FAIL [topenv seed %0d]: scoreboard missed fault %0d", seed, fault);
    end
    foreach (model.replies[n]) begin
      tb_service_t service;
      service.is_reply = 1;
      service.addr = model.replies[n].addr;
      service.value = model.replies[n].lo;
      service.cycle = model.replies[n].decode_cycle + 100;
      services.push_back(service);
    end
    board = new("topenv", seed);
    board.count_only = 1;
    board.check_replies(model.replies, services);
    expect_equal("scoreboard on clean replies", 0, board.failures);
    services[3].value = 6;
    board.check_replies(model.replies, services);
    expect_equal("scoreboard on a wrong reply", 1, board.failures);
  endtask

  // Where a synthetic event's header and the tenth word before it were filled
  function automatic void place_header(ref tb_event_t got[$], input int k, input longint unsigned header_fill,
                                       input longint unsigned tenth_fill = 0);
    got[k].fill_known = 1'b1;
    got[k].header_lane = 0;
    got[k].header_port_cycle = header_fill + FRAME_LAST_BYTE + FILL_LEAD;
    got[k].tenth_known = tenth_fill != 0;
    got[k].tenth_lane = 0;
    got[k].tenth_port_cycle = tenth_fill + FRAME_LAST_BYTE + FILL_LEAD;
  endfunction

  function automatic int unsigned fine_board_failures(exp_event_t exp[$], ref tb_event_t got[$]);
    sgr_scoreboard board = new("topenv", seed);
    board.count_only = 1;
    board.check_events(exp, got, 0);
    checks++;
    return board.failures;
  endfunction

  // Fine codes in the model's records, and the fine flag of events around a
  // CTRL write that sets bit 5. The write's continuation 3 is in the frame of
  // crossing 420, decoded in cycle 3908, so the encoder sees bit 5 set from
  // 3910 on. Events 0 and 1 are triggered in the frame decoded in 3728, event
  // 2 in 3944 and event 3 in 4088.
  task automatic test_model_fine();
    sgr_ref_model model = new(4, 4, 12, 1, 511);
    tb_event_t got[$];
    longint unsigned rx[$];

    model.reset(100);
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));
    model.add_frame(frame(20, 1, 128));
    model.add_frame(frame(24, 0, 132));
    model.add_frame(frame(25, 0, 136));
    model.add_frame(frame(26, 6, 140));
    model.add_frame(frame(27, 4, 144));

    model.add_hit(hit(1, 2, 5, 300, 4, 3, 9));
    model.add_hit(hit(1, 2, 6, 300, 4, 12, 2));
    model.add_hit(hit(2, 3, 0, 324, 1, 2, 15));
    model.add_hit(hit(0, 1, 9, 340, 7, 1, 6));
    model.add_hit(hit(0, 1, 9, 340, 8, 1, 13));

    model.add_frame(frame(3, 1, 400));
    model.add_frame(frame(20, 2, 404));
    model.add_frame(frame(24, 0, 408));
    model.add_frame(frame(25, 0, 412));
    model.add_frame(frame(26, 2, 416));
    model.add_frame(frame(27, 0, 420));
    model.add_frame(frame(1, 2, 424));
    model.add_frame(frame(1, 3, 440));

    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);
    expect_equal("fine: events", 4, model.events.size());
    expect_equal("fine: CTRL bit 5 written", 1, model.regs[2][5]);
    expect_equal("fine: writes known to event 0", 1, model.events[0].fine_write_cycle.size());
    expect_equal("fine: write value", 1, model.events[0].fine_write_value[0]);
    expect_equal("fine: write cycle", 3908, model.events[0].fine_write_cycle[0]);
    expect_equal("fine: event 0 code of pixel 5", 9, model.events[0].records[0].rec.code[5]);
    expect_equal("fine: event 0 code of pixel 6", 2, model.events[0].records[0].rec.code[6]);
    expect_equal("fine: event 1 empty", 0, model.events[1].records.size());
    expect_equal("fine: event 2 code", 15, model.events[2].records[0].rec.code[0]);
    expect_equal("fine: second hit of a pixel in a crossing keeps the first code", 6,
                 model.events[3].records[0].rec.code[9]);

    // events 0 and 1 surely old, 2 and 3 surely new
    as_received(model.events, got);
    place_header(got, 0, 3800);
    place_header(got, 1, 3810);
    got[2].fine = 1;
    place_header(got, 2, 3990, 3950);
    got[3].fine = 1;
    place_header(got, 3, 4200);
    expect_equal("fine: flags within the bounds", 0, fine_board_failures(model.events, got));

    // each bound alone: the header filled before the write reaches the
    // encoder, the tenth word before the header filled after it, and a
    // trigger decoded after it
    got[0].fine = 1;
    got[1].fine = 1;
    expect_equal("fine: new flag on a header filled before the write", 1, fine_board_failures(model.events, got) != 0);
    got[0].fine = 0;
    got[1].fine = 0;
    place_header(got, 0, 4000, 3920);
    place_header(got, 1, 4010);
    expect_equal("fine: old flag after the tenth word bound", 1, fine_board_failures(model.events, got) != 0);
    place_header(got, 0, 4000);
    got[2].fine = 0;
    place_header(got, 2, 4030);
    expect_equal("fine: old flag on a trigger decoded after the write", 1, fine_board_failures(model.events, got) != 0);

    // a header that entered the framer before the write reached the encoder
    // was taken before it, however late its frame
    got[0].fine = 1;
    got[1].fine = 1;
    got[2].fine = 1;
    expect_equal("fine: new flags with the header frames filled late", 0, fine_board_failures(model.events, got));
    got[0].framer_known = 1;
    got[0].framer_cycle = 3905;
    expect_equal("fine: new flag on a header that entered the framer first", 1,
                 fine_board_failures(model.events, got) != 0);
    got[0].framer_cycle = 3911;
    expect_equal("fine: new flag on a header that entered the framer after", 0,
                 fine_board_failures(model.events, got));
    got[0].framer_known = 0;
    got[0].fine = 0;
    got[1].fine = 0;

    // events 0 and 1 open, so either flag fits them, but never back to the old one after the new
    got[2].fine = 1;
    expect_equal("fine: old flags while open", 0, fine_board_failures(model.events, got));
    got[1].fine = 1;
    expect_equal("fine: one change in the open window", 0, fine_board_failures(model.events, got));
    got[0].fine = 1;
    expect_equal("fine: new flags while open", 0, fine_board_failures(model.events, got));
    got[1].fine = 0;
    expect_equal("fine: back to the old flag", 1, fine_board_failures(model.events, got) != 0);

    // the next header is taken only after the data words of the event
    // before, so 200 of them push event 1 past the write
    got[0].fine = 0;
    got[1].fine = 0;
    place_header(got, 1, 4100);
    expect_equal("fine: open window before the data words", 0, fine_board_failures(model.events, got));
    got[0].data_words = 200;
    expect_equal("fine: take after the data words", 1, fine_board_failures(model.events, got) != 0);
    got[0].data_words = 0;

    // codes: a wrong one, those of two pixels swapped, a missing field read
    // as zeros, and none compared without the flag
    place_header(got, 0, 3800);
    place_header(got, 1, 3810);
    got[0].fine = 0;
    got[1].fine = 0;
    expect_equal("fine: clean again", 0, fine_board_failures(model.events, got));
    got[2].records[0].code[0] = 14;
    expect_equal("fine: wrong code", 1, fine_board_failures(model.events, got) != 0);
    got[2].records[0].code[0] = 15;
    place_header(got, 0, 4000);
    place_header(got, 1, 4010);
    got[0].fine = 1;
    got[1].fine = 1;
    got[0].records[0].code[5] = 2;
    got[0].records[0].code[6] = 9;
    expect_equal("fine: codes of two pixels swapped", 1, fine_board_failures(model.events, got) != 0);
    got[0].records[0].code[5] = 0;
    got[0].records[0].code[6] = 0;
    expect_equal("fine: codes missing", 1, fine_board_failures(model.events, got) != 0);
    got[0].fine = 0;
    expect_equal("fine: codes not compared without the flag", 0, fine_board_failures(model.events, got));
  endtask

  // Event numbers keep their low 6 bits: 68 empty events in 17 frames of
  // four triggers, each header received 60 cycles after its frame's decode
  task automatic test_model_event_numbers();
    sgr_ref_model model = new(4, 4, 12, 1, 511);
    tb_event_t got[$];
    longint unsigned rx[$];

    model.reset(100);
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));
    for (int n = 0; n < 17; n++) begin
      tb_frame_t trigger_frame = frame(15, n % 16, 600 + 4 * n);
      model.add_frame(trigger_frame);
      for (int position = 0; position < 4; position++) rx.push_back(trigger_frame.decode_cycle + 60 + position);
    end
    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);
    expect_equal("event numbers: events", 68, model.events.size());
    expect_equal("event number 63", 63, model.events[63].event_num);
    expect_equal("event number 64 wraps", 0, model.events[64].event_num);
    expect_equal("event number 67", 3, model.events[67].event_num);

    as_received(model.events, got);
    expect_equal("event numbers: clean", 0, fine_board_failures(model.events, got));
    got[64].event_num = 6'd32;
    expect_equal("event numbers: bit 5 of a wrapped number", 1, fine_board_failures(model.events, got) != 0);
  endtask

  // Adds one pixel to event k, in the record of its region or a new one
  function automatic void place(ref tb_event_t got[$], input int k, input int unsigned col, input int unsigned row,
                                input int unsigned pixel, input int unsigned phase, input int unsigned tot);
    tb_record_t rec;
    foreach (got[k].records[r])
      if (got[k].records[r].col == col && got[k].records[r].row == row) begin
        got[k].records[r].hitmap[pixel] = 1'b1;
        got[k].records[r].phase[pixel] = 4'(phase);
        got[k].records[r].tot[pixel] = 4'(tot);
        return;
      end
    rec.col = col;
    rec.row = row;
    rec.hitmap = '0;
    rec.phase = '0;
    rec.tot = '0;
    rec.hitmap[pixel] = 1'b1;
    rec.phase[pixel] = 4'(phase);
    rec.tot[pixel] = 4'(tot);
    got[k].records.push_back(rec);
  endfunction

  function automatic int unsigned strobe_board_failures(exp_event_t exp[$], ref tb_event_t got[$]);
    sgr_scoreboard board = new("topenv", seed);
    foreach (got[k]) got[k].record_count = got[k].records.size();
    board.count_only = 1;
    board.check_events(exp, got, 0);
    checks++;
    return board.failures;
  endfunction

  // Extra strobe in cycle 2353, phase 3 of crossing 250, so crossing 251
  // starts there and the regular strobe of cycle 2359 starts crossing 252.
  // The window that the specification leaves open runs from cycle 2350, the
  // start of crossing 250, to 2367. Its two edges are A, pixel 0 of region
  // (1,0) in crossing 250, and B, pixel 2 of region (1,1) in crossing 252.
  task automatic test_model_strobe();
    sgr_ref_model model = new(4, 4, 12, 1, 511);
    tb_event_t got[$];
    longint unsigned rx[$];
    tb_hit_t late;
    tb_frame_t trigger_frame;

    model.reset(100);
    model.add_strobe_fault(2353, 1'b1);
    model.add_strobe_fault(2359, 1'b1);
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));

    // before the window with ToT 1 and 2 (high in the extra strobe's cycle), then
    // the window's first cycle and last cycle, and the first cycle after it
    model.add_hit(hit(0, 0, 0, 249, 8, 1));
    model.add_hit(hit(0, 0, 1, 249, 8, 2));
    model.add_hit(hit(1, 0, 0, 250, 1, 0));
    late = hit(1, 1, 2, 252, 8, 3);
    late.cycle = 2367;
    model.add_hit(late);
    late = hit(1, 1, 3, 253, 0, 1);
    late.cycle = 2368;
    model.add_hit(late);

    // crossings 248 to 255 triggered at latency 400, then CNT_STROBE_ERRORS
    for (int n = 0; n < 3; n++) begin
      trigger_frame = (n < 2) ? frame(15, n + 1, 648 + 4 * n) : frame(21, 25, 660);
      trigger_frame.decode_cycle -= 9;
      model.add_frame(trigger_frame);
    end
    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);

    expect_equal("strobe: events", 8, model.events.size());
    expect_equal("strobe: window edges", 2, model.loose_hits.size());
    expect_equal("strobe: window edges of crossing 248", 0, model.events[0].loose.size());
    expect_equal("strobe: window edges of crossing 249", 1, model.events[1].loose.size());
    expect_equal("strobe: window edges of crossing 251", 2, model.events[3].loose.size());
    expect_equal("strobe: window edges of crossing 254", 0, model.events[6].loose.size());
    expect_equal("strobe: event 1 records", 1, model.events[1].records.size());
    expect_equal("strobe: event 1 hitmap", 16'h0003, model.events[1].records[0].rec.hitmap);
    expect_equal("strobe: event 1 free ToT", 16'h0002, model.events[1].records[0].tot_free);
    expect_equal("strobe: event 2 records", 0, model.events[2].records.size());
    expect_equal("strobe: event 5 count", 253, model.events[5].count);
    expect_equal("strobe: event 5 hitmap", 16'h0008, model.events[5].records[0].rec.hitmap);
    expect_equal("strobe: event 5 free ToT", 0, model.events[5].records[0].tot_free);
    expect_equal("strobe: CNT_STROBE_ERRORS", 2, model.replies[0].lo);
    expect_equal("strobe: CNT_STROBE_ERRORS upper", 2, model.replies[0].hi);

    // A and B each once, within a crossing of their own, with any phase and
    // ToT, pass. Steps 3 on break one rule each.
    for (int step = 0; step < 11; step++) begin
      int unsigned failures;
      as_received(model.events, got);
      case (step)
        0: begin
          place(got, 2, 1, 0, 0, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
        end
        1: begin
          place(got, 1, 1, 0, 0, 7, 9);
          place(got, 5, 1, 1, 2, 0, 15);
        end
        2: begin
          place(got, 3, 1, 0, 0, 4, 4);
          place(got, 3, 1, 1, 2, 3, 0);
          got[1].records[0].tot[1] = 4'd5;
        end
        3: begin
          place(got, 0, 1, 0, 0, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
        end
        4: begin
          place(got, 1, 1, 0, 0, 1, 0);
          place(got, 3, 1, 0, 0, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
        end
        5: place(got, 4, 1, 1, 2, 8, 3);
        6: begin
          place(got, 2, 1, 0, 1, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
        end
        7: begin
          place(got, 2, 1, 0, 0, 9, 0);
          place(got, 4, 1, 1, 2, 8, 3);
        end
        8: begin
          place(got, 2, 1, 0, 0, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
          got[5].records[0].phase[3] = 4'd1;
        end
        9: begin
          place(got, 2, 1, 0, 0, 1, 0);
          place(got, 4, 1, 1, 2, 8, 3);
          got[1].records[0].tot[0] = 4'd2;
        end
        default: begin
          place(got, 2, 1, 0, 0, 1, 0);
          place(got, 6, 1, 1, 2, 8, 3);
        end
      endcase
      failures = strobe_board_failures(model.events, got);
      if ((step < 3) != (failures == 0))
        $fatal(1, "FAIL [topenv seed %0d]: extra strobe step %0d, %0d scoreboard failures", seed, step, failures);
    end

    // With crossings 248 to 251 alone triggered, A must be read and B may be
    // missing, because crossings 252 and 253 are not triggered
    model.reset(100);
    model.add_strobe_fault(2353, 1'b1);
    model.add_strobe_fault(2359, 1'b1);
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));
    model.add_hit(hit(1, 0, 0, 250, 1, 0));
    late = hit(1, 1, 2, 252, 8, 3);
    late.cycle = 2367;
    model.add_hit(late);
    trigger_frame = frame(15, 1, 648);
    trigger_frame.decode_cycle -= 9;
    model.add_frame(trigger_frame);
    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);
    expect_equal("strobe, partly triggered: events", 4, model.events.size());
    for (int step = 0; step < 3; step++) begin
      int unsigned failures;
      as_received(model.events, got);
      if (step < 2) place(got, 2, 1, 0, 0, 1, 0);
      if (step == 1) place(got, 3, 1, 1, 2, 8, 3);
      failures = strobe_board_failures(model.events, got);
      if ((step < 2) != (failures == 0))
        $fatal(1, "FAIL [topenv seed %0d]: partly triggered extra strobe step %0d, %0d scoreboard failures", seed,
               step, failures);
    end
  endtask

  // One crossing of 1,025 records at 48 x 40 regions, its trigger at
  // crossing 700 (decoded in cycle 6428) and an empty event at 704. Reads of
  // CNT_TRUNCATED before the trigger, twice while the large event is open and
  // once after the empty event's header.
  task automatic test_model_truncated();
    sgr_ref_model model = new(48, 40, 12, 1, 511);
    longint unsigned rx[$];
    model.reset(100);
    for (int n = 0; n < 32; n++) model.add_frame(frame(16, 31, 4 * n));
    for (int r = 0; r <= 1024; r++) model.add_hit(hit(r / 40, r % 40, 0, 300, 0, 1));
    model.add_frame(frame(21, 21, 692));
    model.add_frame(frame(1, 0, 700));
    model.add_frame(frame(1, 1, 704));
    model.add_frame(frame(21, 21, 708));
    model.add_frame(frame(21, 21, 740));
    model.add_frame(frame(21, 21, 1200));
    rx.push_back(6478);
    rx.push_back(10428);
    model.compute(rx);
    foreach (model.errors[n]) $fatal(1, "FAIL [topenv] model: %s", model.errors[n]);
    expect_equal("truncated: events", 2, model.events.size());
    expect_equal("truncated: records", 1025, model.events[0].records.size());
    expect_equal("truncated: read before the trigger", 0, model.replies[0].hi);
    expect_equal("truncated: read in the build, lower", 0, model.replies[1].lo);
    expect_equal("truncated: read in the build, upper", 1, model.replies[1].hi);
    expect_equal("truncated: later read in the build, lower", 0, model.replies[2].lo);
    expect_equal("truncated: later read in the build, upper", 1, model.replies[2].hi);
    expect_equal("truncated: read after the next header", 1, model.replies[3].lo);

    // with no next header the event is still open
    rx.pop_back();
    model.compute(rx);
    expect_equal("truncated: read with the event open, lower", 0, model.replies[3].lo);
    expect_equal("truncated: read with the event open, upper", 1, model.replies[3].hi);
  endtask

  // Cost at full rate: clusters in 0.8% of regions per crossing
  task automatic test_load(int unsigned crossings);
    int unsigned first = u_fe.hits.size();
    longint c = crossing + 4;
    for (int unsigned n = 0; n < crossings; n++) begin
      while (crossing < c + n - 2) tick(9);
      for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++) begin
        if ($urandom_range(999) < 8) begin
          bit [15:0] hitmap = 16'($urandom);
          for (int p = 0; p < 16; p++) begin
            if (hitmap[p] && $urandom_range(3) == 0)
              u_fe.drive_pulse(region / REGION_ROWS, region % REGION_ROWS, p, c + n, $urandom_range(8),
                               $urandom_range(1, 140));
          end
        end
      end
    end
    while (!u_fe.idle()) tick(9);
    for (int n = first; n < u_fe.hits.size(); n++) begin
      checks++;
      if (u_fe.hits[n].tot > 15 || u_fe.hits[n].phase > 8 || (n > first && u_fe.hits[n].cycle < u_fe.hits[n-1].cycle))
        $fatal(1, "FAIL [topenv seed %0d] cycle %0d: malformed hit %0d", seed, u_fe.hits[n].cycle, n);
    end
    $display("topenv: %0d hits over %0d crossings", u_fe.hits.size() - first, crossings);
  endtask

  initial begin
    int unsigned load_crossings = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("load_crossings=%d", load_crossings));
    void'($urandom(seed));
    rst_n = 1'b0;
    inject = '0;
    test_fe();
    test_fe_fine();
    test_model();
    test_model_fine();
    test_model_event_numbers();
    test_model_strobe();
    test_model_truncated();
    if (load_crossings != 0) test_load(load_crossings);
    $display("topenv: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
