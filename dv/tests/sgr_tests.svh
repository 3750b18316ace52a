// Top-level tests, included in tb_top

// Epoch bookkeeping: everything since the last chip reset
longint unsigned epoch_reset_cycle = 0;
longint unsigned epoch_crossing0_cycle = 0;
int unsigned epoch_first_event = 0;
int unsigned epoch_first_service = 0;
int unsigned epoch_first_frame = 0;
int unsigned epoch_first_trigger = 0;
int unsigned epoch_first_hit = 0;
int unsigned epoch_first_slip = 0;
int unsigned epoch_first_inject = 0;
longint unsigned upset_cycles[$];
bit check_counter_rotation = 1;

// CTRL bit 6 as the tests last wrote it, kept by every later write of CTRL,
// and the open limits and store size of cluster building
localparam int unsigned CLUSTER_BIT = 6;
localparam int unsigned CLUSTER_RECORD_LIMIT = 32;
localparam int unsigned CLUSTER_COUNT_LIMIT = 16;
localparam int unsigned CLUSTER_STORE_RECORDS = 64;
bit cluster_mode = 1'b0;

sgr_ref_model model = new(REGION_COLS, REGION_ROWS, BUFFER_DEPTH, N_LANES, MAX_LATENCY);
sgr_scoreboard board;
sgr_scoreboard board_text = new("", 0);

// Clock and reset
task automatic tick(int unsigned cycles = 1);
  repeat (cycles) @(posedge clk);
  #2;
endtask

task automatic wait_crossing(longint target);
  while (crossing < target) tick();
endtask

// Chip reset of the given length; returns in crossing 0
task automatic chip_reset(int unsigned cycles = 8);
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  tick(cycles);
  @(posedge clk);
  #1;
  rst_n = 1'b1;
  start_epoch(cycle);
endtask

// A new epoch after i_rst_n went high in cycle released. The logic keeps
// running for TB_RESET_DELAY cycles after an assertion, so the epoch's
// bookkeeping waits until the reset has reached it. Returns in crossing 0.
task automatic start_epoch(longint unsigned released);
  while (cycle < released + TB_RESET_DELAY) tick();
  epoch_reset_cycle = released;
  epoch_first_event = u_rx.events.size();
  epoch_first_service = u_rx.services.size();
  epoch_first_frame = u_cmd.log.size();
  epoch_first_trigger = u_cmd.triggers_sent;
  epoch_first_hit = u_fe.hits.size();
  epoch_first_slip = u_cmd.slip_crossings.size();
  epoch_first_inject = inject_log.size();
  upset_cycles.delete();
  while (crossing < 0) tick();
  epoch_crossing0_cycle = cycle - phase;
  u_rx.region_cols = REGION_COLS;
  u_rx.region_rows = REGION_ROWS;
endtask

task automatic lock_link();
  u_cmd.wait_locked_estimate();
  tick(40);
endtask

// Register access through the command link
task automatic write_reg(bit [4:0] addr, bit [15:0] data);
  /*verilator no_inline_task*/
  u_cmd.send_write(addr, data);
endtask

task automatic read_reg(bit [4:0] addr);
  /*verilator no_inline_task*/
  u_cmd.send_read(addr);
endtask

task automatic read_counters();
  /*verilator no_inline_task*/
  for (int addr = 16; addr <= 28; addr++) read_reg(5'(addr));
endtask

// Tag of the frame that will carry crossing t, so that triggers sharing a frame agree
function automatic bit [3:0] tag_for(longint t);
  /*verilator no_inline_task*/
  longint c0 = u_cmd.frame_crossing_of(t);
  return 4'((c0 / 4) % 16);
endfunction

// Frames kept for triggers with the BCR flag, so random triggers stay out of them
bit reserved_frames[longint];

task automatic trigger(longint t);
  /*verilator no_inline_task*/
  if (reserved_frames.exists(u_cmd.frame_crossing_of(t))) return;
  u_cmd.trigger_at(longint'(t), tag_for(t));
endtask

// A cluster of up to four pixels in a 2 x 2 square anywhere in the matrix, so
// it may span regions. Phases are one value or that value plus one, and
// lengths give every ToT from 0 to beyond saturation.
task automatic random_cluster(longint at);
  /*verilator no_inline_task*/
  int unsigned x = $urandom_range(REGION_COLS * 4 - 1);
  int unsigned y = $urandom_range(REGION_ROWS * 4 - 1);
  int unsigned base_phase = $urandom_range(8);
  int unsigned fired = 0;
  for (int dx = 0; dx < 2; dx++) begin
    for (int dy = 0; dy < 2; dy++) begin
      int unsigned px = x + dx;
      int unsigned py = y + dy;
      if (px >= REGION_COLS * 4 || py >= REGION_ROWS * 4) continue;
      if (fired != 0 && $urandom_range(99) < 50) continue;
      begin
        int unsigned pixel_phase = base_phase + (($urandom_range(3) == 0 && base_phase < 8) ? 1 : 0);
        int unsigned length = random_length();
        u_fe.drive_pulse(px / 4, py / 4, 4 * (py % 4) + (px % 4), at, pixel_phase, length);
        fired++;
      end
    end
  end
endtask

function automatic int unsigned random_length();
  /*verilator no_inline_task*/
  case ($urandom_range(9))
    0: return $urandom_range(1, 8);
    1: return $urandom_range(140, 200);
    default: return $urandom_range(9, 130);
  endcase
endfunction

// Hits, frames and received events of this epoch into the model and scoreboard
task automatic check_epoch(bit prefix_only = 0, longint unsigned until_cycle = NEVER, bit with_replies = 1);
  /*verilator no_inline_task*/
  tb_event_t got[$];
  tb_service_t services[$];
  longint unsigned header_cycles[$];

  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    if (u_rx.events[n].header_cycle < until_cycle) got.push_back(u_rx.events[n]);
  end
  for (int n = epoch_first_service; n < u_rx.services.size(); n++) begin
    if (u_rx.services[n].cycle < until_cycle) services.push_back(u_rx.services[n]);
  end
  foreach (got[n]) header_cycles.push_back(got[n].header_cycle);
  if ($test$plusargs("dump_events"))
    foreach (got[n])
      $display("event %0d: cycle %0d %s %s", n, got[n].header_cycle,
               board_text.header_text(got[n].count, got[n].tag, got[n].event_num), board_text.flags_text(got[n]));
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++)
    if (u_cmd.log[n].kind == FR_CLEAR)
      $display("clear decoded in cycle %0d, n0 in crossing %0d", u_cmd.log[n].decode_cycle, u_cmd.log[n].crossing);
  load_model();
  model.compute(header_cycles);
  check_model_errors();
  board = new(setup, seed);
  board.check_events(model.events, got, prefix_only);
  if (!prefix_only) check_queue_outcomes();
  if (!prefix_only && with_replies) board.check_replies(model.replies, services);
  if (!prefix_only && check_counter_rotation) board.check_rotation(services);
  board.summary();
endtask

// A model error marks a case the model does not predict, so waiting on its
// expected events would only run into the cycle limit
task automatic check_model_errors();
  if (model.errors.size() == 0) return;
  foreach (model.errors[n]) $display("model error: %s", model.errors[n]);
  $fatal(1, "FAIL [%s seed %0d] cycle %0d: model: %s", setup, seed, cycle, model.errors[0]);
endtask

task automatic load_model();
  /*verilator no_inline_task*/
  model.reset(epoch_crossing0_cycle);
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) model.add_hit(u_fe.hits[n]);
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) model.add_frame(u_cmd.log[n]);
  for (int n = epoch_first_slip; n < u_cmd.slip_crossings.size(); n++)
    model.add_slip_nibble(u_cmd.slip_crossings[n], u_cmd.slip_values[n], u_cmd.slip_cycles[n]);
  foreach (upset_cycles[n]) model.add_upset(upset_cycles[n]);
  load_stream();
endtask

// Wait until every expected event and reply has arrived, then a little
// longer. A model run replays the whole epoch, so it runs again only when
// what has arrived could be complete, or when new headers or hits arrived
// and 4,000 cycles have passed. The headers decide latency writes, so they
// go into every run.
task automatic drain(int unsigned timeout_cycles = 200000, bit wait_replies = 1, int unsigned tail_cycles = 3000);
  longint unsigned start = cycle;
  longint unsigned computed_at = 0;
  int unsigned expected_events = 0;
  int unsigned expected_replies = 0;
  int unsigned events_used = 0;
  int unsigned hits_used = 0;
  bit computed = 0;
  u_cmd.wait_idle();
  while (!u_fe.idle()) tick(9);
  forever begin
    int unsigned events = u_rx.events.size() - epoch_first_event;
    int unsigned replies = 0;
    bit complete;
    for (int n = epoch_first_service; n < u_rx.services.size(); n++) if (u_rx.services[n].is_reply) replies++;
    complete = events >= expected_events && (replies >= expected_replies || !wait_replies);
    if (!computed || complete ||
        ((events != events_used || u_fe.hits.size() != hits_used || model.queue_waiting) &&
         cycle - computed_at >= 4000)) begin
      longint unsigned header_cycles[$];
      tb_service_t services[$];
      for (int n = epoch_first_event; n < u_rx.events.size(); n++) header_cycles.push_back(u_rx.events[n].header_cycle);
      for (int n = epoch_first_service; n < u_rx.services.size(); n++) services.push_back(u_rx.services[n]);
      load_model();
      model.compute(header_cycles);
      check_model_errors();
      expected_events = model.events.size();
      expected_replies = replies_expected(model.replies, services, cycle);
      events_used = events;
      hits_used = u_fe.hits.size();
      computed_at = cycle;
      computed = 1;
      if (events >= expected_events && (replies >= expected_replies || !wait_replies)) break;
    end
    // The lost and dropped flags received tell triggers lost to a full event queue from a stopped stream
    if (cycle - start > timeout_cycles) begin
      int unsigned lost = 0;
      int unsigned dropped = 0;
      for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
        lost += int'(u_rx.events[n].lost);
        dropped += int'(u_rx.events[n].dropped);
      end
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: expected %0d events and %0d replies, received %0d and %0d (%0d with the lost flag, %0d dropped)",
             setup, seed, cycle, expected_events, expected_replies, events, replies, lost, dropped);
    end
    tick(500);
  end
  tick(tail_cycles);
  u_rx.flush_open_event();
endtask

task automatic check_link_clean();
  /*verilator no_inline_task*/
  if (u_rx.errors != 0)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: lane receiver reported %0d errors, last: %s", setup, seed, cycle,
           u_rx.errors, u_rx.last_error);
endtask

// Random clusters in every crossing of [first, last), triggers on crossings
// that carry hits with the given percentage and random triggers besides
task automatic random_traffic(longint first, longint last, int unsigned latency, int unsigned cluster_permille,
                              int unsigned hit_trigger_percent, int unsigned random_trigger_permille);
  for (longint c = first; c < last; c++) begin
    bit busy = 0;
    wait_crossing(c - 3);
    /*verilator unroll_disable*/
    for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++) begin
      if ($urandom_range(999) < cluster_permille) begin
        random_cluster(c);
        busy = 1;
      end
    end
    if (busy && $urandom_range(99) < hit_trigger_percent) trigger(c + latency);
    if ($urandom_range(999) < random_trigger_permille) trigger(c + latency);
  end
endtask

// CTRL bit 5 with the lanes at their reset value
task automatic set_fine(bit on);
  write_reg(5'h02, 16'(N_LANES - 1) | (16'(on) << 5) | (16'(cluster_mode) << CLUSTER_BIT));
  u_cmd.wait_idle();
  tick(100);
endtask

task automatic set_latency(int unsigned latency);
  if (latency != 400) begin
    write_reg(5'h01, 16'(latency));
    u_cmd.wait_idle();
    tick(100);
  end
endtask

// Exact hit time on random clusters and random triggers
task automatic test_exact_hits();
  int unsigned latency = 400;
  int unsigned crossings = 4000;
  int unsigned cluster_permille = 6;
  int unsigned trigger_percent = 60;
  int unsigned random_permille = 20;
  int unsigned fine = 0;
  bit fine_given;
  longint start;
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("crossings=%d", crossings));
  void'($value$plusargs("cluster_permille=%d", cluster_permille));
  void'($value$plusargs("trigger_percent=%d", trigger_percent));
  void'($value$plusargs("random_permille=%d", random_permille));
  fine_given = $value$plusargs("fine=%d", fine);
  setup = $sformatf("%s latency %0d fine %0d", setup, latency, fine);
  chip_reset();
  lock_link();
  set_latency(latency);
  if (fine_given) set_fine(fine != 0);
  read_reg(5'h01);
  start = crossing + 8;
  random_traffic(start, start + crossings, latency, cluster_permille, trigger_percent, random_permille);
  wait_crossing(start + crossings + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_fine_flags(fine != 0);
  if (u_fe.early_permille != 0) check_late_pulses();
  check_link_clean();
endtask

// Early conversions must have made hits whose pulse starts after their own cycle
task automatic check_late_pulses();
  int unsigned late = 0;
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) late += int'(u_fe.hits[n].late_pulse);
  $display("exact_hits: %0d of %0d hits have their pulse from the cycle after their own", late,
           u_fe.hits.size() - epoch_first_hit);
  if (late == 0) fail("no hit has its pulse from the cycle after its own, though edges convert early");
endtask

// Empty-event latency at every pattern position and nibble phase, with
// cluster building on or off (+cluster)
task automatic test_empty_latency();
  longint unsigned measured[$];
  int unsigned cluster = 0;
  void'($value$plusargs("cluster=%d", cluster));
  setup = $sformatf("%s cluster %0d", setup, cluster);
  for (int unsigned nibble_phase = 0; nibble_phase < 9; nibble_phase++) begin
    u_cmd.set_nibble_phase(nibble_phase);
    chip_reset();
    lock_link();

    // the shortest latency, so that the selected crossings are valid and the events carry data
    set_latency(32);
    if (cluster != 0) set_cluster(1'b1);
    for (int position = 0; position < 4; position++) begin
      longint t = u_cmd.next_frame_crossing() + 8 + position;
      int unsigned frames_before = u_cmd.log.size();
      int unsigned headers_before = framer_headers.size();
      tb_frame_t frame;
      bit found = 0;
      u_cmd.trigger_at(longint'(t), 4'(position + 1));
      while (framer_headers.size() == headers_before) begin
        tick();
        if (crossing > t + 100)
          $fatal(1, "FAIL [%s seed %0d] cycle %0d: no header entered the framer for the trigger at crossing %0d",
                 setup, seed, cycle, t);
      end
      for (int n = frames_before; n < u_cmd.log.size(); n++) begin
        if (u_cmd.log[n].kind == FR_TRIGGER) begin
          frame = u_cmd.log[n];
          found = 1;
        end
      end
      if (!found || frame.crossing + position != t)
        $fatal(1, "FAIL [%s seed %0d] cycle %0d: trigger frame for crossing %0d not found in the link log", setup,
               seed, cycle, t);
      begin
        longint unsigned delay = framer_headers[headers_before] - frame.decode_cycle;
        $display("empty-event latency: nibble phase %0d position %0d: %0d cycles", nibble_phase, position, delay);
        if (delay > 48)
          $fatal(1, "FAIL [%s seed %0d] cycle %0d: empty-event latency expected at most 48 cycles, seen %0d (nibble phase %0d position %0d)",
                 setup, seed, framer_headers[headers_before], delay, nibble_phase, position);
        if (measured.size() != 0 && delay != measured[0])
          $fatal(1, "FAIL [%s seed %0d] cycle %0d: empty-event latency expected %0d cycles as before, seen %0d (nibble phase %0d position %0d)",
                 setup, seed, framer_headers[headers_before], measured[0], delay, nibble_phase, position);
        measured.push_back(delay);
      end
      tick(200);
    end

    // every event is in by now, so a short tail is enough before the next reset
    drain(200000, 1, 500);
    check_epoch();
  end
  check_link_clean();
  if (cluster != 0) $display("empty-event latency: %0d cycles at every phase and position, cluster building on",
                            measured[0]);
  else $display("empty-event latency: %0d cycles at every phase and position", measured[0]);
endtask

// Four triggers on consecutive crossings in one frame
task automatic test_four_in_frame();
  int unsigned latency = 100;
  chip_reset();
  lock_link();
  set_latency(latency);
  for (int round = 0; round < 12; round++) begin
    longint c0 = u_cmd.next_frame_crossing() + latency + 8;
    longint s0 = c0 - latency;
    wait_crossing(s0 - 3);
    for (int position = 0; position < 4; position++) begin
      int unsigned clusters = $urandom_range(1, 3);
      repeat (clusters) random_cluster(s0 + position);
    end
    for (int position = 0; position < 4; position++) u_cmd.trigger_at(longint'(c0 + position), 4'(round));
    wait_crossing(c0 + 8);
  end
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// A large event, then more triggers than slots, one hit in each selected crossing
task automatic test_burst();
  int unsigned latency = 100;
  int unsigned burst = 40;
  longint s0;
  longint t0;
  void'($value$plusargs("burst=%d", burst));
  chip_reset();
  lock_link();
  set_latency(latency);
  t0 = u_cmd.next_frame_crossing() + latency + 12;
  t0 = t0 - (t0 - u_cmd.next_frame_crossing()) % 4;
  s0 = t0 - latency;
  wait_crossing(s0 - 6);

  // every region hit in one crossing
  for (int unsigned col = 0; col < REGION_COLS; col++) begin
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      u_fe.drive_pulse(col, row, $urandom_range(15), s0, $urandom_range(8), random_length());
      if ($urandom_range(1) == 1) u_fe.drive_pulse(col, row, $urandom_range(15), s0, $urandom_range(8), random_length());
    end
  end

  // one hit in each of the next crossings
  for (int n = 1; n <= int'(burst); n++) begin
    u_fe.drive_pulse($urandom_range(REGION_COLS - 1), $urandom_range(REGION_ROWS - 1), $urandom_range(15), s0 + 4 + n,
                     $urandom_range(8), random_length());
  end
  u_cmd.trigger_at(longint'(t0), 4'h3);
  for (int n = 1; n <= int'(burst); n++) u_cmd.trigger_at(longint'(t0 + 4 + n), tag_for(t0 + 4 + n));
  wait_crossing(t0 + burst + 20);
  drain();
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Register write and read back through service frames
task automatic test_registers();
  chip_reset();
  lock_link();
  for (int addr = 0; addr <= 8; addr++) if (addr != 7) read_reg(5'(addr));
  write_reg(5'h01, 16'd100);
  write_reg(5'h02, 16'(N_LANES - 1));
  write_reg(5'h03, 16'h0021);
  write_reg(5'h04, 16'hABCD);
  write_reg(5'h05, 16'hBEEF);
  write_reg(5'h06, 16'hFFFF);
  for (int addr = 1; addr <= 6; addr++) read_reg(5'(addr));
  u_cmd.wait_idle();
  tick(2000);

  // errors: read-only and undefined addresses, a cut write, a stray continuation
  write_reg(5'h00, 16'h1234);
  write_reg(5'h10, 16'h1234);
  read_reg(5'h09);
  read_reg(5'h1F);
  u_cmd.send_raw(tb_symbol(20), tb_symbol(3));
  u_cmd.send_raw(tb_symbol(24), tb_symbol(5));
  read_reg(5'h03);
  u_cmd.send_raw(tb_symbol(26), tb_symbol(1));
  read_reg(5'h16);

  // latency out of range is rejected, sticky until a global pulse
  write_reg(5'h01, 16'd20);
  write_reg(5'h01, 16'(MAX_LATENCY + 1));
  read_reg(5'h01);
  read_reg(5'h08);
  read_reg(5'h1A);
  u_cmd.send_gpulse(5'b00010);
  read_reg(5'h08);
  write_reg(5'h03, 16'h0040);
  write_reg(5'h01, 16'd400);
  read_reg(5'h01);
  u_cmd.wait_idle();
  tick(2000);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Crossing-counter resets in trigger frames and alone, and event-counter resets
task automatic test_bcr();
  int unsigned latency = 64;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (int round = 2; round < 10; round += 3) reserved_frames[u_cmd.frame_crossing_of(start + 200 + 130 * round)] = 1;
  fork
    random_traffic(start, start + 1500, latency, 15, 70, 10);
    begin
      for (int round = 0; round < 10; round++) begin
        longint t = start + 200 + 130 * round;
        wait_crossing(t - 30);
        if (round % 3 == 0) u_cmd.send_bcr();
        else if (round % 3 == 1) u_cmd.send_ecr();
        else u_cmd.trigger_at(longint'(t), tag_for(t), 1'b1);
      end
    end
  join
  wait_crossing(start + 1500 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Clear in the middle of traffic
task automatic test_clear();
  int unsigned latency = 100;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  fork
    random_traffic(start, start + 2000, latency, 20, 70, 20);
    begin
      wait_crossing(start + 600);
      u_cmd.send_clear();
      wait_crossing(start + 1300);
      u_cmd.send_clear();
    end
  join
  wait_crossing(start + 2000 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// A clear while the builder is held on large events and one column has read
// past two later slots. Before it, 58 data events move every slot pointer
// into its second ring turn, so the six large events take slots 26 to 31 and
// the two small ones, in the last column only, slots 0 and 1 of the third
// turn. The large events leave on one lane far more slowly than the last
// column reads its two slots, so the clear finds that column ahead of the
// builder and across the wrap.
task automatic test_clear_ahead();
  int unsigned latency = 100;
  int unsigned earlier = 58;
  int unsigned ahead_column = REGION_COLS - 1;
  longint start;
  longint s0;
  longint t0;
  chip_reset();
  lock_link();
  set_latency(latency);

  // one hit and one trigger per frame, so that no event is dropped
  start = crossing + 8;
  for (int n = 0; n < int'(earlier); n++) begin
    longint c = start + 4 * n;
    wait_crossing(c - 3);
    u_fe.drive_pulse($urandom_range(REGION_COLS - 1), $urandom_range(REGION_ROWS - 1), $urandom_range(15), c,
                     $urandom_range(8), random_length());
    trigger(c + latency);
  end
  while (u_rx.events.size() - epoch_first_event < earlier) tick(100);
  for (int n = epoch_first_event; n < u_rx.events.size(); n++)
    if (u_rx.events[n].dropped || u_rx.events[n].incomplete)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: event %0d before the clear is header-only, so the slots are not where the test needs them",
             setup, seed, cycle, n - epoch_first_event);

  // six large events outside the last column, then two in it alone
  t0 = u_cmd.frame_crossing_of(crossing + 8 + latency) + 4;
  s0 = t0 - latency;
  for (int k = 0; k < 8; k++) begin
    /*verilator unroll_disable*/
    for (int unsigned col = 0; col < REGION_COLS; col++) begin
      if ((k < 6) == (col == ahead_column)) continue;
      /*verilator unroll_disable*/
      for (int unsigned row = 0; row < REGION_ROWS; row++)
        u_fe.drive_pulse(col, row, k, s0 + k, $urandom_range(8), random_length());
    end
  end
  for (int k = 0; k < 8; k++) trigger(t0 + k);

  // the clear is decoded about 150 to 190 cycles after the second trigger frame
  wait_crossing(t0 + 8);
  tick(150);
  u_cmd.send_clear();

  // traffic after the clear must come out exactly
  start = crossing + 40;
  random_traffic(start, start + 600, latency, 20, 70, 20);
  wait_crossing(start + 600 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Helpers of the error and latency tests
function automatic longint crossing_at(longint unsigned at);
  return (longint'(at) - longint'(epoch_crossing0_cycle)) / 9;
endfunction

function automatic bit frame_is_bad(bit [7:0] first, bit [7:0] second);
  int first_value = tb_symbol_value(first);
  int second_value = tb_symbol_value(second);
  return first_value < 0 || second_value < 0 || first_value >= 28 || (first_value == 16 && second_value != 31);
endfunction

// A mask of one or two bit errors that the symbol table is sure to catch. Two
// flips in one symbol are caught only when both go the same way, because a
// weight-4 byte one swap away can be another valid symbol.
function automatic bit [15:0] error_mask(bit [15:0] bits, bit two);
  bit [15:0] mask;
  int unsigned a;
  int unsigned b;
  a = $urandom_range(15);
  mask = 16'(1) << a;
  if (!two) return mask;
  forever begin
    b = $urandom_range(15);
    if (b == a) continue;
    if ((a / 8) != (b / 8) || bits[a] == bits[b]) break;
  end
  return mask | (16'(1) << b);
endfunction

task automatic send_corrupted(bit [7:0] first, bit [7:0] second, bit two);
  bit [15:0] bits = {first, second};
  bit [15:0] sent = bits ^ error_mask(bits, two);
  if (!frame_is_bad(sent[15:8], sent[7:0]))
    $fatal(1, "FAIL [%s seed %0d]: corrupted frame %04h of %04h is not a bad frame", setup, seed, sent, bits);
  u_cmd.send_raw(sent[15:8], sent[7:0]);
endtask

// One cluster in the crossing and a trigger that selects it
task automatic hit_and_trigger(longint s, int unsigned latency);
  wait_crossing(s - 3);
  random_cluster(s);
  trigger(s + latency);
endtask

task automatic expect_model(bit condition, string what);
  if (!condition) $fatal(1, "FAIL [%s seed %0d] cycle %0d: test setup: %s", setup, seed, cycle, what);
endtask

// Corrupted command symbols, then nibble slips of one and two nibbles
task automatic test_link_errors();
  int unsigned latency = 100;
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;

  // good triggers beside corrupted trigger and command frames
  for (int round = 0; round < 24; round++) begin
    bit two = round % 2;
    bit [3:0] pattern = 4'($urandom_range(1, 15));
    hit_and_trigger(start + 30 * round, latency);
    case (round % 8)
      0: send_corrupted(tb_symbol(pattern), tb_symbol($urandom_range(15)), two);
      1: send_corrupted(tb_symbol(pattern), tb_symbol(16 + $urandom_range(15)), two);
      2: send_corrupted(tb_symbol(21), tb_symbol(1), two);
      3: begin
        // a corrupted write frame leaves four continuations without a write
        send_corrupted(tb_symbol(20), tb_symbol(1), two);
        for (int i = 0; i < 4; i++) u_cmd.send_raw(tb_symbol(24 + i), tb_symbol(4'h3));
      end
      4: begin
        // a corrupted continuation cuts the write short
        u_cmd.send_raw(tb_symbol(20), tb_symbol(3));
        u_cmd.send_raw(tb_symbol(24), tb_symbol(0));
        send_corrupted(tb_symbol(25), tb_symbol(4'h1), two);
        u_cmd.send_raw(tb_symbol(26), tb_symbol(0));
        u_cmd.send_raw(tb_symbol(27), tb_symbol(0));
      end
      5: send_corrupted(tb_symbol(19), tb_symbol(0), two);
      6: send_corrupted(tb_symbol(17), tb_symbol(0), two);
      default: begin
        send_corrupted(tb_symbol(18), tb_symbol(0), two);
        send_corrupted(tb_symbol(16), tb_symbol(31), !two);
        send_corrupted(tb_symbol(pattern), tb_symbol(5), two);
      end
    endcase
    read_reg(5'h16);
  end
  read_reg(5'h03);
  read_reg(5'h01);
  wait_crossing(start + 30 * 24 + latency + 20);
  u_cmd.wait_idle();
  tick(500);

  // slips of one and two nibbles, each followed by relock and triggers
  for (int nibbles = 1; nibbles <= 2; nibbles++) begin
    u_cmd.slip(nibbles);
    lock_link();
    tick(400);
    read_reg(5'h08);
    read_reg(5'h17);
    read_reg(5'h16);
    start = crossing + 8;
    for (int round = 0; round < 12; round++) hit_and_trigger(start + 13 * round, latency);
    wait_crossing(start + 13 * 12 + latency + 20);
    u_cmd.wait_idle();
    tick(500);
  end
  read_counters();
  drain();
  check_epoch();
  expect_model(model.unlock_cycles.size() == 2 && model.lock_cycles.size() == 3,
               $sformatf("model saw %0d lock losses and %0d locks, expected 2 and 3", model.unlock_cycles.size(),
                         model.lock_cycles.size()));
  check_link_clean();
endtask

// Latency writes: accepted, rejected in flight, out of range, and V after each
task automatic write_latency_at(int unsigned value, output longint unsigned decode);
  int unsigned frames_before = u_cmd.log.size();
  write_reg(5'h01, 16'(value));
  u_cmd.wait_idle();
  decode = 0;
  for (int n = frames_before; n < u_cmd.log.size(); n++)
    if (u_cmd.log[n].first == tb_symbol(27)) decode = u_cmd.log[n].decode_cycle;
endtask

task automatic clusters_over(longint first, longint last, int unsigned one_in = 3);
  for (longint c = first; c <= last; c++) begin
    wait_crossing(c - 3);
    if ($urandom_range(one_in - 1) == 0) random_cluster(c);
  end
endtask

function automatic bit hit_in(longint c);
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) if (longint'(u_fe.hits[n].crossing) == c) return 1;
  return 0;
endfunction

// Triggers that select every crossing of [first, last], skipping the model's margin around V
task automatic triggers_over(longint first, longint last, int unsigned latency, longint v, int unsigned step = 3);
  for (longint s = first; s <= last; s += step) begin
    if (s >= v - 3 && s <= v + 3) continue;
    trigger(s + latency);
  end
endtask

task automatic quiet();
  u_cmd.wait_idle();
  tick(4000);
endtask

task automatic test_latency_change();
  longint unsigned decode;
  longint t;
  longint v;
  chip_reset();
  lock_link();
  read_reg(5'h01);

  // accepted decrease 400 to 100, then triggers on hits from before the write
  fork
    clusters_over(crossing + 8, crossing + 440, 6);
    begin
      wait_crossing(crossing + 420);
      write_latency_at(100, decode);
    end
  join
  t = crossing_at(decode);
  read_reg(5'h01);
  triggers_over(t - 55, t + 40, 100, t - 399);

  // The decrease skips the expiry of stamps t - 407 to t - 108. When those
  // stamps come round again, their old records must not come out.
  for (longint s = t - 400; s <= t - 110; s++) if (hit_in(s) || s % 3 == 0) trigger(s + 1024 + 100);
  clusters_over(t + 1024 - 400, t + 1024 - 110, 6);
  wait_crossing(t + 1024 + 20);
  quiet();

  // accepted increase 100 to 400: crossings older than t - 99 are no longer valid
  fork
    clusters_over(crossing + 8, crossing + 160);
    begin
      wait_crossing(crossing + 150);
      write_latency_at(400, decode);
    end
  join
  t = crossing_at(decode);
  v = t - 100 + 1;
  read_reg(5'h01);
  triggers_over(t - 140, t + 20, 400, v);
  wait_crossing(t + 450);
  quiet();

  // two accepted writes in a row, 100 and then 200: the second leaves V alone
  write_latency_at(100, decode);
  quiet();
  fork
    clusters_over(crossing + 8, crossing + 200);
    begin
      wait_crossing(crossing + 150);
      write_latency_at(400, decode);
      t = crossing_at(decode);
      write_latency_at(200, decode);
    end
  join
  v = t - 100 + 1;
  read_reg(5'h01);
  triggers_over(t - 140, t + 40, 200, v);
  wait_crossing(t + 260);
  quiet();

  // rejected while events are in flight: a long burst of full events
  // The trigger frames go out between the write's continuations, so the write
  // completes while the events are still being read out.
  t = u_cmd.next_frame_crossing() + 200 + 12;
  for (longint n = 0; n < 32; n++) trigger(t + n);
  for (longint s = t - 200; s < t - 200 + 32; s++) begin
    wait_crossing(s - 3);
    repeat (3) random_cluster(s);
  end
  wait_crossing(t - 14);
  write_latency_at(300, decode);
  read_reg(5'h01);
  read_reg(5'h08);
  read_reg(5'h1A);
  wait_crossing(t + 32 + 200);
  quiet();

  // out of range, then the sticky bit cleared by a global pulse
  write_reg(5'h01, 16'd31);
  write_reg(5'h01, 16'(MAX_LATENCY + 1));
  read_reg(5'h01);
  read_reg(5'h08);
  u_cmd.send_gpulse(5'b00010);
  read_reg(5'h08);
  read_reg(5'h1A);

  // the latency in force is still 200
  start_after_quiet(200);
  read_counters();
  drain();
  check_epoch();
  expect_model(model.latencies.size() == 5 && model.latency_rejects == 3,
               $sformatf("model accepted %0d latency writes and rejected %0d, expected 5 and 3",
                         model.latencies.size(), model.latency_rejects));
  check_link_clean();
endtask

task automatic start_after_quiet(int unsigned latency);
  longint start;
  quiet();
  start = crossing + 8;
  random_traffic(start, start + 300, latency, 20, 70, 10);
  wait_crossing(start + 300 + latency + 20);
endtask

// In PRBS mode the event builder takes no event, so no event word reaches
// the framer, exactly 64 events queue and exactly 32 of them hold slots. The
// stream after PRBS mode shows both numbers, the last queued event with the
// lost flag.
task automatic check_prbs_capacity(int unsigned prbs_words);
  int unsigned queued = 0;
  int unsigned data = 0;
  bit seen_lost = 0;
  for (int n = epoch_first_event; n < u_rx.events.size() && !seen_lost; n++) begin
    queued++;
    if (!u_rx.events[n].dropped && !u_rx.events[n].incomplete) data++;
    seen_lost = u_rx.events[n].lost;
  end
  $display("queue_full: %0d event words entered the framer in PRBS mode, %0d events queued, %0d with data",
           prbs_words, queued, data);
  if (prbs_words != 0)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: expected no event word to enter the framer in PRBS mode, seen %0d",
           setup, seed, cycle, prbs_words);
  if (!seen_lost || queued != EVENT_QUEUE_DEPTH || data != SLOTS)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: expected %0d events queued in PRBS mode, the last with the lost flag, and %0d with data, seen %0d queued (lost flag %0d) and %0d with data",
           setup, seed, cycle, EVENT_QUEUE_DEPTH, SLOTS, queued, seen_lost, data);
endtask

// PRBS mode holds every event back until the queue overflows
task automatic test_queue_full();
  int unsigned latency = 100;
  int unsigned triggers = 64 + 32 + 8;
  int unsigned words_before;
  int unsigned prbs_words;
  longint t;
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

  // one hit in each selected crossing, four triggers to a frame
  t = u_cmd.next_frame_crossing() + latency + 12;
  t = t - (t - u_cmd.next_frame_crossing()) % 4;
  for (longint n = 0; n < triggers; n++) u_cmd.trigger_at(longint'(t + n), tag_for(t + n));
  for (longint n = 0; n < triggers; n++) begin
    wait_crossing(t - latency + n - 3);
    u_fe.drive_pulse($urandom_range(REGION_COLS - 1), $urandom_range(REGION_ROWS - 1), $urandom_range(15),
                     t - latency + n, $urandom_range(8), random_length());
  end
  wait_crossing(t + triggers + 40);
  u_cmd.wait_idle();
  tick(500);
  if (u_rx.prbs_bits_checked == 0 || u_rx.prbs_errors != 0)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: PRBS expected clean, seen %0d errors in %0d bits", setup, seed, cycle,
           u_rx.prbs_errors, u_rx.prbs_bits_checked);

  // back to frames: the receiver relocks and the queue drains
  prbs_words = framer_words.size() - words_before;
  write_reg(5'h02, 16'(N_LANES - 1));
  u_cmd.wait_idle();
  u_rx.set_prbs(0);
  tick(3000);
  drain();
  quiet();
  read_counters();
  start_after_quiet(latency);
  read_counters();
  drain();
  check_prbs_capacity(prbs_words);
  check_epoch();
  expect_model(model.lost_cycles.size() == triggers - EVENT_QUEUE_DEPTH,
               $sformatf("model lost %0d triggers, expected %0d", model.lost_cycles.size(),
                         triggers - EVENT_QUEUE_DEPTH));
  check_link_clean();
endtask

// Latency 511 and triggers on both sides of every stamp wrap
task automatic test_stamp_wrap();
  int unsigned latency = 511;
  int unsigned crossings = 3200;
  longint start;
  void'($value$plusargs("crossings=%d", crossings));
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (longint c = start; c < start + crossings; c++) begin
    int unsigned offset = int'(c % 512);
    bit boundary = offset >= 510 || offset <= 1;
    bit busy = 0;
    wait_crossing(c - 3);
    for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++) begin
      if ($urandom_range(999) < (boundary ? 150 : 6)) begin
        random_cluster(c);
        busy = 1;
      end
    end
    if (boundary || (busy && $urandom_range(99) < 50) || $urandom_range(999) < 10) trigger(c + latency);
  end
  wait_crossing(start + crossings + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Each test runs in a process of its own. Verilator inlines every task into
// the process that calls it, and one process calling every test made a
// single function that took the compiler most of a build.
`define SGR_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_passed = 1'b1; \
    end \
  end

`SGR_TEST(exact_hits)
`SGR_TEST(empty_latency)
`SGR_TEST(four_in_frame)
`SGR_TEST(burst)
`SGR_TEST(registers)
`SGR_TEST(bcr)
`SGR_TEST(clear)
`SGR_TEST(clear_ahead)
`SGR_TEST(link_errors)
`SGR_TEST(latency_change)
`SGR_TEST(queue_full)
`SGR_TEST(stamp_wrap)
