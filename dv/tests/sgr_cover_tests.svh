// Cover points and the tests that close coverage holes, included in tb_top

// The flat netlist has none of the observation points
`ifndef SGR_NETLIST

// Voted TMR copies of the registers that the cover points follow
function automatic logic [15:0] tmr_vote(input logic [15:0] a, input logic [15:0] b, input logic [15:0] c);
  return (a & b) | (b & c) | (a & c);
endfunction

logic [15:0] cover_latency;
logic [15:0] cover_ctrl;
logic [15:0] cover_service_ratio;

assign cover_latency = tmr_vote(16'(u_dut.u_config.u_latency.copy0_r), 16'(u_dut.u_config.u_latency.copy1_r),
                                16'(u_dut.u_config.u_latency.copy2_r));
assign cover_ctrl = tmr_vote(16'(u_dut.u_config.u_ctrl.copy0_r), 16'(u_dut.u_config.u_ctrl.copy1_r),
                             16'(u_dut.u_config.u_ctrl.copy2_r));
assign cover_service_ratio = tmr_vote(16'(u_dut.u_config.u_service_ratio.copy0_r),
                                      16'(u_dut.u_config.u_service_ratio.copy1_r),
                                      16'(u_dut.u_config.u_service_ratio.copy2_r));

// Discriminator of the previous cycle, the cycle a conversion dates its hit to
logic [PIXELS-1:0] cover_disc_r;

always_ff @(posedge clk) cover_disc_r <= disc;

// Conversions of this cycle that made a hit, from the front-end model's hit
// list. The model adds them just after the edge that starts the cycle, so we
// look a little later in the same cycle.
logic cover_tdc_hit = 1'b0;
logic cover_tdc_hit_without_disc = 1'b0;
logic cover_tdc_hit_late_pulse = 1'b0;
int unsigned cover_hits_seen = 0;

always @(posedge clk) begin
  int unsigned index;
  #2;
  cover_tdc_hit = 1'b0;
  cover_tdc_hit_without_disc = 1'b0;
  cover_tdc_hit_late_pulse = 1'b0;
  if (u_fe.hits.size() < cover_hits_seen) cover_hits_seen = 0;
  for (int n = int'(cover_hits_seen); n < u_fe.hits.size(); n++) begin
    index = u_fe.pixel_index(u_fe.hits[n].col, u_fe.hits[n].row, u_fe.hits[n].pixel);
    cover_tdc_hit = 1'b1;
    if (!disc[index] && !cover_disc_r[index]) cover_tdc_hit_without_disc = 1'b1;
    if (u_fe.hits[n].late_pulse) cover_tdc_hit_late_pulse = 1'b1;
  end
  cover_hits_seen = u_fe.hits.size();
end

sgr_cover #(
  .N_LANES    (N_LANES),
  .MAX_LATENCY(MAX_LATENCY),
  .FINE_W     (FINE_W)
) u_cover (
  .i_clk             (clk),
  .i_rst_n           (rst_n),
  .i_bx_strobe       (bx_strobe),
  .i_cmd_data        (cmd_data),
  .i_cmd_valid       (cmd_valid),
  .i_disc_any        (|disc),
  .i_tdc_any             (|u_fe.o_tdc_hit),
  .i_tdc_hit             (cover_tdc_hit),
  .i_tdc_hit_without_disc(cover_tdc_hit_without_disc),
  .i_tdc_hit_late_pulse  (cover_tdc_hit_late_pulse),
  .i_word_valid      (u_dut.u_framer.i_word_valid),
  .i_word_ready      (u_dut.u_framer.o_word_ready),
  .i_word_control    (u_dut.u_framer.i_word.control),
  .i_word            (u_dut.u_framer.i_word.word),
  .i_latency         (cover_latency),
  .i_ctrl            (cover_ctrl),
  .i_service_ratio   (cover_service_ratio)
);

`endif

// Traffic at every active lane count and at service ratios 0, 2 (acts as 4),
// 4, 7 and 64. The lanes change only while the link is idle, and the receiver
// lines the lanes up again at the next alignment frame. Frames that leave
// before that alignment are lost to the receiver, so its errors are checked
// from the alignment on, and the counter rotation is not checked.
task automatic test_lanes_ratio();
  int unsigned ratios[5] = '{0, 2, 4, 7, 64};
  int unsigned step = 0;
  int unsigned errors_before;
  check_counter_rotation = 0;
  chip_reset();
  lock_link();
  for (int lanes = N_LANES; lanes >= 1; lanes--) begin
    for (int n = 0; n < 2; n++) begin
      int unsigned ratio = ratios[step % 5];
      longint start;
      step++;
      write_reg(5'h02, 16'(lanes - 1));
      write_reg(5'h03, 16'(ratio));
      u_cmd.wait_idle();
      tick(20);
      u_rx.set_active_lanes(lanes);
      tick(2600);
      errors_before = u_rx.errors;
      read_reg(5'h02);
      read_reg(5'h03);
      start = crossing + 8;
      random_traffic(start, start + 300, 400, 8, 60, 20);
      wait_crossing(start + 300 + 400 + 20);
      drain();
      if (u_rx.errors != errors_before)
        $fatal(1, "FAIL [%s seed %0d] cycle %0d: %0d lanes, ratio %0d: lane receiver reported %0d errors, last: %s",
               setup, seed, cycle, lanes, ratio, u_rx.errors - errors_before, u_rx.last_error);
    end
  end
  errors_before = u_rx.errors;
  read_counters();
  drain();
  check_epoch();
  if (u_rx.errors != errors_before)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: lane receiver reported %0d errors, last: %s", setup, seed, cycle,
           u_rx.errors - errors_before, u_rx.last_error);
endtask

// A frame of every kind whose second symbol has one bit flipped, so it is
// bad but its first symbol still names the kind, each between good triggers
// on hits. Then sync frames whose second symbol is valid but not 31, good
// no-op frames and a global pulse to bit 4 alone, which has no effect. Every
// bad frame must count one command error.
task automatic test_commands();
  int unsigned latency = 100;
  int unsigned first_values[11] = '{0, 5, 16, 17, 18, 19, 20, 21, 22, 23, 24};
  int unsigned rounds = 16;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (int round = 0; round < rounds; round++) begin
    hit_and_trigger(start + 30 * round, latency);
    if (round < 11) begin
      bit [7:0] second = tb_symbol($urandom_range(31)) ^ (8'h01 << $urandom_range(7));
      u_cmd.send_raw(tb_symbol(first_values[round]), second);
    end else if (round < 14) begin
      u_cmd.send_raw(tb_symbol(16), tb_symbol($urandom_range(30)));
    end else if (round == 14) begin
      u_cmd.send_noop();
      u_cmd.send_noop();
    end else begin
      u_cmd.send_gpulse(5'b10000);
    end
    read_reg(5'h16);
  end
  wait_crossing(start + 30 * rounds + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Queues a clear or ECR frame for the frame that starts in crossing c0
task automatic command_at(longint c0, bit clear);
  wait_crossing(c0 - 1);
  expect_model(u_cmd.next_frame_crossing() == c0 && u_cmd.queued_frames() == 0,
               $sformatf("command frame for crossing %0d, next free frame at %0d with %0d queued", c0,
                         u_cmd.next_frame_crossing(), u_cmd.queued_frames()));
  if (clear) u_cmd.send_clear();
  else u_cmd.send_ecr();
  wait_crossing(c0 + 4);
  expect_model(u_cmd.log[u_cmd.log.size()-1].crossing == c0 &&
               u_cmd.log[u_cmd.log.size()-1].kind == (clear ? FR_CLEAR : FR_ECR),
               $sformatf("command frame expected at crossing %0d", c0));
endtask

// Auto-triggered injections whose internal trigger falls on each of the four
// crossings of an ECR frame, and then of a clear frame. The events of the
// clear frame's crossings must come out header-only and incomplete, the
// others whole, and the model decides the event numbers around the ECR.
task automatic test_internal_frames();
  region_config_t layout[];
  injection_t fired[$];
  int unsigned latency = 64;
  int unsigned internal_events = 0;
  int unsigned delay = $urandom_range(10, 30);
  calib_reset();
  lock_link();
  program_latency(latency);
  inject_requests.delete();
  inj_conf_value = 16'h0010;
  for (int x = 0; x < REGION_COLS; x++) begin
    random_config(layout, 0, 12);
    layout[$urandom_range(REGION_ROWS - 1)].inject_enable[$urandom_range(15)] = 1'b1;
    chain_write(x, 1'b0, layout);
  end
  pixcfg_load();
  set_ctrl(1'b1, 1'b0);

  for (int kind = 0; kind < 2; kind++) begin
    for (int position = 0; position < 4; position++) begin
      longint target;
      longint c0;
      set_inj_conf(delay, $urandom_range(8));
      send_injection($urandom_range(9, 140));
      settle(20);
      injections(fired);
      target = fired[fired.size()-1].fire_crossing + latency;
      c0 = u_cmd.frame_crossing_of(target);
      command_at(c0, kind == 1);
      delay++;

      // the next injection frame must wait for the end of a clear
      tick(kind == 1 ? 400 : 40);
    end
  end
  tick(200);
  read_counters();
  drain();
  injections(fired);
  check_inject_port(fired);
  check_epoch();
  check_link_clean();
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) if (u_rx.events[n].internal) internal_events++;
  if (internal_events != 8) fail($sformatf("expected 8 internal events, seen %0d", internal_events));
endtask

// One crossing with a record in every region, one with exactly 1,024 records
// and one with 1,025, each triggered. A build of more than 1,024 regions cuts
// the first and the last at 1,024 records with the truncated flag, and sends
// the second whole.
task automatic test_truncation();
  int unsigned latency = 100;
  int unsigned regions = REGION_COLS * REGION_ROWS;
  int unsigned sizes[3];
  int unsigned order[$];
  int unsigned truncated = 0;
  int unsigned full = 0;
  longint t0;
  if (regions <= MAX_RECORDS)
    $fatal(1, "FAIL [%s seed %0d]: truncation needs more than %0d regions, the build has %0d", setup, seed,
           MAX_RECORDS, regions);
  sizes = '{regions, MAX_RECORDS, MAX_RECORDS + 1};
  chip_reset();
  lock_link();
  set_latency(latency);
  t0 = u_cmd.next_frame_crossing() + latency + 16;
  wait_crossing(t0 - latency - 6);

  // Crossings t0 - latency, + 4 and + 8, each with its own random set of
  // regions. Each crossing takes its pixels from its own row of the region,
  // because a pulse still high from an earlier set would give no new edge.
  for (int n = 0; n < 3; n++) begin
    order.delete();
    for (int unsigned region = 0; region < regions; region++) order.push_back(region);
    order.shuffle();
    for (int unsigned k = 0; k < sizes[n]; k++)
      u_fe.drive_pulse(order[k] / REGION_ROWS, order[k] % REGION_ROWS, 4 * n + $urandom_range(3),
                       t0 - latency + 4 * n, $urandom_range(8), random_length());
  end
  for (int n = 0; n < 3; n++) u_cmd.trigger_at(longint'(t0 + 4 * n), tag_for(t0 + 4 * n));
  wait_crossing(t0 + 20);

  // The counters are read once the events are out, because the specification
  // does not say when in the build of an event CNT_TRUNCATED counts it.
  drain();
  read_counters();
  drain();
  check_epoch();
  check_link_clean();

  // the model decides every flag; this confirms that the run reached both sides of the limit
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    if (u_rx.events[n].truncated && u_rx.events[n].record_count == MAX_RECORDS) truncated++;
    if (!u_rx.events[n].truncated && u_rx.events[n].record_count == MAX_RECORDS) full++;
  end
  if (truncated != 2 || full != 1)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: expected 2 truncated events and 1 whole event of %0d records, seen %0d and %0d",
           setup, seed, cycle, MAX_RECORDS, truncated, full);
endtask

// One event of 1,025 records and an empty event after it, with CNT_TRUNCATED
// read before the trigger, every 600 cycles while the large event is built
// and sent, and once the empty event's header is in. Reads that far apart
// never find the reply FIFO full behind the event. A read from the trigger to
// the last data word may see the count with or without the event, and the
// model takes both values there and one value elsewhere.
task automatic test_truncation_reads();
  int unsigned latency = 100;
  int unsigned regions = REGION_COLS * REGION_ROWS;
  int unsigned order[$];
  int unsigned open_reads = 0;
  string values = "";
  longint t0;
  longint unsigned start;
  if (regions <= MAX_RECORDS)
    $fatal(1, "FAIL [%s seed %0d]: truncation needs more than %0d regions, the build has %0d", setup, seed,
           MAX_RECORDS, regions);
  chip_reset();
  lock_link();
  set_latency(latency);
  t0 = u_cmd.next_frame_crossing() + latency + 16;
  wait_crossing(t0 - latency - 6);

  for (int unsigned region = 0; region < regions; region++) order.push_back(region);
  order.shuffle();
  for (int unsigned k = 0; k <= MAX_RECORDS; k++)
    u_fe.drive_pulse(order[k] / REGION_ROWS, order[k] % REGION_ROWS, $urandom_range(15), t0 - latency,
                     $urandom_range(8), random_length());
  u_cmd.trigger_at(longint'(t0), tag_for(t0));
  u_cmd.trigger_at(longint'(t0 + 4), tag_for(t0 + 4));
  read_reg(5'h15);

  // reads while the large event is built, until the empty event's header is in
  wait_crossing(t0);
  start = cycle;
  while (u_rx.events.size() < epoch_first_event + 2) begin
    if (cycle - start > 100000) fail("the two events did not arrive");
    read_reg(5'h15);
    tick(600);
  end
  tick(200);
  read_reg(5'h15);
  drain();
  check_epoch();
  check_link_clean();

  foreach (model.replies[n])
    if (model.replies[n].addr == 5'h15 && model.replies[n].lo != model.replies[n].hi) open_reads++;
  for (int n = epoch_first_service; n < u_rx.services.size(); n++)
    if (u_rx.services[n].is_reply && u_rx.services[n].addr == 5'h15)
      values = {values, $sformatf(" %0d", u_rx.services[n].value)};
  $display("CNT_TRUNCATED read as%s, %0d of the reads while the event was open", values, open_reads);
  if (!u_rx.events[epoch_first_event].truncated) fail("the event of 1,025 records arrived without the truncated flag");
  if (open_reads < 3)
    fail($sformatf("expected at least three reads while the truncated event was open, %0d were", open_reads));
endtask

`SGR_TEST(truncation_reads)

// A two-nibble slip while the link alternates sync and no-op frames. At the
// old alignment every other frame starts with the sync frame's second symbol
// and the frames between are good no-ops, so the decoder must lose lock on
// eight misaligned syncs and never on a run of bad frames.
task automatic test_misaligned_syncs();
  int unsigned latency = 100;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (int round = 0; round < 6; round++) hit_and_trigger(start + 13 * round, latency);
  wait_crossing(start + 13 * 6 + latency + 20);
  u_cmd.wait_idle();
  tick(500);

  u_cmd.slip(2);
  repeat (12) begin
    u_cmd.send_sync(1);
    u_cmd.send_noop();
  end
  lock_link();
  tick(400);
  read_reg(5'h08);
  read_reg(5'h17);
  start = crossing + 8;
  for (int round = 0; round < 12; round++) hit_and_trigger(start + 13 * round, latency);
  wait_crossing(start + 13 * 12 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  expect_model(model.unlock_cycles.size() == 1 && model.lock_cycles.size() == 2,
               $sformatf("model saw %0d lock losses and %0d locks, expected 1 and 2", model.unlock_cycles.size(),
                         model.lock_cycles.size()));
  check_link_clean();
endtask

// PRBS mode holds every event back, so matched records wait in their
// buffers. The other regions of column 0 first get more records than the
// column FIFO holds, then region 0 of column 0 gets one record in each of
// BUFFER_DEPTH crossings, all triggered. Once all of them are matched one more
// record arrives in that region, and it must be lost and flag its own event.
localparam int unsigned COLUMN_FIFO_DEPTH = 16;

task automatic test_matched_overflow();
  int unsigned latency = 40;
  int unsigned fill = COLUMN_FIFO_DEPTH / (REGION_ROWS - 1) + 2;
  longint selected[$];
  longint s0;
  longint extra;
  int unsigned words_before;
  bit found = 0;
  check_counter_rotation = 0;
  chip_reset();
  lock_link();
  set_latency(latency);
  quiet();

  write_reg(5'h02, 16'(N_LANES - 1) | 16'h0004);
  u_cmd.wait_idle();
  u_rx.set_prbs(1);
  words_before = framer_words.size();
  tick(200);

  // Each pulse is shorter than a crossing and lands on a pixel of its own, so
  // that every crossing makes exactly one new record in its region.
  s0 = crossing + 12;
  for (int n = 0; n < int'(fill); n++) begin
    for (int row = 1; row < REGION_ROWS; row++)
      u_fe.drive_pulse(0, row, n % 16, s0 + n, $urandom_range(8), $urandom_range(1, 8));
    selected.push_back(s0 + n);
  end
  for (int n = 0; n < BUFFER_DEPTH; n++) begin
    u_fe.drive_pulse(0, 0, n, s0 + fill + n, $urandom_range(8), $urandom_range(1, 8));
    selected.push_back(s0 + fill + n);
  end
  extra = s0 + fill + BUFFER_DEPTH - 1 + latency + 12;
  u_fe.drive_pulse(0, 0, 15, extra, $urandom_range(8), $urandom_range(1, 8));
  selected.push_back(extra);
  foreach (selected[n]) trigger(selected[n] + latency);
  wait_crossing(extra + latency + 40);
  u_cmd.wait_idle();
  tick(500);
  if (u_rx.prbs_bits_checked == 0 || u_rx.prbs_errors != 0 || framer_words.size() != words_before)
    fail($sformatf("PRBS mode expected clean with no event word, seen %0d errors in %0d bits and %0d words",
                   u_rx.prbs_errors, u_rx.prbs_bits_checked, framer_words.size() - words_before));

  write_reg(5'h02, 16'(N_LANES - 1));
  u_cmd.wait_idle();
  u_rx.set_prbs(0);
  tick(3000);
  drain();
  read_counters();
  drain();
  check_epoch();
  check_link_clean();

  // the model requires the flag; this confirms that the run reached the full buffer
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    if (u_rx.events[n].count != 32'(extra)) continue;
    found = 1;
    if (!u_rx.events[n].overflow || u_rx.events[n].records.size() != 0)
      fail($sformatf("event of crossing %0d expected with the overflow flag and no record, seen %s", extra,
                     board_text.flags_text(u_rx.events[n])));
  end
  if (!found) fail($sformatf("no event for crossing %0d", extra));
endtask

// Self-triggers while the link loses lock and relocks at each of the other
// three nibble alignments. Internal triggers must go on while the decoder is
// unlocked, with none missing or repeated when the lock comes or goes. Every
// region is in hit-OR group 0 after reset, so SELFTRIG bit 1 fires on any hit.
task automatic test_relock_selftrig();
  int unsigned latency = 64;
  int unsigned internal_events = 0;
  longint start;
  longint slips[3];
  int unsigned next_slip = 0;
  calib_reset();
  lock_link();
  program_latency(latency);
  write_reg(5'h05, 16'h0002);
  set_ctrl(1'b0, 1'b1);
  read_expect(5'h05, 16'h0002, " (SELFTRIG)");

  start = crossing + 10;
  slips = '{start + 100, start + 550, start + 1000};
  for (longint c = start; c < start + 1500; c += $urandom_range(2, 6)) begin
    wait_crossing(c - 3);
    if (next_slip < 3 && c >= slips[next_slip]) begin
      u_cmd.slip(1);
      next_slip++;
    end
    u_fe.drive_pulse($urandom_range(REGION_COLS - 1), $urandom_range(REGION_ROWS - 1), $urandom_range(15), c,
                     $urandom_range(8), $urandom_range(9, 80));
  end
  wait_crossing(start + 1500 + latency + 20);
  lock_link();
  tick(400);
  read_counters();
  drain();
  check_epoch();
  expect_model(model.unlock_cycles.size() == 3 && model.lock_cycles.size() == 4,
               $sformatf("model saw %0d lock losses and %0d locks, expected 3 and 4", model.unlock_cycles.size(),
                         model.lock_cycles.size()));
  check_link_clean();
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) if (u_rx.events[n].internal) internal_events++;
  $display("relock_selftrig: %0d internal events", internal_events);
  if (internal_events == 0) fail("no internal event");
endtask

// Register reads across the end of a PIXCFG_DATA read, so that one is decoded
// in the cycle in which the chain read returns its reply. Every frame is
// decoded at the same offset modulo 36 cycles, so each round first moves the
// strobe rhythm earlier by 0 to 35 cycles with early strobes, at most 7 cycles
// each. The replies of both reads must arrive, each with its value.
task automatic test_pixcfg_meet();
  region_config_t layout[];
  u_cmd.set_nibble_phase(0);
  calib_reset();
  lock_link();
  random_config(layout, 30, 30);
  chain_write(0, 1'b0, layout);

  for (int offset = 0; offset < 36; offset++) begin
    int unsigned frames_before = u_cmd.log.size();
    int unsigned shift = offset;
    longint unsigned decode = 0;

    read_reg(5'h07);
    while (decode == 0) begin
      for (int n = frames_before; n < u_cmd.log.size(); n++)
        if (u_cmd.log[n].kind == FR_RDREG && u_cmd.log[n].second == tb_symbol(7)) decode = u_cmd.log[n].decode_cycle;
      tick();
    end

    while (shift > 0) begin
      int unsigned step = (shift > 7) ? 7 : shift;
      early_strobe(9 - step);
      shift -= step;
      tick(9);
    end

    // One read a frame, decoded from about 330 to 520 cycles after the chain
    // read. The model counts every read of that window against the reply
    // FIFO, so six reads keep it clear of a possible full FIFO.
    while (cycle < decode + 300) tick();
    repeat (6) read_reg(5'($urandom_range(6)));
    while (cycle < decode + 600) tick();
  end

  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Two rounds of counter reads while large events fill one lane, so that
// reads meet the full reply FIFO, then CNT_REPLY_DROPS once the lane is
// quiet. The model decides which reads are answered and the count.
task automatic test_reply_drops();
  int unsigned latency = 100;
  int unsigned crossings = 10;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (int k = 0; k < crossings; k++) begin
    wait_crossing(start + 4 * k - 3);
    for (int x = 0; x < REGION_COLS; x++) begin
      for (int y = 0; y < REGION_ROWS; y++) begin
        for (int p = 0; p < 16; p++) u_fe.drive_pulse(x, y, p, start + 4 * k, $urandom_range(8), $urandom_range(9, 60));
      end
    end
    trigger(start + 4 * k + latency);
  end
  wait_crossing(start + 4 * crossings + latency + 4);
  read_counters();
  read_counters();
  u_cmd.wait_idle();
  tick(6000);
  read_reg(5'h1C);
  drain();
  check_epoch();
  check_link_clean();
  $display("reply_drops: %0d reads, %0d dropped", model.replies.size(), board.replies_dropped);
  if (board.replies_dropped == 0) fail("no read met a full reply FIFO");
endtask

// Missing strobes until CNT_STROBE_ERRORS saturates, with a read on the way
// up and two after. Every crossing without its strobe adds exactly one error
// and changes nothing else, so the triggers after it must come out exact.
task automatic test_counter_saturation();
  int unsigned skips = 65600;
  int unsigned latency = 100;
  longint unsigned first;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  read_reg(5'h19);
  u_cmd.wait_idle();
  tick(100);

  first = cycle + u_pll.cycles_to_next_strobe();
  for (int n = 0; n < int'(skips); n++) begin
    u_pll.skip_strobe();
    model.add_strobe_fault(first + 64'(9 * n), 1'b0);
  end
  while (cycle < first + 9 * 65000) tick(900);
  read_reg(5'h19);
  while (cycle < first + 9 * skips + 200) tick(900);
  read_reg(5'h19);

  start = crossing + 8;
  for (int round = 0; round < 8; round++) hit_and_trigger(start + 5 * round, latency);
  wait_crossing(start + 40 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

`SGR_TEST(internal_frames)
`SGR_TEST(truncation)
`SGR_TEST(misaligned_syncs)
`SGR_TEST(matched_overflow)
`SGR_TEST(relock_selftrig)
`SGR_TEST(reply_drops)
`SGR_TEST(pixcfg_meet)
`SGR_TEST(counter_saturation)
