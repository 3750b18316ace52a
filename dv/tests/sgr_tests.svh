// Top-level tests, included in tb_top

// Epoch bookkeeping: everything since the last chip reset
longint unsigned epoch_reset_cycle = 0;
longint unsigned epoch_crossing0_cycle = 0;
int unsigned epoch_first_event = 0;
int unsigned epoch_first_service = 0;
int unsigned epoch_first_frame = 0;
int unsigned epoch_first_hit = 0;

sgr_ref_model model = new(REGION_COLS, REGION_ROWS, BUFFER_DEPTH, N_LANES, MAX_LATENCY);
sgr_scoreboard board;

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
  epoch_reset_cycle = cycle;
  epoch_first_event = u_rx.events.size();
  epoch_first_service = u_rx.services.size();
  epoch_first_frame = u_cmd.log.size();
  epoch_first_hit = u_fe.hits.size();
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
  u_cmd.send_write(addr, data);
endtask

task automatic read_reg(bit [4:0] addr);
  u_cmd.send_read(addr);
endtask

task automatic read_counters();
  for (int addr = 16; addr <= 28; addr++) read_reg(5'(addr));
endtask

// Tag of the frame that will carry crossing t, so that triggers sharing a frame agree
function automatic bit [3:0] tag_for(longint t);
  longint c0 = u_cmd.frame_crossing_of(t);
  return 4'((c0 / 4) % 16);
endfunction

// Frames kept for triggers with the BCR flag, so random triggers stay out of them
bit reserved_frames[longint];

task automatic trigger(longint t);
  if (reserved_frames.exists(u_cmd.frame_crossing_of(t))) return;
  u_cmd.trigger_at(longint'(t), tag_for(t));
endtask

// A cluster of up to four pixels in a 2 x 2 square anywhere in the matrix, so
// it may span regions. Phases are one value or that value plus one, and
// lengths give every ToT from 0 to beyond saturation.
task automatic random_cluster(longint at);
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
  case ($urandom_range(9))
    0: return $urandom_range(1, 8);
    1: return $urandom_range(140, 200);
    default: return $urandom_range(9, 130);
  endcase
endfunction

// Hits, frames and received events of this epoch into the model and scoreboard
task automatic check_epoch(bit prefix_only = 0, longint unsigned until_cycle = 64'hFFFF_FFFF_FFFF_FFFF);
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
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++)
    if (u_cmd.log[n].kind == FR_CLEAR)
      $display("clear decoded in cycle %0d, n0 in crossing %0d", u_cmd.log[n].decode_cycle, u_cmd.log[n].crossing);
  load_model();
  model.compute(header_cycles);
  foreach (model.errors[n]) $fatal(1, "FAIL [%s seed %0d] model: %s", setup, seed, model.errors[n]);
  board = new(setup, seed);
  board.check_events(model.events, got, prefix_only);
  if (!prefix_only) board.check_replies(model.replies, services);
  board.summary();
endtask

task automatic load_model();
  model.reset(epoch_crossing0_cycle);
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) model.add_hit(u_fe.hits[n]);
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) model.add_frame(u_cmd.log[n]);
endtask

// Wait until every expected event and reply has arrived, then a little longer
task automatic drain(int unsigned timeout_cycles = 200000);
  longint unsigned header_cycles[$];
  longint unsigned start = cycle;
  u_cmd.wait_idle();
  while (!u_fe.idle()) tick(9);
  forever begin
    int unsigned replies = 0;
    load_model();
    model.compute(header_cycles);
    for (int n = epoch_first_service; n < u_rx.services.size(); n++) if (u_rx.services[n].is_reply) replies++;
    if (u_rx.events.size() - epoch_first_event >= model.events.size() && replies >= model.replies.size()) break;
    if (cycle - start > timeout_cycles)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: expected %0d events and %0d replies, received %0d and %0d",
             setup, seed, cycle, model.events.size(), model.replies.size(), u_rx.events.size() - epoch_first_event,
             replies);
    tick(500);
  end
  tick(3000);
  u_rx.flush_open_event();
endtask

task automatic check_link_clean();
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
  longint start;
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("crossings=%d", crossings));
  void'($value$plusargs("cluster_permille=%d", cluster_permille));
  setup = $sformatf("%s latency %0d", setup, latency);
  chip_reset();
  lock_link();
  set_latency(latency);
  read_reg(5'h01);
  start = crossing + 8;
  random_traffic(start, start + crossings, latency, cluster_permille, 60, 20);
  wait_crossing(start + crossings + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

// Empty-event latency at every pattern position and nibble phase
task automatic test_empty_latency();
  longint unsigned measured[$];
  for (int unsigned nibble_phase = 0; nibble_phase < 9; nibble_phase++) begin
    u_cmd.set_nibble_phase(nibble_phase);
    chip_reset();
    lock_link();

    // the shortest latency, so that the selected crossings are valid and the events carry data
    set_latency(32);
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
    drain();
    check_epoch();
  end
  check_link_clean();
  $display("empty-event latency: %0d cycles at every phase and position", measured[0]);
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

// Chip reset in the middle of traffic, a command nibble and a hit in the first cycle after it
task automatic test_reset();
  int unsigned latency = 100;
  longint start;
  longint unsigned reset_cycle;
  longint unsigned release_cycle;
  int unsigned first_event;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  fork
    random_traffic(start, start + 800, latency, 20, 70, 20);
    begin
      wait_crossing(start + 500);
      tick($urandom_range(8));
      reset_cycle = cycle;
    end
  join_any
  disable fork;

  // events sent before the reset must be a prefix of the expected stream
  check_epoch(1, reset_cycle);

  // reset in mid-traffic
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  tick(5);
  @(posedge clk);
  #1;
  rst_n = 1'b1;
  release_cycle = cycle;
  poke_cmd_valid = 1'b1;
  poke_cmd_data = 4'h9;
  u_fe.pulse_at_cycle(16 * (REGION_COLS * REGION_ROWS - 1) + 5, release_cycle + 1, 60);
  @(posedge clk);
  #1;
  poke_cmd_valid = 1'b0;
  epoch_reset_cycle = release_cycle;
  epoch_first_event = u_rx.events.size();
  epoch_first_service = u_rx.services.size();
  epoch_first_frame = u_cmd.log.size();
  epoch_first_hit = u_fe.hits.size();
  while (crossing < 0) tick();
  epoch_crossing0_cycle = cycle - phase;
  first_event = epoch_first_event;

  // the pulse that started before crossing 0 must give no hit
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++)
    if (u_fe.hits[n].cycle < epoch_crossing0_cycle + 60)
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: front-end model recorded a hit before crossing 0", setup, seed,
             u_fe.hits[n].cycle);

  lock_link();
  set_latency(latency);
  u_cmd.trigger_at(longint'(crossing + 8), 4'h1);
  start = crossing + 8;
  random_traffic(start, start + 800, latency, 20, 70, 20);
  wait_crossing(start + 800 + latency + 20);
  read_counters();
  drain();
  if (epoch_first_event != first_event) $fatal(1, "FAIL [%s seed %0d]: epoch bookkeeping", setup, seed);
  check_epoch();
  check_link_clean();
endtask

task automatic run_test(string name);
  case (name)
    "exact_hits": test_exact_hits();
    "empty_latency": test_empty_latency();
    "four_in_frame": test_four_in_frame();
    "burst": test_burst();
    "registers": test_registers();
    "bcr": test_bcr();
    "clear": test_clear();
    "reset": test_reset();
    default: $fatal(1, "FAIL [%s seed %0d]: unknown test %s", setup, seed, name);
  endcase
endtask
