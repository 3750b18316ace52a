// Calibration, pixel configuration, upset and monitoring tests, included in tb_top after sgr_tests.svh

int unsigned reply_cursor = 0;
int unsigned active_latency = 400;
bit [15:0] ctrl_value = '0;
bit fine_mode = 1'b0;
int unsigned masked_pulses = 0;
int unsigned chain_words_read = 0;
int unsigned chain_words_nonzero = 0;

sgr_pixcfg_model pixcfg = new(REGION_COLS, REGION_ROWS);

task automatic fail(string message);
  $fatal(1, "FAIL [%s seed %0d] cycle %0d: %s", setup, seed, cycle, message);
endtask

function automatic longint unsigned cycle_of(longint c, int unsigned p);
  return epoch_crossing0_cycle + 64'(9 * c) + 64'(p);
endfunction

// Chip reset with the calibration state of the testbench
task automatic calib_reset();
  chip_reset();
  reply_cursor = epoch_first_service;
  pixcfg = new(REGION_COLS, REGION_ROWS);
  u_fe.clear_masks();
  active_latency = (MAX_LATENCY < 400) ? MAX_LATENCY : 400;
  ctrl_value = 16'(N_LANES - 1);
  fine_mode = 1'b0;
endtask

// Every expected event received, then a little longer. The model gets the
// headers received so far, because they decide latency writes, and replies
// are not awaited because a read may be dropped.
task automatic calib_drain(int unsigned timeout_cycles = 200000);
  longint unsigned start = cycle;
  u_cmd.wait_idle();
  while (!u_fe.idle()) tick(9);
  forever begin
    longint unsigned header_cycles[$];
    for (int n = epoch_first_event; n < u_rx.events.size(); n++) header_cycles.push_back(u_rx.events[n].header_cycle);
    load_model();
    model.compute(header_cycles);
    check_model_errors();
    if (u_rx.events.size() - epoch_first_event >= model.events.size()) break;

    // the event comparison that follows names the missing event
    if (cycle - start > timeout_cycles) begin
      $display("cycle %0d: expected %0d events, received %0d", cycle, model.events.size(),
               u_rx.events.size() - epoch_first_event);
      break;
    end
    tick(500);
  end
  tick(3000);
  u_rx.flush_open_event();
endtask

// Waits for the queued command frames only, so that trigger requests of running traffic do not hold it up
task automatic settle(int unsigned cycles = 100);
  while (u_cmd.pending.size() != 0 ||
         (u_cmd.in_frame && u_cmd.current.kind != FR_SYNC && u_cmd.current.kind != FR_TRIGGER))
    tick();
  tick(cycles + 1);
endtask

// Registers
task automatic read_wait(bit [4:0] addr, output bit [15:0] value, input int unsigned timeout = 40000);
  longint unsigned start = cycle;
  u_cmd.send_read(addr);
  forever begin
    while (reply_cursor < u_rx.services.size()) begin
      tb_service_t service = u_rx.services[reply_cursor];
      reply_cursor++;
      if (service.is_reply) begin
        if (service.addr != addr)
          fail($sformatf("reply to a read of 0x%02h expected, seen a reply from 0x%02h", addr, service.addr));
        value = service.value;
        return;
      end
    end
    if (cycle - start > timeout) fail($sformatf("no reply to the read of 0x%02h", addr));
    tick(8);
  end
endtask

task automatic read_expect(bit [4:0] addr, bit [15:0] want, string what = "");
  bit [15:0] value;
  read_wait(addr, value);
  if (value != want)
    fail($sformatf("register 0x%02h%s expected 0x%04h, seen 0x%04h", addr, what, want, value));
endtask

task automatic program_latency(int unsigned value);
  write_reg(5'h01, 16'(value));
  settle();
  active_latency = value;
  read_expect(5'h01, 16'(value));
endtask

task automatic set_ctrl(bit autotrig, bit selftrig);
  ctrl_value = 16'(N_LANES - 1) | (16'(autotrig) << 3) | (16'(selftrig) << 4) | (16'(fine_mode) << 5) |
      (16'(cluster_mode) << CLUSTER_BIT);
  write_reg(5'h02, ctrl_value);
  settle(50);
endtask

// Pixel configuration. An access keeps STATUS bit 3 set for up to 512 cycles,
// so every access waits that long before the next one.
localparam int unsigned PIXCFG_WAIT = 560;

task automatic set_pixcfg_column(int unsigned col, bit all_columns);
  write_reg(5'h06, {8'd0, all_columns, 7'(col)});
  settle(50);
endtask

task automatic chain_write_words(int unsigned col, bit all_columns, bit [15:0] words[$]);
  set_pixcfg_column(col, all_columns);
  foreach (words[n]) begin
    write_reg(5'h07, words[n]);
    pixcfg.write_word(col, all_columns, words[n]);
    settle(PIXCFG_WAIT);
  end
endtask

task automatic chain_write(int unsigned col, bit all_columns, region_config_t layout[]);
  bit [15:0] words[$];
  pixcfg.words_for(layout, words);
  chain_write_words(col, all_columns, words);
endtask

task automatic chain_read_check(int unsigned col, int unsigned words);
  set_pixcfg_column(col, 1'b0);
  for (int n = 0; n < int'(words); n++) begin
    bit [15:0] value;
    bit [15:0] want;
    bit [15:0] known;
    pixcfg.read_word(col, want, known);
    if (known != 16'hFFFF) fail($sformatf("test reads column %0d while its chain is unknown", col));
    read_wait(5'h07, value);
    if (value != want)
      fail($sformatf("PIXCFG_DATA read %0d of column %0d expected 0x%04h, seen 0x%04h", n, col, want, value));
    chain_words_read++;
    if (value != 0) chain_words_nonzero++;
    tick(PIXCFG_WAIT);
  end
endtask

task automatic apply_masks();
  for (int x = 0; x < REGION_COLS; x++)
    for (int y = 0; y < REGION_ROWS; y++)
      for (int p = 0; p < 16; p++) u_fe.set_mask(x, y, p, pixcfg.masked(x, y, p));
endtask

task automatic pixcfg_load();
  u_cmd.send_gpulse(5'b00100);
  settle(PIXCFG_WAIT);
  pixcfg.load();
  apply_masks();
endtask

task automatic pixcfg_capture();
  u_cmd.send_gpulse(5'b01000);
  settle(PIXCFG_WAIT);
  pixcfg.capture();
endtask

function automatic void random_config(output region_config_t layout[], input int unsigned mask_percent,
                                      input int unsigned inject_percent);
  layout = new[REGION_ROWS];
  foreach (layout[y]) begin
    for (int p = 0; p < 16; p++) begin
      layout[y].mask[p] = $urandom_range(99) < mask_percent;
      layout[y].inject_enable[p] = $urandom_range(99) < inject_percent;
    end
    layout[y].group = 2'($urandom_range(3));
  end
endfunction

// One to three pixels of a region in one crossing
task automatic random_region_hits(int unsigned col, int unsigned row, longint at);
  int unsigned count = $urandom_range(1, 3);
  repeat (count) begin
    int unsigned p = $urandom_range(15);
    if (pixcfg.masked(col, row, p)) masked_pulses++;
    u_fe.drive_pulse(col, row, p, at, $urandom_range(8), random_length());
  end
endtask

// Hits in every crossing of [first, last), triggers on some crossings with hits and on a few without
task automatic calib_traffic(longint first, longint last, int unsigned region_permille,
                              int unsigned trigger_percent);
  for (longint c = first; c < last; c++) begin
    bit busy = 1'b0;
    wait_crossing(c - 3);
    for (int unsigned x = 0; x < REGION_COLS; x++) begin
      for (int unsigned y = 0; y < REGION_ROWS; y++) begin
        if ($urandom_range(999) < region_permille) begin
          random_region_hits(x, y, c);
          busy = 1'b1;
        end
      end
    end
    if ((busy && $urandom_range(99) < trigger_percent) || $urandom_range(999) < 5) trigger(c + active_latency);
  end
endtask

task automatic expect_no_errors();
  read_expect(5'h16, 16'd0, " (CNT_CMD_ERRORS)");
  read_expect(5'h11, 16'd0, " (CNT_DROPPED)");
  read_expect(5'h14, 16'd0, " (CNT_LOST_RECORDS)");
endtask

// ==== Pixel configuration ====

task automatic test_pixcfg();
  region_config_t layout[];
  int unsigned turn;
  int unsigned home;
  int unsigned other;
  longint start;

  calib_reset();
  lock_link();
  program_latency(64);
  turn = pixcfg.words_per_turn();
  home = $urandom_range(REGION_COLS - 1);
  other = (home + 1 + $urandom_range(REGION_COLS - 2)) % REGION_COLS;

  // a capture after reset gives every chain the all-zero active configuration
  pixcfg_capture();
  chain_read_check(other, turn);

  // one column, read back a whole turn
  random_config(layout, 25, 30);
  chain_write(home, 1'b0, layout);
  chain_read_check(home, turn);
  chain_read_check(other, 2);

  // every column, then one column its own, then load
  random_config(layout, 25, 30);
  chain_write(0, 1'b1, layout);
  random_config(layout, 40, 30);
  chain_write(home, 1'b0, layout);
  chain_read_check(other, turn);
  pixcfg_load();
  read_expect(5'h08, 16'h0001, " (STATUS)");

  // masked pixels make no hits
  start = crossing + 10;
  calib_traffic(start, start + 600, 30, 70);
  wait_crossing(start + 600 + active_latency + 20);

  // captures, reads and writes of the chains while hits come in
  start = crossing + 10;
  fork
    calib_traffic(start, start + 2400, 30, 70);
    begin
      bit [15:0] junk[$];
      pixcfg_capture();
      chain_read_check(home, turn);
      for (int n = 0; n < int'((pixcfg.length + 15) / 16); n++) junk.push_back(16'($urandom));
      chain_write_words(0, 1'b1, junk);
      chain_read_check(other, 3);
    end
  join
  wait_crossing(start + 2400 + active_latency + 20);

  // the chains now hold other bits, which a load makes active
  while (!u_fe.idle()) tick(9);
  tick(200);
  pixcfg_load();
  start = crossing + 10;
  calib_traffic(start, start + 400, 30, 70);
  wait_crossing(start + 400 + active_latency + 20);

  drain();
  check_epoch();
  expect_no_errors();
  read_expect(5'h08, 16'h0001, " (STATUS)");
  $display("%0d chain words read, %0d of them non-zero, %0d pulses on masked pixels", chain_words_read,
           chain_words_nonzero, masked_pulses);
endtask

// ==== Injection ====

typedef struct {
  int unsigned delay;
  int unsigned phase;
  bit autotrig;
  int unsigned length;
} inject_request_t;

typedef struct {
  longint c3;
  longint unsigned decode_cycle;
  longint fire_crossing;
  int unsigned phase;
  longint unsigned fire_cycle;
  bit autotrig;
  int unsigned length;
} injection_t;

inject_request_t inject_requests[$];
bit [15:0] inj_conf_value = 16'h0010;
int unsigned codes_checked = 0;

task automatic set_inj_conf(int unsigned delay, int unsigned phase);
  inj_conf_value = {4'(phase), 4'd0, 8'(delay)};
  write_reg(5'h04, inj_conf_value);
  settle(50);
endtask

task automatic send_injection(int unsigned length);
  inject_request_t request;
  request.delay = (inj_conf_value[7:0] < 4) ? 4 : int'(inj_conf_value[7:0]);
  request.phase = (inj_conf_value[15:12] > 8) ? 8 : int'(inj_conf_value[15:12]);
  request.autotrig = ctrl_value[3];
  request.length = length;
  inject_requests.push_back(request);
  u_fe.set_inject_length(length);
  u_cmd.send_inject();
endtask

// Injection frames of the link log, paired in order with their requests, and
// which of them fire
task automatic injections(output injection_t fired[$]);
  int unsigned next = 0;
  longint unsigned last_fire = 0;
  fired.delete();
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) begin
    injection_t shot;
    if (u_cmd.log[n].kind != FR_INJECT) continue;
    if (next >= inject_requests.size()) fail("more injection frames than requests");
    shot.c3 = longint'(u_cmd.log[n].crossing) + 3;
    shot.decode_cycle = u_cmd.log[n].decode_cycle;
    shot.fire_crossing = shot.c3 + longint'(inject_requests[next].delay);
    shot.phase = inject_requests[next].phase;
    shot.fire_cycle = cycle_of(shot.fire_crossing, shot.phase);
    shot.autotrig = inject_requests[next].autotrig;
    shot.length = inject_requests[next].length;
    next++;
    if (shot.decode_cycle == last_fire) fail("an injection frame is decoded in the cycle of the previous firing");
    if (shot.decode_cycle < last_fire) continue;
    fired.push_back(shot);
    last_fire = shot.fire_cycle;
  end
endtask

function automatic logic [PIXELS-1:0] enabled_pixels();
  logic [PIXELS-1:0] pixels = '0;
  for (int x = 0; x < REGION_COLS; x++)
    for (int y = 0; y < REGION_ROWS; y++) pixels[16*(x*REGION_ROWS+y)+:16] = pixcfg.active[x][y].inject_enable;
  return pixels;
endfunction

task automatic check_inject_port(injection_t fired[$]);
  logic [PIXELS-1:0] want = enabled_pixels();
  int unsigned seen = inject_log.size() - epoch_first_inject;
  foreach (fired[n]) begin
    inject_seen_t got;
    if (n >= int'(seen))
      fail($sformatf("injection %0d expected on o_inject in crossing %0d phase %0d (cycle %0d), not seen", n,
                     fired[n].fire_crossing, fired[n].phase, fired[n].fire_cycle));
    got = inject_log[epoch_first_inject+n];
    if (got.cycle != fired[n].fire_cycle || got.crossing != fired[n].fire_crossing || got.phase != fired[n].phase)
      fail($sformatf("injection %0d expected in crossing %0d phase %0d (cycle %0d), seen in crossing %0d phase %0d (cycle %0d)",
                     n, fired[n].fire_crossing, fired[n].phase, fired[n].fire_cycle, got.crossing, got.phase,
                     got.cycle));
    if (got.pixels !== want)
      fail($sformatf("injection %0d in cycle %0d expected on pixels %h, seen %h", n, got.cycle, want, got.pixels));
  end
  if (seen != fired.size())
    fail($sformatf("expected %0d cycles with o_inject high, seen %0d, the first extra in cycle %0d", fired.size(),
                   seen, inject_log[epoch_first_inject+fired.size()].cycle));
endtask

// The code of an injected pixel is the one its conversion carried
task automatic check_injected_code(longint c, int unsigned col, int unsigned row, int unsigned pixel,
                                   bit [TB_FINE_W_MAX-1:0] seen);
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) begin
    tb_hit_t hit = u_fe.hits[n];
    if (longint'(hit.crossing) != c || hit.col != col || hit.row != row || hit.pixel != pixel) continue;
    if (seen != TB_FINE_W_MAX'(hit.code))
      fail($sformatf("injection at crossing %0d: pixel %0d of region %0d/%0d expected code %0d, seen %0d", c, pixel,
                     col, row, hit.code, seen));
    codes_checked++;
    return;
  end
  fail($sformatf("injection at crossing %0d: pixel %0d of region %0d/%0d read out, but the front end made no hit there",
                 c, pixel, col, row));
endtask

// Every injected pixel in the event of its auto-trigger, with the programmed
// crossing and phase, its code when the fine flag is set and the format bit
// of the cluster mode
task automatic check_injected_events(injection_t fired[$]);
  foreach (fired[n]) begin
    bit found = 1'b0;
    if (!fired[n].autotrig) continue;
    for (int e = epoch_first_event; e < u_rx.events.size(); e++) begin
      tb_event_t got = u_rx.events[e];
      if (got.count != 32'(fired[n].fire_crossing)) continue;
      found = 1'b1;
      if (!got.internal) fail($sformatf("event of the injection at crossing %0d without the internal flag",
                                        fired[n].fire_crossing));
      if (got.fine != fine_mode)
        fail($sformatf("event of the injection at crossing %0d expected fine flag %0d, seen %0d",
                       fired[n].fire_crossing, fine_mode, got.fine));
      if (got.format_known && got.clustered != cluster_mode)
        fail($sformatf("event of the injection at crossing %0d expected format bit %0d, seen %0d",
                       fired[n].fire_crossing, cluster_mode, got.clustered));
      /*verilator unroll_disable*/
      for (int x = 0; x < REGION_COLS; x++) begin
        /*verilator unroll_disable*/
        for (int y = 0; y < REGION_ROWS; y++) begin
          bit [15:0] want = pixcfg.active[x][y].inject_enable & ~pixcfg.active[x][y].mask;
          bit [15:0] hitmap = '0;
          foreach (got.records[r]) begin
            if (got.records[r].col != x || got.records[r].row != y) continue;
            hitmap = got.records[r].hitmap;
            for (int p = 0; p < 16; p++) begin
              if (!hitmap[p]) continue;
              if (got.fine) check_injected_code(fired[n].fire_crossing, x, y, p, got.records[r].code[p]);
              if (got.records[r].phase[p] != fired[n].phase ||
                  got.records[r].tot[p] != tot_of(fired[n].phase, fired[n].length))
                fail($sformatf("injection at crossing %0d phase %0d length %0d: pixel %0d of region %0d/%0d expected phase %0d ToT %0d, seen phase %0d ToT %0d",
                               fired[n].fire_crossing, fired[n].phase, fired[n].length, p, x, y, fired[n].phase,
                               tot_of(fired[n].phase, fired[n].length), got.records[r].phase[p],
                               got.records[r].tot[p]));
            end
          end
          if (hitmap != want)
            fail($sformatf("injection at crossing %0d: region %0d/%0d expected hitmap %04h, seen %04h",
                           fired[n].fire_crossing, x, y, want, hitmap));
        end
      end
    end
    if (!found) fail($sformatf("no event for the injection at crossing %0d", fired[n].fire_crossing));
  end
endtask

task automatic wait_fired();
  injection_t fired[$];
  settle(20);
  injections(fired);
  if (fired.size() != 0) while (cycle <= fired[fired.size()-1].fire_cycle + 9) tick();
endtask

task automatic test_inject_sweep();
  region_config_t layout[];
  injection_t fired[$];
  int unsigned delays[4];
  int unsigned lengths[4] = '{18, 9, 60, 140};
  int unsigned sweep_latency = 100;
  int unsigned fine = 0;
  int unsigned cluster = 0;
  void'($value$plusargs("latency=%d", sweep_latency));
  void'($value$plusargs("fine=%d", fine));
  void'($value$plusargs("cluster=%d", cluster));
  setup = $sformatf("%s latency %0d fine %0d cluster %0d", setup, sweep_latency, fine, cluster);

  calib_reset();
  fine_mode = fine != 0;
  cluster_mode = cluster != 0;
  lock_link();
  program_latency(sweep_latency);
  inject_requests.delete();
  inj_conf_value = 16'h0010;

  // a few pixels per column, one of them also masked
  for (int x = 0; x < REGION_COLS; x++) begin
    random_config(layout, 0, 12);
    layout[$urandom_range(REGION_ROWS - 1)].inject_enable[$urandom_range(15)] = 1'b1;
    if (x == 1) begin
      layout[0].inject_enable[5] = 1'b1;
      layout[0].mask[5] = 1'b1;
    end
    chain_write(x, 1'b0, layout);
  end
  pixcfg_load();
  set_ctrl(1'b1, 1'b0);

  // nine phases, several delays and response lengths
  for (int unsigned phase_value = 0; phase_value < 9; phase_value++) begin
    delays = '{4, 5, $urandom_range(6, 40), $urandom_range(41, 255)};
    for (int d = 0; d < 4; d++) begin
      set_inj_conf(delays[d], phase_value);
      send_injection(lengths[(d + phase_value) % 4]);
      wait_fired();
    end
  end

  // out-of-range fields act as 4 and 8
  set_inj_conf(2, 12);
  send_injection(30);
  wait_fired();

  // a second injection frame while one is pending is ignored
  set_inj_conf(30, 3);
  send_injection(27);
  send_injection(27);
  wait_fired();
  send_injection(36);
  wait_fired();

  // with the auto-trigger off, an external trigger reads the injected crossing
  set_ctrl(1'b0, 1'b0);
  set_inj_conf(20, 6);
  send_injection(50);
  settle(20);
  injections(fired);
  trigger(fired[fired.size()-1].fire_crossing + active_latency);
  wait_fired();

  // an external trigger on the auto-trigger's crossing makes one event
  set_ctrl(1'b1, 1'b0);
  set_inj_conf(24, 2);
  send_injection(40);
  settle(20);
  injections(fired);
  trigger(fired[fired.size()-1].fire_crossing + active_latency);
  wait_fired();

  injections(fired);
  wait_crossing(fired[fired.size()-1].fire_crossing + active_latency + 10);
  drain();
  check_inject_port(fired);
  check_epoch();
  check_injected_events(fired);
  if (fired.size() != inject_requests.size() - 1)
    fail($sformatf("expected %0d of %0d injection frames to fire", inject_requests.size() - 1,
                   inject_requests.size()));
  if (fine_mode && codes_checked == 0) fail("fine time on, but no injected pixel's code was checked");
  $display("%0d injections fired, one ignored; %0d codes of injected pixels checked", fired.size(), codes_checked);
  expect_no_errors();
endtask

// ==== Self-trigger ====

typedef struct {
  longint first;
  longint last;
  bit enable;
  bit [15:0] table_bits;
} selftrig_window_t;

selftrig_window_t windows[$];

// Hit-OR index of every crossing with unmasked hits
task automatic hitor_of(output bit [3:0] lines[longint]);
  lines.delete();
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) begin
    tb_hit_t hit = u_fe.hits[n];
    longint c = longint'(hit.crossing);
    if (!lines.exists(c)) lines[c] = '0;
    lines[c][pixcfg.active[hit.col][hit.row].group] = 1'b1;
  end
endtask

function automatic bit selftrig_fires(bit [3:0] h, longint c);
  foreach (windows[n])
    if (c >= windows[n].first && c < windows[n].last) return windows[n].enable && h != 0 && windows[n].table_bits[h];
  return 1'b0;
endfunction

// Hits in chosen regions on crossings spaced 1 to 5 apart
task automatic selftrig_traffic(longint first, longint last, bit [15:0] table_bits, bit enable);
  selftrig_window_t window;
  window.first = first;
  window.last = last;
  window.enable = enable;
  window.table_bits = table_bits;
  windows.push_back(window);
  for (longint c = first; c < last; c += $urandom_range(1, 5)) begin
    bit [3:0] h = '0;
    int unsigned regions = $urandom_range(1, 3);
    wait_crossing(c - 3);
    repeat (regions) begin
      int unsigned x = $urandom_range(REGION_COLS - 1);
      int unsigned y = $urandom_range(REGION_ROWS - 1);
      int unsigned p = $urandom_range(15);
      u_fe.drive_pulse(x, y, p, c, $urandom_range(8), $urandom_range(9, 80));
      if (!pixcfg.masked(x, y, p)) h[pixcfg.active[x][y].group] = 1'b1;
    end

    // an external trigger on a self-triggered crossing, or on a crossing of its own
    if (enable && h != 0 && table_bits[h] && $urandom_range(99) < 25) trigger(c + active_latency);
    else if ($urandom_range(99) < 10) trigger(c + active_latency);
  end
endtask

task automatic test_selftrig();
  region_config_t layout[];
  bit [3:0] lines[longint];
  bit [15:0] table_bits;
  int unsigned internal = 0;
  longint start;
  int unsigned selftrig_latency = 64;
  void'($value$plusargs("latency=%d", selftrig_latency));

  calib_reset();
  lock_link();
  program_latency(selftrig_latency);
  windows.delete();

  // every group in use, a few masked pixels
  for (int x = 0; x < REGION_COLS; x++) begin
    random_config(layout, 10, 0);
    foreach (layout[y]) layout[y].group = 2'((x + y + x / 4) % 4);
    chain_write(x, 1'b0, layout);
  end
  pixcfg_load();

  table_bits = 16'($urandom) | 16'h8000;
  write_reg(5'h05, table_bits);
  set_ctrl(1'b0, 1'b1);
  read_expect(5'h05, table_bits, " (SELFTRIG)");
  start = crossing + 10;
  selftrig_traffic(start, start + 600, table_bits, 1'b1);

  // another table
  wait_crossing(start + 600 + 20);
  table_bits = ~table_bits | 16'h0002;
  write_reg(5'h05, table_bits);
  settle(50);
  start = crossing + 10;
  selftrig_traffic(start, start + 600, table_bits, 1'b1);

  // self-trigger off
  wait_crossing(start + 600 + 20);
  set_ctrl(1'b0, 1'b0);
  start = crossing + 10;
  selftrig_traffic(start, start + 300, table_bits, 1'b0);
  wait_crossing(start + 300 + active_latency + 20);

  while (!u_fe.idle()) tick(9);
  hitor_of(lines);
  foreach (lines[c]) begin
    if (selftrig_fires(lines[c], c)) begin
      internal++;
    end
  end
  drain();
  check_epoch();
  $display("%0d self-triggers", internal);
  expect_no_errors();
endtask

// ==== Upsets ====

// Deposit a flip into one copy, chosen bit modulo the copy's width
`define SGR_FLIP(copy) \
  begin \
    width = $bits(copy); \
    flipped = bit_choice % width; \
    copy[flipped] = ~copy[flipped]; \
  end

task automatic flip_copy(int unsigned reg_index, int unsigned copy_index, int unsigned bit_choice,
                         output int unsigned flipped);
  int unsigned width;
  @(posedge clk);
  #1;
  // The flat netlist has no copy registers to deposit into
`ifndef SGR_NETLIST
  case ({reg_index[2:0], copy_index[1:0]})
    {3'd0, 2'd0}: `SGR_FLIP(u_dut.u_config.u_latency.copy0_r)
    {3'd0, 2'd1}: `SGR_FLIP(u_dut.u_config.u_latency.copy1_r)
    {3'd0, 2'd2}: `SGR_FLIP(u_dut.u_config.u_latency.copy2_r)
    {3'd1, 2'd0}: `SGR_FLIP(u_dut.u_config.u_ctrl.copy0_r)
    {3'd1, 2'd1}: `SGR_FLIP(u_dut.u_config.u_ctrl.copy1_r)
    {3'd1, 2'd2}: `SGR_FLIP(u_dut.u_config.u_ctrl.copy2_r)
    {3'd2, 2'd0}: `SGR_FLIP(u_dut.u_config.u_service_ratio.copy0_r)
    {3'd2, 2'd1}: `SGR_FLIP(u_dut.u_config.u_service_ratio.copy1_r)
    {3'd2, 2'd2}: `SGR_FLIP(u_dut.u_config.u_service_ratio.copy2_r)
    {3'd3, 2'd0}: `SGR_FLIP(u_dut.u_config.u_inj_conf.copy0_r)
    {3'd3, 2'd1}: `SGR_FLIP(u_dut.u_config.u_inj_conf.copy1_r)
    {3'd3, 2'd2}: `SGR_FLIP(u_dut.u_config.u_inj_conf.copy2_r)
    {3'd4, 2'd0}: `SGR_FLIP(u_dut.u_config.u_selftrig.copy0_r)
    {3'd4, 2'd1}: `SGR_FLIP(u_dut.u_config.u_selftrig.copy1_r)
    {3'd4, 2'd2}: `SGR_FLIP(u_dut.u_config.u_selftrig.copy2_r)
    {3'd5, 2'd0}: `SGR_FLIP(u_dut.u_config.u_pixcfg_ctrl.copy0_r)
    {3'd5, 2'd1}: `SGR_FLIP(u_dut.u_config.u_pixcfg_ctrl.copy1_r)
    {3'd5, 2'd2}: `SGR_FLIP(u_dut.u_config.u_pixcfg_ctrl.copy2_r)
    default: fail("no such TMR copy");
  endcase
`else
  flipped = 0;
  fail("upset deposits need the RTL copy registers");
`endif
endtask

`undef SGR_FLIP

task automatic test_upsets();
  localparam int unsigned REGISTERS = 6;
  bit [4:0] addresses[REGISTERS] = '{5'h01, 5'h02, 5'h03, 5'h04, 5'h05, 5'h06};
  string names[REGISTERS] = '{"LATENCY", "CTRL", "SERVICE_RATIO", "INJ_CONF", "SELFTRIG", "PIXCFG_CTRL"};
  bit [15:0] values[REGISTERS];
  int unsigned order[$];
  int unsigned flips = 0;
  longint start;

  calib_reset();
  lock_link();
  program_latency(80);
  values = '{16'd80, 16'(N_LANES - 1), 16'd48, 16'h500C, 16'($urandom), 16'h0082};
  for (int r = 1; r < REGISTERS; r++) write_reg(addresses[r], values[r]);
  settle();
  for (int r = 0; r < REGISTERS; r++) read_expect(addresses[r], values[r], {" (", names[r], ")"});

  // every copy of every register once, in random order, while hits and triggers run
  for (int n = 0; n < 3 * REGISTERS; n++) order.push_back(n);
  order.shuffle();
  start = crossing + 10;
  fork
    calib_traffic(start, start + 1600, 25, 70);
    begin
      foreach (order[n]) begin
        int unsigned flipped;
        wait_crossing(start + 40 + 80 * n + $urandom_range(30));
        flip_copy(order[n] / 3, order[n] % 3, $urandom, flipped);
        upset_cycles.push_back(cycle);
        $display("cycle %0d: flipped bit %0d of %s copy %0d", cycle, flipped, names[order[n]/3], order[n] % 3);
        flips++;
      end
    end
  join
  wait_crossing(start + 1600 + active_latency + 20);

  for (int r = 0; r < REGISTERS; r++) read_expect(addresses[r], values[r], {" (", names[r], ") after upsets"});
  read_expect(5'h18, 16'(flips), " (CNT_TMR_CORRECTIONS)");

  // one flip in each copy of one register, a few cycles apart
  for (int n = 0; n < 3; n++) begin
    int unsigned flipped;
    flip_copy(4, n, $urandom, flipped);
    upset_cycles.push_back(cycle);
    flips++;
    tick(50);
  end
  settle(200);
  read_expect(5'h05, values[4], " (SELFTRIG) after flips in all copies");
  read_expect(5'h18, 16'(flips), " (CNT_TMR_CORRECTIONS)");

  drain();
  check_epoch();
  expect_no_errors();

  // global pulse bit 0 clears the counters
  u_cmd.send_gpulse(5'b00001);
  settle(200);
  read_expect(5'h18, 16'd0, " (CNT_TMR_CORRECTIONS) after the counter clear");
  read_expect(5'h10, 16'd0, " (CNT_TRIGGERS) after the counter clear");
  for (int r = 0; r < REGISTERS; r++) read_expect(addresses[r], values[r], {" (", names[r], ") after the clear"});
endtask

// ==== Monitoring ====

// Counter frames rotate through 0x10 to 0x1C and sit only in service slots,
// spaced by the ratio in force. Frames received within a margin after a ratio
// change are checked for rotation only, because the framer may already run
// at the new ratio while earlier frames are still on the link.
typedef struct {
  longint unsigned change_cycle;
  int unsigned ratio;
} ratio_window_t;

localparam longint unsigned RATIO_MARGIN = 600;

task automatic check_service_slots(ratio_window_t ratios[$], int unsigned expected_counters_min);
  int unsigned next_addr = 16;
  int unsigned counters = 0;
  longint unsigned previous_number = 0;
  bit have_previous = 1'b0;
  bit [15:0] triggers_seen = '0;
  for (int n = epoch_first_service; n < u_rx.services.size(); n++) begin
    tb_service_t service = u_rx.services[n];
    longint unsigned number = u_rx.service_numbers[n];
    int unsigned window = 0;
    int unsigned ratio;
    if (service.is_reply) continue;
    foreach (ratios[w]) if (service.cycle >= ratios[w].change_cycle) window = w;
    ratio = (ratios[window].ratio != 0 && ratios[window].ratio < 4) ? 4 : ratios[window].ratio;
    if (service.addr != next_addr)
      fail($sformatf("counter frame %0d (cycle %0d) expected address 0x%02h, seen 0x%02h", counters, service.cycle,
                     next_addr, service.addr));
    next_addr = (next_addr == 28) ? 16 : next_addr + 1;
    if (service.addr == 5'h10) begin
      if (service.value < triggers_seen)
        fail($sformatf("CNT_TRIGGERS in service frames went from %0d down to %0d", triggers_seen, service.value));
      triggers_seen = service.value;
    end else if (service.value != 0) begin
      fail($sformatf("counter 0x%02h in the service frame of cycle %0d expected 0, seen %0d", service.addr,
                     service.cycle, service.value));
    end
    counters++;
    if (window != 0 && service.cycle < ratios[window].change_cycle + RATIO_MARGIN) begin
      have_previous = 1'b0;
      continue;
    end
    if (ratio == 0) fail($sformatf("counter frame in cycle %0d with SERVICE_RATIO 0", service.cycle));
    if (window == 0 && number % ratio != 0)
      fail($sformatf("counter frame in cycle %0d is logical frame %0d, expected a multiple of %0d", service.cycle,
                     number, ratio));
    if (have_previous && number - previous_number != ratio)
      fail($sformatf("counter frames in logical frames %0d and %0d, expected %0d apart (SERVICE_RATIO %0d)",
                     previous_number, number, ratio, ratios[window].ratio));
    previous_number = number;
    have_previous = 1'b1;
  end
  if (counters < expected_counters_min)
    fail($sformatf("expected at least %0d counter frames, seen %0d", expected_counters_min, counters));
  $display("%0d counter frames in rotation", counters);
endtask

task automatic test_monitoring();
  ratio_window_t ratios[$];
  ratio_window_t window;
  int unsigned settings[4] = '{5, 3, 0, 17};
  longint s0;

  calib_reset();
  lock_link();
  program_latency(64);

  // service frames at the reset ratio of 64 with light traffic, then other ratios
  window.change_cycle = 0;
  window.ratio = 64;
  ratios.push_back(window);
  fork
    calib_traffic(crossing + 10, crossing + 1400, 8, 60);
    begin
      tick(9000);
      foreach (settings[n]) begin
        write_reg(5'h03, 16'(settings[n]));
        settle(0);
        window.change_cycle = cycle;
        window.ratio = settings[n];
        ratios.push_back(window);
        tick(2500);
      end
    end
  join
  write_reg(5'h03, 16'd64);
  settle(0);
  window.change_cycle = cycle;
  window.ratio = 64;
  ratios.push_back(window);
  drain();
  check_epoch();
  check_service_slots(ratios, 20);

  // reads back to back while events fill the link
  write_reg(5'h05, 16'($urandom));
  write_reg(5'h06, 16'h0003);
  settle();
  s0 = crossing + 20;
  for (int k = 0; k < 8; k++) begin
    wait_crossing(s0 + 8 * k - 3);
    for (int x = 0; x < REGION_COLS; x++) begin
      for (int y = 0; y < REGION_ROWS; y++) begin
        for (int p = 0; p < 16; p++) u_fe.drive_pulse(x, y, p, s0 + 8 * k, $urandom_range(8), $urandom_range(9, 60));
      end
    end
    trigger(s0 + 8 * k + active_latency);
  end
  wait_crossing(s0 + 60 + active_latency);
  for (int n = 0; n < 24; n++) u_cmd.send_read(5'(n % 7));

  // once the link is quiet again, the count of dropped reads
  u_cmd.wait_idle();
  tick(6000);
  read_reg(5'h1C);
  read_reg(5'h08);
  calib_drain();
  check_epoch();
  $display("24 reads under event traffic, %0d replies dropped", board.replies_dropped);
  if (board.replies_dropped == 0) fail("expected dropped reads under event traffic, the reply FIFO never filled");
endtask

// ==== Strobe faults ====

// The next regular strobe is left out, so a phase-8 cycle has no strobe after it
task automatic skip_strobe();
  longint unsigned at = cycle + u_pll.cycles_to_next_strobe();
  u_pll.skip_strobe();
  model.add_strobe_fault(at, 1'b0);
  $display("cycle %0d: no strobe after phase 8 of crossing %0d", at, crossing);
endtask

// A strobe at the given phase (2 to 8) of the current crossing, and the regular rhythm from there
task automatic early_strobe(int unsigned at_phase);
  int unsigned ahead = at_phase - 1;
  while (phase != 1) tick();
  u_pll.set_strobe_offset(int'((cycle + ahead) % 9));
  model.add_strobe_fault(cycle + ahead, 1'b1);
  $display("cycle %0d: strobe at phase %0d of crossing %0d", cycle + ahead, at_phase, crossing);
endtask

task automatic test_strobe_errors();
  longint start;
  calib_reset();
  lock_link();
  program_latency(100);

  // Missing strobes fall in the middle of traffic. Edges near an early strobe
  // take the nominal timing at the regions, so the front end is quiet then,
  // while the events of the traffic before are still being read out.
  for (int n = 0; n < 6; n++) begin
    start = crossing + 10;
    if (n % 2 == 0) begin
      fork
        calib_traffic(start, start + 200, 20, 60);
        begin
          wait_crossing(start + 100 + $urandom_range(40));
          skip_strobe();
        end
      join
    end else begin
      calib_traffic(start, start + 200, 20, 60);
      while (!u_fe.idle()) tick();
      early_strobe($urandom_range(2, 8));
    end
    tick(100);
    read_reg(5'h19);
  end
  wait_crossing(crossing + active_latency + 20);

  // a missing and an early strobe in one crossing, then the counter clear
  skip_strobe();
  tick(20);
  early_strobe(5);
  tick(100);
  read_reg(5'h19);
  u_cmd.send_gpulse(5'b00001);
  settle(200);
  read_reg(5'h19);
  read_counters();
  calib_drain();
  check_epoch();
  reply_cursor = u_rx.services.size();
  expect_no_errors();
endtask

// ==== Extra strobe inside a clear ====

// One extra strobe `gap` cycles after the regular strobe of cycle `regular`.
// The regular strobe that follows no longer comes after phase 8, so the model
// gets both as faults.
task automatic extra_strobe(longint unsigned regular, int unsigned gap);
  longint unsigned at = regular + gap;
  if (at <= cycle) fail($sformatf("extra strobe for cycle %0d asked for too late", at));
  u_pll.add_strobe(int'(at - cycle));
  model.add_strobe_fault(at, 1'b1);
  model.add_strobe_fault(regular + 9, 1'b1);
  $display("cycle %0d: extra strobe %0d cycles after the regular one", at, gap);
endtask

// First crossing after a clear decoded in cycle `decode`, as an index into
// the strobes that start each crossing from the one holding `decode`. Only a
// crossing whose previous crossing has a phase-1 cycle counts.
function automatic int clear_end_index(longint unsigned decode, longint unsigned strobes[$]);
  int unsigned counted = 0;
  for (int k = 1; k < strobes.size(); k++) begin
    if (strobes[k] >= decode + 10 && strobes[k] - strobes[k-1] >= 2) counted++;
    if (counted == 16) return k;
  end
  return -1;
endfunction

// Clears with an extra strobe after the regular strobe of a chosen crossing of
// the clear. A one-cycle crossing has no phase 1, so the crossing after it does
// not count and the clear ends a crossing later than its count of strobes. The
// two-cycle case counts every crossing. Each round puts hits and triggers on
// the crossings around the first crossing after the clear.
task automatic test_clear_strobe();
  int unsigned gaps[5] = '{1, 1, 2, 1, 1};
  int unsigned picks[5] = '{5, 16, 9, 1, 17};
  longint first_valid[5];
  longint start;

  // A one-cycle crossing has only phase 0, so the nibble goes there to keep one nibble in every crossing
  u_cmd.set_nibble_phase(0);
  calib_reset();
  lock_link();
  program_latency(100);

  for (int round = 0; round < 5; round++) begin
    int unsigned frames_before;
    longint unsigned decode;
    longint unsigned strobes[$];
    longint unsigned regular;
    longint unsigned quiet_until;
    longint base;
    int last;

    // traffic whose events are still leaving when the clear comes
    start = crossing + 10;
    calib_traffic(start, start + 150, 20, 60);
    while (!u_fe.idle()) tick();
    wait_crossing(start + 150 + active_latency - 10);

    frames_before = u_cmd.log.size();
    u_cmd.send_clear();
    forever begin
      bit seen = 1'b0;
      for (int n = frames_before; n < u_cmd.log.size(); n++) begin
        if (u_cmd.log[n].kind == FR_CLEAR) begin
          decode = u_cmd.log[n].decode_cycle;
          seen = 1'b1;
        end
      end
      if (seen) break;
      tick();
    end
    if (!u_fe.idle()) fail("front end expected quiet at the clear");
    while (cycle < decode) tick();

    // strobes from the one that started the decode's crossing
    base = crossing;
    strobes.push_back(decode - phase);
    for (int k = 1; k <= 25; k++) strobes.push_back(decode - phase + 9 * k);
    regular = strobes[picks[round]];
    extra_strobe(regular, gaps[round]);
    strobes.push_back(regular + gaps[round]);
    strobes.sort();
    last = clear_end_index(decode, strobes);
    if (last < 0) fail("the strobe list ends before the clear does");
    first_valid[round] = base + last;
    $display("clear decoded in cycle %0d, first crossing after it %0d from cycle %0d", decode, first_valid[round],
             strobes[last]);

    // Edges and pulses keep clear of both faulted strobes, up to one crossing
    // after the regular strobe that follows the extra one.
    quiet_until = regular + 18;
    for (longint c = first_valid[round] - 3; c <= first_valid[round] + 3; c++) begin
      int unsigned k = int'(c - base);
      if (strobes[k] >= quiet_until && strobes[k+1] - strobes[k] == 9) begin
        int unsigned col = $urandom_range(REGION_COLS - 1);
        int unsigned row = $urandom_range(REGION_ROWS - 1);
        u_fe.pulse_at_cycle(16 * (col * REGION_ROWS + row) + $urandom_range(15), strobes[k] + $urandom_range(8),
                            random_length());
      end
      trigger(c + active_latency);
    end
    wait_crossing(first_valid[round] + active_latency + 20);
  end

  read_counters();
  calib_drain();

  // the crossing before the first one after the clear must be incomplete, that one not
  for (int round = 0; round < 5; round++) begin
    int unsigned found = 0;
    for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
      longint selected = longint'(u_rx.events[n].count);
      if (selected == first_valid[round] - 1) begin
        found++;
        if (!u_rx.events[n].incomplete)
          fail($sformatf("clear %0d: event for crossing %0d expected incomplete, seen %s", round, selected,
                         board_text.flags_text(u_rx.events[n])));
      end
      if (selected == first_valid[round]) begin
        found++;
        if (u_rx.events[n].incomplete || u_rx.events[n].dropped)
          fail($sformatf("clear %0d: event for crossing %0d, the first after the clear, expected with data, seen %s",
                         round, selected, board_text.flags_text(u_rx.events[n])));
      end
    end
    if (found != 2)
      fail($sformatf("clear %0d: expected one event each for crossings %0d and %0d, seen %0d", round,
                     first_valid[round] - 1, first_valid[round], found));
  end
  $display("clear_strobe: every clear ends where its count of crossings with a phase-1 cycle says");

  check_epoch();
endtask

// ==== Extra strobe at every offset ====

// Edges from the crossing that an extra strobe cuts short up to one crossing
// after the next regular strobe are recorded once, with a crossing within one
// of their own and any phase and ToT. For each of the window's 18 cycles this
// gives one letter: = read as driven, b the crossing before, a the crossing
// after, p another phase, t another ToT alone, - not read.
function automatic string window_text(longint unsigned first, loose_seen_t seen[$]);
  string text = "";
  for (longint unsigned e = first; e < first + 18; e++) begin
    string letter = "-";
    foreach (seen[n]) begin
      if (seen[n].hit.cycle != e) continue;
      if (longint'(seen[n].count) == longint'(seen[n].hit.crossing) - 1) letter = "b";
      else if (longint'(seen[n].count) == longint'(seen[n].hit.crossing) + 1) letter = "a";
      else if (seen[n].phase != seen[n].hit.phase) letter = "p";
      else if (seen[n].tot != seen[n].hit.tot) letter = "t";
      else letter = "=";
    end
    text = {text, letter};
  end
  return text;
endfunction

// One extra strobe one to eight cycles after a regular strobe, each offset
// once in random order. A fresh pixel rises in every cycle from four cycles
// before the regular strobe to one crossing after the open window, so the 32
// edges of a round take pixels of their own and a 4 x 4 build uses each pixel
// once. The nibble goes at phase 0 so that every crossing keeps one, and
// every crossing from the one before the first edge to the one after the last
// is triggered.
task automatic test_extra_strobes();
  int unsigned lead = 4;
  int unsigned edges = 32;
  int unsigned window = 18;
  int unsigned offsets[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
  int unsigned pixels = REGION_COLS * REGION_ROWS * 16;
  int unsigned exact_reads = 0;
  longint unsigned regular[8];

  u_cmd.set_nibble_phase(0);
  calib_reset();
  lock_link();
  program_latency(32);
  offsets.shuffle();

  foreach (offsets[round]) begin
    longint unsigned first_edge;
    longint first_crossing;
    longint last_crossing;

    regular[round] = cycle + u_pll.cycles_to_next_strobe() + 18;
    extra_strobe(regular[round], offsets[round]);
    first_edge = regular[round] - lead;
    for (int unsigned j = 0; j < edges; j++) begin
      int unsigned n = (round * edges + j) % pixels;
      int unsigned region = n % (REGION_COLS * REGION_ROWS);
      int unsigned length = ($urandom_range(3) == 0) ? $urandom_range(1, 8) : $urandom_range(9, 80);
      u_fe.pulse_at_cycle(16 * region + n / (REGION_COLS * REGION_ROWS), first_edge + j, length);
    end

    while (cycle < first_edge) tick();
    first_crossing = crossing;
    while (cycle < first_edge + edges - 1) tick();
    last_crossing = crossing;
    for (longint c = first_crossing - 1; c <= last_crossing + 1; c++) trigger(c + active_latency);
    wait_crossing(last_crossing + active_latency + 8);
    read_reg(5'h19);
    settle(100);
  end

  read_counters();
  calib_drain();
  check_epoch();

  // every round's count of strobe errors is read far enough from any strobe fault to be exact
  foreach (model.replies[n])
    if (model.replies[n].addr == 5'h19 && model.replies[n].lo == model.replies[n].hi) exact_reads++;
  if (exact_reads < offsets.size())
    fail($sformatf("expected %0d exact reads of CNT_STROBE_ERRORS, the model has %0d", offsets.size(), exact_reads));

  // the open window of every round, as the model and the stream saw it
  if (model.loose_hits.size() != offsets.size() * window)
    fail($sformatf("expected %0d edges in the open windows, the model took %0d", offsets.size() * window,
                   model.loose_hits.size()));
  foreach (offsets[round])
    $display("extra strobe %0d cycles after the regular one: window %s", offsets[round],
             window_text(regular[round], board.loose_seen));
  foreach (board.loose_seen[n])
    if (longint'(board.loose_seen[n].count) < longint'(board.loose_seen[n].hit.crossing) - 1 ||
        longint'(board.loose_seen[n].count) > longint'(board.loose_seen[n].hit.crossing))
      $display("edge in cycle %0d of crossing %0d phase %0d read in crossing %0d phase %0d",
               board.loose_seen[n].hit.cycle, board.loose_seen[n].hit.crossing, board.loose_seen[n].hit.phase,
               board.loose_seen[n].count, board.loose_seen[n].phase);
  $display("%0d of %0d window edges read", board.loose_seen.size(), model.loose_hits.size());
  if (board.loose_seen.size() != model.loose_hits.size())
    fail($sformatf("every window edge has its three crossings triggered, but %0d of %0d were read",
                   board.loose_seen.size(), model.loose_hits.size()));
endtask

`SGR_TEST(extra_strobes)

// ==== Latency writes and internal triggers ====

// Crossing in which a register write sent now is decoded, when the command queue is empty
function automatic longint write_decode_crossing();
  return u_cmd.next_frame_crossing() + 19;
endfunction

// An injection frame and right after it a latency write. The write's last
// frame is decoded 180 cycles after the injection frame, so the injection is
// due 9 delay + phase - 181 cycles after the write's decode.
task automatic inject_then_write(int unsigned delay, int unsigned phase_value, bit autotrig, int unsigned latency);
  set_ctrl(autotrig, 1'b0);
  set_inj_conf(delay, phase_value);
  send_injection(30);
  write_reg(5'h01, 16'(latency));
  settle();
  read_reg(5'h01);
  wait_fired();
  wait_crossing(crossing + 220);
  quiet();
endtask

// One hit in group 0, which the self-trigger table takes alone
task automatic group0_hit(longint c);
  wait_crossing(c - 3);
  u_fe.drive_pulse(0, $urandom_range(REGION_ROWS - 1), $urandom_range(15), c, $urandom_range(8), 20);
endtask

task automatic test_latency_internal();
  region_config_t layout[];
  longint decode_crossing;
  longint c;

  calib_reset();
  lock_link();
  program_latency(100);

  // one hit-OR group per column and one injection pixel per region
  for (int x = 0; x < REGION_COLS; x++) begin
    random_config(layout, 0, 0);
    foreach (layout[y]) begin
      layout[y].group = 2'(x % 4);
      layout[y].inject_enable[$urandom_range(15)] = 1'b1;
    end
    chain_write(x, 1'b0, layout);
  end
  pixcfg_load();
  write_reg(5'h05, 16'h0002);
  set_ctrl(1'b0, 1'b1);

  // a self-triggered crossing whose mark waits in the trigger map
  c = crossing + 10;
  group0_hit(c);
  wait_crossing(c + 12);
  write_reg(5'h01, 16'd200);
  settle();
  read_reg(5'h01);
  read_reg(5'h08);
  wait_crossing(c + 220);
  quiet();

  // The write's decode falls in phase 1, 28 cycles after the start of the
  // crossing three before, whose mark is then in, and 19 cycles after the
  // start of the crossing two before, whose mark is not.
  for (int ahead = 3; ahead >= 2; ahead--) begin
    decode_crossing = write_decode_crossing();
    write_reg(5'h01, 16'd200);
    group0_hit(decode_crossing - ahead);
    settle();
    read_reg(5'h01);
    wait_crossing(decode_crossing + 220);
    quiet();
  end

  // taken with nothing pending, and hits just after it trigger at the new latency
  decode_crossing = write_decode_crossing();
  write_reg(5'h01, 16'd150);
  for (int n = 0; n < 6; n++) begin
    c = decode_crossing + 2 + 7 * n;
    group0_hit(c);
    if (n == 3) trigger(c + 150);
  end
  settle();
  read_reg(5'h01);
  active_latency = 150;
  wait_crossing(decode_crossing + 60 + active_latency);
  quiet();

  // An auto-triggered injection blocks a write once its mark is in, 8
  // cycles before it is due: due 3 and 10 cycles after the write's decode
  // it blocks, due 11 cycles after it does not. An injection without the
  // auto-trigger never blocks.
  inject_then_write(20, 4, 1'b1, 120);
  inject_then_write(21, 2, 1'b1, 120);
  inject_then_write(21, 3, 1'b1, 120);
  inject_then_write(21, 3, 1'b0, 200);

  read_counters();
  calib_drain();
  check_epoch();
  $display("%0d latency writes taken, %0d rejected", model.latencies.size(), model.latency_rejects);
  if (model.latency_rejects != 4 || model.latencies.size() != 5)
    fail("expected the model to take 5 latency writes and reject 4");
endtask

// ==== Masks and injection enables near a load ====

// o_inject against the model. An injection with no enabled pixel leaves o_inject low.
task automatic check_inject_model();
  int unsigned seen = inject_log.size() - epoch_first_inject;
  int unsigned next = 0;
  foreach (model.injections[n]) begin
    sgr_model_pkg::injection_t shot = model.injections[n];
    logic [PIXELS-1:0] want = '0;
    inject_seen_t got;
    for (int x = 0; x < REGION_COLS; x++)
      for (int y = 0; y < REGION_ROWS; y++) want[16*(x*REGION_ROWS+y)+:16] = model.inject_enable_at(shot.cycle, x, y);
    if (want == '0) continue;
    if (next >= seen)
      fail($sformatf("injection %0d expected on o_inject in crossing %0d phase %0d (cycle %0d), not seen", n,
                     shot.crossing, shot.phase, shot.cycle));
    got = inject_log[epoch_first_inject+next];
    next++;
    if (got.cycle != shot.cycle)
      fail($sformatf("injection %0d expected in cycle %0d (crossing %0d phase %0d), seen in cycle %0d", n,
                     shot.cycle, shot.crossing, shot.phase, got.cycle));
    if (got.pixels !== want)
      fail($sformatf("injection %0d in cycle %0d expected on pixels %h, seen %h", n, shot.cycle, want, got.pixels));
  end
  if (seen != next) fail($sformatf("expected %0d cycles with o_inject high, seen %0d", next, seen));
endtask

task automatic test_load_masks();
  region_config_t layout[];
  int unsigned near_edges = 0;
  int unsigned near_injections = 0;

  calib_reset();
  lock_link();
  program_latency(100);
  set_ctrl(1'b1, 1'b0);

  // The front end reports every edge, and the model applies the masks.
  u_fe.clear_masks();
  for (int round = 0; round < 6; round++) begin
    longint first;
    random_config(layout, 50, 30);
    chain_write(0, 1'b1, layout);

    // hits in every region across the load, triggers on each crossing and an injection near it
    set_inj_conf($urandom_range(4, 6), $urandom_range(8));
    first = u_cmd.next_frame_crossing();
    send_injection($urandom_range(9, 30));
    u_cmd.send_gpulse(5'b00100);
    for (longint c = first + 4; c < first + 14; c++) begin
      wait_crossing(c - 3);
      for (int x = 0; x < REGION_COLS; x++)
        for (int y = 0; y < REGION_ROWS; y++)
          repeat (3) u_fe.drive_pulse(x, y, $urandom_range(15), c, $urandom_range(8), $urandom_range(9, 20));
      trigger(c + active_latency);
    end
    pixcfg.load();
    wait_crossing(first + 14 + active_latency + 10);
    settle(PIXCFG_WAIT);
  end

  calib_drain();
  check_epoch();
  check_inject_model();

  // edges and injections within a crossing of the cycle where each load takes effect
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) begin
    longint unsigned load;
    if (u_cmd.log[n].kind != FR_GPULSE) continue;
    load = u_cmd.log[n].decode_cycle;
    for (int h = epoch_first_hit; h < u_fe.hits.size(); h++)
      if (u_fe.hits[h].cycle + 9 >= load + LOAD_EDGE_DELAY && u_fe.hits[h].cycle < load + LOAD_EDGE_DELAY + 9) near_edges++;
    foreach (model.injections[i])
      if (model.injections[i].cycle + 9 >= load + LOAD_INJECT_DELAY && model.injections[i].cycle < load + LOAD_INJECT_DELAY + 9)
        near_injections++;
  end
  $display("%0d edges and %0d injections within a crossing of a load taking effect", near_edges, near_injections);
  if (near_edges == 0 || near_injections == 0) fail("expected edges and injections on both sides of the loads");
  expect_no_errors();
endtask

// ==== Clear and a pending injection ====

task automatic test_clear_inject();
  region_config_t layout[];
  int unsigned cancelled;
  longint first;

  calib_reset();
  lock_link();
  program_latency(32);
  for (int x = 0; x < REGION_COLS; x++) begin
    random_config(layout, 10, 25);
    chain_write(x, 1'b0, layout);
  end
  pixcfg_load();
  set_ctrl(1'b1, 1'b0);

  // The clear frame follows the injection frame, so it is decoded
  // 9 (delay - 4) + phase - 1 cycles before the injection's port cycle.
  for (int delay = 4; delay <= 7; delay++) begin
    for (int unsigned phase_value = 0; phase_value < 9; phase_value++) begin
      set_inj_conf(delay, phase_value);
      first = u_cmd.next_frame_crossing();
      send_injection($urandom_range(9, 40));
      u_cmd.send_clear();

      // a trigger on the injected crossing, which the clear makes incomplete, and traffic after the clear
      trigger(first + 3 + delay + active_latency);
      calib_traffic(first + 40, first + 60, 60, 50);
      wait_crossing(first + 60 + active_latency + 10);
    end
  end

  // an injection that fires well before the clear keeps its auto-trigger
  set_inj_conf(6, 2);
  first = u_cmd.next_frame_crossing();
  send_injection(20);
  wait_crossing(first + 3 + 6 + active_latency + 2);
  u_cmd.send_clear();
  settle(300);

  calib_drain();
  check_inject_model();
  check_epoch();
  cancelled = inject_requests.size() - model.injections.size();
  $display("%0d injection frames, %0d injections cancelled by a clear", inject_requests.size(), cancelled);
  if (cancelled == 0 || cancelled == inject_requests.size()) fail("expected injections on both sides of the clear");
endtask

`SGR_TEST(pixcfg)
`SGR_TEST(inject_sweep)
`SGR_TEST(selftrig)
`SGR_TEST(upsets)
`SGR_TEST(monitoring)
`SGR_TEST(strobe_errors)
`SGR_TEST(latency_internal)
`SGR_TEST(load_masks)
`SGR_TEST(clear_inject)
`SGR_TEST(clear_strobe)
