// Reply FIFO tests on several lanes and near pixel configuration activity, included in tb_top

int unsigned lane_first_idle = 0;

// Logical frame number of a lane frame slot that is not an alignment slot,
// for a link whose active lane count has not changed since reset
function automatic longint unsigned logical_number(longint unsigned slot, int unsigned lane, int unsigned lanes);
  longint unsigned alignment_slots = (slot + 255) / 256;
  return (slot - alignment_slots) * 64'(lanes) + 64'(lane) + 1;
endfunction

function automatic void epoch_services(output tb_service_t services[$]);
  services.delete();
  for (int n = epoch_first_service; n < u_rx.services.size(); n++) services.push_back(u_rx.services[n]);
endfunction

task automatic lane_fail(longint unsigned at, string what);
  $fatal(1, "FAIL [%s seed %0d] cycle %0d: %s", setup, seed, at, what);
endtask

// Counter frames of CNT_REPLY_DROPS carry the drops of the reads whose reply
// met the FIFO at least two cycles before the frame was filled
task automatic check_drop_counter_frames(tb_service_t services[$], output int unsigned checked);
  reply_track_t track[$];
  string mismatch;
  longint unsigned at;
  checked = 0;
  if (model.counter_clears.size() != 0) return;
  decide_replies(model.replies, services, NEVER, track, mismatch, at);
  foreach (services[c]) begin
    longint unsigned fill;
    int unsigned low = 0;
    int unsigned high = 0;
    if (services[c].is_reply || services[c].addr != 5'h1C || !services[c].slot_known) continue;
    fill = frame_fill(services[c].cycle, services[c].lane);
    foreach (track[n]) begin
      if (track[n].fate == REPLY_KEPT) continue;
      if (track[n].fate == REPLY_DROPPED && track[n].entry_hi + DROP_COUNT_DELAY <= fill) low++;
      if (track[n].entry_lo + DROP_COUNT_DELAY <= fill) high++;
    end
    if (services[c].value < low || services[c].value > high)
      lane_fail(services[c].cycle, $sformatf("CNT_REPLY_DROPS in the service frame on lane %0d, slot %0d, filled in cycle %0d, expected %0d..%0d, seen %0d",
                                             services[c].lane, services[c].slot, fill, low, high, services[c].value));
    checked++;
  end
endtask

// Between from and end_cycle, counter frames sit exactly ratio logical frames
// apart, counted from the first of them, and every logical frame in that
// rhythm is a service frame, with a counter or a reply. Ratio 0 sends no
// counter frame.
task automatic check_service_spacing(tb_service_t services[$], int unsigned ratio, longint unsigned from,
                                     longint unsigned end_cycle, output int unsigned slots_checked);
  bit service_at[longint unsigned];
  longint unsigned first = 0;
  longint unsigned last = 0;
  bit found = 0;
  slots_checked = 0;
  foreach (services[c]) begin
    longint unsigned number;
    if (!services[c].slot_known || services[c].cycle < from || services[c].cycle >= end_cycle) continue;
    number = logical_number(services[c].slot, services[c].lane, N_LANES);
    service_at[number] = 1'b1;
    if (services[c].is_reply) continue;
    if (ratio == 0)
      lane_fail(services[c].cycle, $sformatf("counter frame 0x%02h in logical frame %0d with SERVICE_RATIO 0",
                                             services[c].addr, number));
    if (!found) first = number;
    found = 1;
    last = number;
    if ((number - first) % 64'(ratio) != 0)
      lane_fail(services[c].cycle, $sformatf("counter frame in logical frame %0d (lane %0d, slot %0d), %0d frames after the one in %0d, with SERVICE_RATIO %0d",
                                             number, services[c].lane, services[c].slot, number - first, first,
                                             ratio));
  end
  for (longint unsigned number = first; found && number <= last; number += 64'(ratio)) begin
    if (!service_at.exists(number))
      lane_fail(from, $sformatf("logical frame %0d is a service slot at SERVICE_RATIO %0d, but it carried no service frame",
                                number, ratio));
    slots_checked++;
  end
endtask

// Every frame filled while a reply waited, the CNT_REPLY_DROPS counter frames
// and the reads that only the lane decides
task automatic check_lane_frames(output int unsigned waits, output int unsigned drop_frames,
                                 output int unsigned lane_decided);
  tb_service_t services[$];
  tb_idle_frame_t idle[$];
  string mismatch;
  longint unsigned at;
  if (u_rx.off_grid_frames != 0)
    lane_fail(cycle, $sformatf("%0d frames off the slot grid that starts at the first frame after reset",
                               u_rx.off_grid_frames));
  epoch_services(services);
  for (int n = lane_first_idle; n < u_rx.idle_log.size(); n++) idle.push_back(u_rx.idle_log[n]);
  check_reply_drain(model.replies, services, idle, mismatch, at, waits);
  if (mismatch != "") lane_fail(at, mismatch);
  check_drop_counter_frames(services, drop_frames);
  lane_decided = lane_decided_reads(model.replies, services);
endtask

// Every pixel of every region in crossing c, each pulse ending inside its crossing
task automatic flood_crossing(longint c);
  for (int x = 0; x < REGION_COLS; x++) begin
    for (int y = 0; y < REGION_ROWS; y++) begin
      for (int p = 0; p < 16; p++) begin
        int unsigned start = $urandom_range(8);
        u_fe.drive_pulse(x, y, p, c, start, $urandom_range(1, 9 - start));
      end
    end
  end
endtask

function automatic bit [4:0] random_read_address();
  case ($urandom_range(2))
    0: return 5'($urandom_range(6));
    1: return 5'h08;
    default: return 5'($urandom_range(16, 28));
  endcase
endfunction

// Lane frame slot of a logical frame, the inverse of logical_number
function automatic void slot_of_logical(longint unsigned number, int unsigned lanes, output longint unsigned slot,
                                        output int unsigned lane);
  longint unsigned ordinal = (number - 1) / 64'(lanes);
  lane = int'((number - 1) % 64'(lanes));
  slot = ordinal + 1 + ordinal / 255;
endfunction

// Moves the strobe rhythm earlier by the given number of cycles, with one
// early strobe a crossing, each at most 7 cycles early
task automatic strobe_shift(int unsigned shift);
  while (shift > 0) begin
    int unsigned step = (shift > 7) ? 7 : shift;
    longint current;
    early_strobe(9 - step);
    current = crossing;
    shift -= step;
    while (crossing == current) tick();
  end
endtask

// Reads in every frame up to one whose reply meets the FIFO in the fill cycle
// of a service frame on a lane above 0, while the FIFO is full. Whether that
// read finds the FIFO full depends on the lane of the service frame. The
// service frames are placed from the last counter frame received, ratio
// logical frames apart, and early strobes move the command frames onto the
// cycle. Returns 0 when no service frame fits in the next 300 to 900 cycles.
task automatic aim_read_at_service(int unsigned ratio, output bit aimed);
  tb_service_t last;
  bit found = 0;
  longint unsigned target = 0;
  longint unsigned decode;
  longint next_frame;
  int unsigned frames;
  int unsigned shift;
  aimed = 0;
  if (ratio == 0) return;

  // wait_idle returns at the clock edge, before the clock's outputs settle
  u_cmd.wait_idle();
  tick();
  for (int n = u_rx.services.size() - 1; n >= epoch_first_service && !found; n--) begin
    if (u_rx.services[n].is_reply || !u_rx.services[n].slot_known) continue;
    last = u_rx.services[n];
    found = 1;
  end
  if (!found) return;
  for (longint unsigned number = logical_number(last.slot, last.lane, N_LANES) + 64'(ratio); target == 0;
       number += 64'(ratio)) begin
    longint unsigned slot;
    int unsigned lane;
    longint unsigned fill;
    slot_of_logical(number, N_LANES, slot, lane);
    fill = frame_fill(last.cycle, last.lane) + 64'((66 * slot) / 8) - 64'((66 * last.slot) / 8) - 64'(last.lane) +
           64'(lane);
    if (fill > cycle + 900) return;
    if (lane != 0 && fill >= cycle + 300) target = fill - REPLY_ENTRY_DELAY;
  end

  // reads up to the aimed one, and the strobes that move the frames onto it
  next_frame = u_cmd.next_frame_crossing();
  decode = crossing_start(next_frame + 3) + 64'(u_cmd.nibble_phase) + 1;
  frames = int'((target - decode + 35) / 36);
  shift = int'(decode + 64'(36 * frames) - target);
  for (int n = 0; n <= int'(frames); n++) read_reg(random_read_address());
  strobe_shift(shift);
  u_cmd.wait_idle();
  tick();
  expect_model(u_cmd.log[u_cmd.log.size()-1].decode_cycle == target,
               $sformatf("aimed read decoded in cycle %0d, planned for %0d", u_cmd.log[u_cmd.log.size()-1].decode_cycle,
                         target));
  aimed = 1;
endtask

// Register reads under large events on two or four lanes. SERVICE_RATIO is
// odd, so service frames move from lane to lane, and large enough that the
// reply FIFO fills while the events hold the other frames. Every fourth round
// has no service frames, so the FIFO empties only when the events end, one
// reply a cycle. The reads run past the end of the events. Whether a read
// finds the FIFO full then depends on the lanes of the frames that took the
// replies before it. One read of each round is aimed at the fill of a
// service frame on a lane above 0, and at least one read must be of that kind.
task automatic test_lane_replies();
  int unsigned latency = 100;
  int unsigned rounds = 16;
  int unsigned ratios[$];
  longint unsigned ratio_from[$];
  longint unsigned ratio_until[$];
  int unsigned reads = 0;
  int unsigned waits;
  int unsigned drop_frames;
  int unsigned lane_decided;
  int unsigned slots = 0;
  int unsigned aimed_reads = 0;
  tb_service_t services[$];
  void'($value$plusargs("rounds=%d", rounds));
  if (N_LANES < 2) lane_fail(cycle, "lane_replies needs a build with two or more lanes");
  u_cmd.set_nibble_phase(0);
  chip_reset();
  lane_first_idle = u_rx.idle_log.size();
  lock_link();
  set_latency(latency);

  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned ratio = (round % 4 == 3) ? 0 : 2 * $urandom_range(5 * N_LANES, 10 * N_LANES) + 1;
    int unsigned count = $urandom_range(24, 32);
    bit aimed;
    longint s0;
    write_reg(5'h03, 16'(ratio));
    u_cmd.wait_idle();
    tick(600);
    ratios.push_back(ratio);
    ratio_from.push_back(cycle);

    // 2 N_LANES flooded crossings, then random clusters and triggers
    s0 = crossing + 8;
    for (int k = 0; k < 2 * N_LANES; k++) begin
      wait_crossing(s0 + k - 3);
      flood_crossing(s0 + k);
      trigger(s0 + k + latency);
    end
    random_traffic(s0 + 2 * N_LANES, s0 + 2 * N_LANES + 20, latency, 10, 40, 10);

    // reads while the events leave, with a no-op now and then to move their phase
    wait_crossing(s0 + latency + 4);
    for (int n = 0; n < int'(count); n++) begin
      if (n == 14) begin
        aim_read_at_service(ratio, aimed);
        aimed_reads += int'(aimed);
      end
      read_reg(random_read_address());
      if ($urandom_range(7) == 0) u_cmd.send_noop();
      reads++;
    end
    read_reg(5'h1C);
    u_cmd.wait_idle();
    tick(1500);
    ratio_until.push_back(cycle);
  end

  read_counters();
  drain();
  check_epoch();
  check_link_clean();
  check_lane_frames(waits, drop_frames, lane_decided);
  epoch_services(services);
  foreach (ratios[r]) begin
    int unsigned checked;
    check_service_spacing(services, ratios[r], ratio_from[r], ratio_until[r], checked);
    slots += checked;
  end
  $display("lane_replies: %0d lanes, %0d reads, %0d dropped, %0d aimed, %0d settled only by the lane, %0d replies waited with every frame checked, %0d CNT_REPLY_DROPS frames, %0d service slots",
           N_LANES, model.replies.size(), board.replies_dropped, aimed_reads, lane_decided, waits, drop_frames, slots);
  if (board.replies_dropped == 0) lane_fail(cycle, "no read met a full reply FIFO");
  if (lane_decided == 0) lane_fail(cycle, "no read whose outcome only the lane of a frame decides");
endtask

// ==== PIXCFG_DATA near other chain activity ====

// Cycle in which a crossing starts, in the strobe rhythm of now
function automatic longint unsigned crossing_start(longint c);
  return cycle - 64'(phase) + 64'(9 * (c - crossing));
endfunction

// An activity frame that starts in crossing c0, queued once the frame before it has begun
task automatic frame_at(longint c0, int unsigned kind, bit [15:0] data);
  wait_crossing(c0 - 1);
  expect_model(u_cmd.next_frame_crossing() == c0 && u_cmd.pending.size() == 0,
               $sformatf("frame for crossing %0d, next free frame at %0d with %0d queued", c0,
                         u_cmd.next_frame_crossing(), u_cmd.pending.size()));
  case (kind)
    0: u_cmd.send_gpulse(5'b00100);
    1: u_cmd.send_gpulse(5'b01000);
    2: u_cmd.send_read(5'h07);
    default: u_cmd.send_write(5'h07, data);
  endcase
endtask

// Decode cycle of the frame that starts in crossing c0, once it has passed
task automatic frame_decode(longint c0, output longint unsigned decode);
  while (u_cmd.log.size() == 0 || longint'(u_cmd.log[u_cmd.log.size()-1].crossing) < c0) tick();
  expect_model(longint'(u_cmd.log[u_cmd.log.size()-1].crossing) == c0,
               $sformatf("no frame starts in crossing %0d", c0));
  decode = u_cmd.log[u_cmd.log.size()-1].decode_cycle;
  while (cycle < decode) tick();
endtask

// One PIXCFG_DATA read at the given offset after a load (kind 0), a capture
// (1), a PIXCFG_DATA read (2) or a PIXCFG_DATA write (3). A read or write is
// taken to end 512 cycles after its decode, the longest access, and a load or
// capture 32 cycles after it. Two flooded crossings are triggered in the
// frame after the read, and 9 to 12 ordinary reads follow, all decoded before
// the earliest cycle in which the PIXCFG_DATA reply can enter. A service
// frame comes every 99 to 165 cycles, so the FIFO is often full and drains
// one reply inside the reply's window.
task automatic pixcfg_trial(int unsigned kind, int unsigned offset, int unsigned latency, output bit window);
  int unsigned ratio = N_LANES * $urandom_range(12, 20);
  int unsigned frames = (kind == 3) ? 5 : 1;
  int unsigned count = $urandom_range(9, 12);
  longint act;
  longint target_crossing;
  longint unsigned predicted;
  longint unsigned activity;
  longint unsigned target;
  longint unsigned decode;
  int unsigned shift;
  int unsigned frames_between;

  write_reg(5'h03, 16'(ratio));
  u_cmd.wait_idle();
  tick(20);

  // activity frame, the read frame and the shift that puts the read at its offset
  act = u_cmd.next_frame_crossing() + 4 * (frames + 8);
  predicted = crossing_start(act + 3) + 1;
  target = predicted + ((kind >= 2) ? 512 : 32) + 64'(offset);
  frames_between = int'((target - predicted + 35) / 36);
  shift = int'(predicted + 64'(36 * frames_between) - target);
  target_crossing = act + 4 * frames_between;
  u_cmd.trigger_at(longint'(target_crossing + 4), tag_for(target_crossing + 4));
  u_cmd.trigger_at(longint'(target_crossing + 5), tag_for(target_crossing + 5));

  // A load or capture is followed by the read within 64 cycles, so its
  // flooded crossings come before the activity and its early strobes.
  if (kind < 2) begin
    wait_crossing(target_crossing + 4 - latency - 3);
    flood_crossing(target_crossing + 4 - latency);
    flood_crossing(target_crossing + 5 - latency);
  end
  frame_at(act - 4 * (frames - 1), kind, 16'($urandom));
  frame_decode(act, activity);
  expect_model(activity == predicted, $sformatf("activity decoded in cycle %0d, planned for %0d", activity, predicted));

  // sync frames hold the read to its frame while the strobes move the rhythm
  u_cmd.send_sync(frames_between - 1);
  u_cmd.send_read(5'h07);

  // one early strobe per crossing, from the crossing of the activity's decode on
  strobe_shift(shift);
  if (kind >= 2) begin
    wait_crossing(target_crossing + 4 - latency - 3);
    flood_crossing(target_crossing + 4 - latency);
    flood_crossing(target_crossing + 5 - latency);
  end

  frame_decode(target_crossing, decode);
  expect_model(decode == target, $sformatf("PIXCFG_DATA read decoded in cycle %0d, planned for %0d", decode, target));
  for (int n = 0; n < int'(count); n++) read_reg((n == int'(count) - 1) ? 5'h1C : random_read_address());
  u_cmd.wait_idle();
  expect_model(u_cmd.log[u_cmd.log.size()-1].decode_cycle + 2 < target + 485,
               $sformatf("the last ordinary read, decoded in cycle %0d, meets the window of the PIXCFG_DATA read of cycle %0d",
                         u_cmd.log[u_cmd.log.size()-1].decode_cycle, target));
  while (cycle < target + 620) tick();
  window = kind >= 1 && offset < 32;
endtask

task automatic test_pixcfg_window();
  region_config_t layout[];
  int unsigned latency = 32;
  int unsigned windows = 0;
  int unsigned waits;
  int unsigned drop_frames;
  int unsigned lane_decided;
  int unsigned pixcfg_reads = 0;
  int unsigned pixcfg_replies = 0;
  string kinds[4] = '{"load", "capture", "read", "write"};
  u_cmd.set_nibble_phase(0);
  calib_reset();
  lane_first_idle = u_rx.idle_log.size();
  lock_link();
  program_latency(latency);
  random_config(layout, 20, 30);
  chain_write(0, 1'b0, layout);

  for (int kind = 0; kind < 4; kind++) begin
    for (int offset = 0; offset <= 32; offset++) begin
      bit window;
      pixcfg_trial(kind, offset, latency, window);
      windows += int'(window);
    end
    $display("pixcfg_window: offsets 0 to 32 after a %s done by cycle %0d", kinds[kind], cycle);
  end

  read_counters();
  drain();
  check_epoch();
  check_link_clean();
  check_lane_frames(waits, drop_frames, lane_decided);
  foreach (model.replies[n]) pixcfg_reads += int'(model.replies[n].addr == 5'h07);
  for (int n = epoch_first_service; n < u_rx.services.size(); n++)
    pixcfg_replies += int'(u_rx.services[n].is_reply && u_rx.services[n].addr == 5'h07);
  $display("pixcfg_window: %0d reads, %0d dropped, %0d PIXCFG_DATA reads and %0d of them dropped, %0d with a 32-cycle entry window, %0d settled by what arrived, %0d replies waited with every frame checked, %0d CNT_REPLY_DROPS frames",
           model.replies.size(), board.replies_dropped, pixcfg_reads, pixcfg_reads - pixcfg_replies, windows,
           board.pixcfg_by_arrival, waits, drop_frames);
  if (board.replies_dropped == 0) lane_fail(cycle, "no read met a full reply FIFO");
  if (board.pixcfg_by_arrival == 0)
    lane_fail(cycle, "no PIXCFG_DATA read met a change in the fill of the reply FIFO inside its entry window");
endtask

`SGR_TEST(lane_replies)
`SGR_TEST(pixcfg_window)

`include "sgr_fine_tests.svh"
