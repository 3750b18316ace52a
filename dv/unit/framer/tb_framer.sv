// Framer unit testbench with a lane receiver written from the link rules
// The testbench computes in blocking assignments inside its clocked process
/* verilator lint_off BLKSEQ */
// Stimulus signals start at known values and are then driven by the processes
/* verilator lint_off PROCASSINIT */
// Lane and counter indices are plain ints, wider than the arrays they select
/* verilator lint_off UNUSEDSIGNAL */
module tb_framer;
  import sgr_pkg::*;

  parameter int unsigned N_LANES = 4;

  localparam int unsigned FRAME_BITS = 66;
  localparam int unsigned LOCK_HEADERS = 32;
  localparam int unsigned SKEW_MAX = 44;
  localparam int unsigned WORD_DEPTH = 8;
  localparam int unsigned REPLY_DEPTH = 8;
  localparam longint WAIT_BOUND = 30;
  // Specification: a frame takes its reply or counter value 7 - l cycles
  // before its first byte appears on lane l
  localparam longint FILL_LEAD = 7;
  localparam longint FIRST_FRAME_BOUND = 16;
  localparam longint MAX_CYCLES = 400000;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Specification: PRBS mode. The framer's CTRL input is the register, which
  // holds a write decoded in cycle d from cycle d + 2.
  localparam longint CTRL_SEEN = 2;
  localparam longint SWITCH_DELAY = 11;
  localparam longint GROUP_CYCLES = 33;
  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned RESUME_SLOTS = 64;
  localparam int unsigned DESCRAMBLER_BITS = 58;
  localparam int unsigned PRBS_REF_BYTES = 4096;
  localparam int unsigned MAX_EPISODES = 16;
  // Relock search starts this many cycles before the frames resume
  localparam longint RELOCK_LEAD = 4;

  typedef enum int {
    MARK_NONE,
    MARK_RESET,
    MARK_PRBS
  } mark_e;

  typedef enum int {
    SLOT_NORMAL,
    SLOT_QUIET,
    SLOT_PRBS,
    SLOT_RESUME_FIRST
  } slot_kind_e;

  // Decode cycles of the writes that set and clear PRBS mode
  typedef struct {
    longint on;
    longint off;
  } episode_t;

  typedef struct {
    mark_e mark;
    logic [1:0] sync;
    logic [63:0] payload;
    longint t;
  } rx_frame_t;

  typedef struct {
    int epoch;
    int gid;
    logic control;
    logic [63:0] word;
    longint accepted;
  } exp_word_t;

  typedef struct {
    int epoch;
    int gid;
    reply_t reply;
    longint accepted;
  } exp_reply_t;

  typedef struct {
    longint cycle;
    int first_gid;
    int accepted_gids;
    bit dropped;
  } offer_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic word_valid = 1'b0;
  link_word_t word = '0;
  logic word_ready;
  logic reply_valid = 1'b0;
  reply_t reply = '0;
  logic reply_drop;
  logic [N_COUNTERS-1:0][COUNTER_W-1:0] counters = '0;
  ctrl_reg_t ctrl = '0;
  logic [15:0] service_ratio = '0;
  logic [N_LANES*8-1:0] lane_data;

  sgr_framer #(
      .N_LANES(N_LANES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_word_valid   (word_valid),
      .i_word         (word),
      .o_word_ready   (word_ready),
      .i_reply_valid  (reply_valid),
      .i_reply        (reply),
      .o_reply_drop   (reply_drop),
      .i_counters     (counters),
      .i_ctrl         (ctrl),
      .i_service_ratio(service_ratio),
      .o_lane_data    (lane_data)
  );

  always #5 clk = ~clk;

  // Run settings
  int unsigned seed;
  int unsigned active_field;
  int unsigned ratio;
  int unsigned lanes;
  int unsigned ratio_eff;
  bit do_prbs;
  int unsigned episode_count;
  int skew[N_LANES];
  longint cycle = 0;
  int errors = 0;

  // Stimulus controls, set by the main sequence
  int word_rate = 0;
  int reply_rate = 0;
  int burst_left = 0;
  bit first_after_reset = 0;
  bit started = 0;

  // Stimulus side bookkeeping
  int tb_epoch = 0;
  bit prev_rst_n = 1'b1;
  int word_gid = 0;
  int reply_gid = 0;
  int word_epoch_first[int];
  int reply_epoch_first[int];
  longint release_cycle[int];
  exp_word_t exp_words[$];
  exp_reply_t exp_replies[$];
  longint word_sent_t[int];
  longint reply_sent_t[int];
  int reply_sent_lane[int];
  offer_t ready_low[$];
  int ready_low_epoch[$];
  offer_t reply_offers[$];
  int reply_offer_epoch[$];
  bit reply_pending = 0;
  reply_t reply_pending_data;
  longint reply_pending_cycle;
  int drops = 0;
  int replies_sent = 0;
  int words_sent = 0;
  int counters_sent = 0;
  int idles_seen = 0;
  longint counter_change[N_COUNTERS][$];
  logic [15:0] counter_hist[N_COUNTERS][$];

  // PRBS episodes and the line seen in them
  episode_t episodes[$];
  longint group_origin = NEVER;
  logic [7:0] prbs_ref[$];
  int prbs_checked[MAX_EPISODES][N_LANES];
  bit relock_done[MAX_EPISODES][N_LANES];
  bit relock_bits[MAX_EPISODES][N_LANES][$];
  int relocks_checked = 0;
  int quiet_slots = 0;

  // Lane receivers
  typedef struct {
    logic [7:0] data;
    bit zero_due;
    longint t;
  } lane_entry_t;

  lane_entry_t delay_line[N_LANES][$];
  longint rx_bits[N_LANES][$];
  bit rx_locked[N_LANES];
  bit rx_in_reset[N_LANES];
  logic [57:0] rx_hist[N_LANES];
  rx_frame_t lane_frames[N_LANES][$];

  // Reassembly and scoreboard
  bit asm_synced = 0;
  bit asm_from_reset = 1;
  longint asm_slot = 0;
  int sb_epoch = 0;
  bit sb_phase_known = 0;
  int sb_since = 0;
  bit sb_rot_known = 0;
  int sb_rot = 0;
  int slots_seen = 0;

  function automatic void fail(string what);
    errors++;
    $error("N_LANES=%0d active=%0d ratio=%0d seed=%0d cycle=%0d: %s", N_LANES, active_field, ratio,
           seed, cycle, what);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Independent PRBS-31 model, x^31 + x^28 + 1, all ones at start
  function automatic void prbs_model(int count, ref logic [7:0] bytes[$]);
    logic [30:0] s = '1;
    logic b;
    bytes.delete();
    for (int n = 0; n < count; n++) begin
      logic [7:0] v;
      for (int i = 7; i >= 0; i--) begin
        b = s[30] ^ s[27];
        s = {s[29:0], b};
        v[i] = b;
      end
      bytes.push_back(v);
    end
  endfunction

  function automatic logic [15:0] counter_value(int index, longint at);
    logic [15:0] v = counter_hist[index][0];
    foreach (counter_change[index][i]) begin
      if (counter_change[index][i] <= at) v = counter_hist[index][i];
    end
    return v;
  endfunction

  // Receiver: block lock, descrambling, deframing
  function automatic bit header_ok(int lane, int at);
    bit b1 = rx_bits[lane][at][0];
    bit b0 = rx_bits[lane][at+1][0];
    return b1 != b0;
  endfunction

  function automatic void rx_reset(int lane, mark_e mark);
    rx_frame_t f;
    rx_bits[lane].delete();
    rx_locked[lane] = 0;
    rx_hist[lane] = '1;
    f.mark = mark;
    f.sync = 0;
    f.payload = 0;
    f.t = 0;
    lane_frames[lane].push_back(f);
  endfunction

  function automatic void rx_byte(int lane, lane_entry_t e);
    if (e.zero_due) begin
      if (e.data != 0) fail($sformatf("lane %0d not zero in reset", lane));
      if (!rx_in_reset[lane]) rx_reset(lane, MARK_RESET);
      rx_in_reset[lane] = 1;
      return;
    end
    rx_in_reset[lane] = 0;
    prbs_byte_check(lane, e);
    relock_collect(lane, e);
    for (int i = 7; i >= 0; i--) rx_bits[lane].push_back((e.t << 1) | longint'(e.data[i]));

    while (!rx_locked[lane] && rx_bits[lane].size() >= LOCK_HEADERS * FRAME_BITS) begin
      bit ok = 1;
      for (int k = 0; k < LOCK_HEADERS; k++) begin
        if (!header_ok(lane, k * FRAME_BITS)) begin
          ok = 0;
          break;
        end
      end
      if (ok) begin
        rx_locked[lane] = 1;
      end else begin
        longint b = rx_bits[lane].pop_front();
        if (b[0]) fail($sformatf("lane %0d sent ones before its first frame", lane));
      end
    end

    while (rx_locked[lane] && rx_bits[lane].size() >= FRAME_BITS) begin
      rx_frame_t f;
      longint b;
      bit in_prbs;
      b = rx_bits[lane].pop_front();
      f.t = b >>> 1;
      f.sync[1] = b[0];
      b = rx_bits[lane].pop_front();
      f.sync[0] = b[0];
      // The receiver keeps its block position through PRBS mode, and its
      // descrambler takes the PRBS bits in payload positions as it finds them
      in_prbs = (slot_kind(f.t) == SLOT_PRBS);
      if (!in_prbs && f.sync != SYNC_DATA && f.sync != SYNC_CTRL)
        fail($sformatf("lane %0d bad sync header %b at t=%0d after lock", lane, f.sync, f.t));
      for (int i = 63; i >= 0; i--) begin
        logic y;
        b = rx_bits[lane].pop_front();
        y = b[0];
        f.payload[i] = y ^ rx_hist[lane][38] ^ rx_hist[lane][57];
        rx_hist[lane] = {rx_hist[lane][56:0], y};
      end
      f.mark = in_prbs ? MARK_PRBS : MARK_NONE;
      lane_frames[lane].push_back(f);
    end
  endfunction

  // PRBS mode windows, from the decode cycles and the gearbox groups
  function automatic longint group_at(longint x);
    longint k = (x - group_origin + GROUP_CYCLES - 1) / GROUP_CYCLES;
    return group_origin + k * GROUP_CYCLES;
  endfunction

  function automatic longint prbs_start(episode_t e);
    return group_at(e.on + SWITCH_DELAY);
  endfunction

  function automatic longint prbs_end(episode_t e);
    return (e.off == NEVER) ? NEVER : group_at(e.off + SWITCH_DELAY);
  endfunction

  function automatic bit has_prbs(episode_t e);
    return prbs_start(e) < prbs_end(e);
  endfunction

  function automatic longint quiet_end(episode_t e);
    if (e.off == NEVER) return NEVER;
    if (!has_prbs(e)) return e.off + SWITCH_DELAY;
    return prbs_end(e) + longint'(RESUME_SLOTS / GROUP_SLOTS) * GROUP_CYCLES;
  endfunction

  // Kind of the lane slot that starts in cycle t
  function automatic slot_kind_e slot_kind(longint t);
    if (group_origin == NEVER) return SLOT_NORMAL;
    foreach (episodes[i]) begin
      if (has_prbs(episodes[i]) && t >= prbs_start(episodes[i]) && t < prbs_end(episodes[i]))
        return SLOT_PRBS;
    end
    foreach (episodes[i]) begin
      if (has_prbs(episodes[i]) && t == prbs_end(episodes[i])) return SLOT_RESUME_FIRST;
    end
    foreach (episodes[i]) begin
      if (t >= episodes[i].on + SWITCH_DELAY && t < quiet_end(episodes[i])) return SLOT_QUIET;
    end
    return SLOT_NORMAL;
  endfunction

  function automatic int prbs_episode_at(longint t);
    if (group_origin == NEVER) return -1;
    foreach (episodes[i]) begin
      if (has_prbs(episodes[i]) && t >= prbs_start(episodes[i]) && t < prbs_end(episodes[i]))
        return i;
    end
    return -1;
  endfunction

  // Every lane sends PRBS-31 from all ones in exactly the cycles of the window
  function automatic void prbs_byte_check(int lane, lane_entry_t e);
    int i = prbs_episode_at(e.t);
    longint k;
    if (i < 0) return;
    k = e.t - prbs_start(episodes[i]);
    if (k >= longint'(prbs_ref.size())) begin
      fail("PRBS window longer than the reference");
    end else if (e.data != prbs_ref[k]) begin
      fail($sformatf(
           "lane %0d PRBS byte %0d of episode %0d is %h, expected %h",
           lane,
           k,
           i,
           e.data,
           prbs_ref[k]
           ));
    end
    prbs_checked[i][lane]++;
  endfunction

  // A receiver that lost lock in PRBS mode searches every bit position at once
  // and locks on 32 consecutive valid sync headers. Its descrambler then needs
  // one frame, so it must read every frame from the first data slot on.
  function automatic void relock_collect(int lane, lane_entry_t e);
    int unsigned need = (LOCK_HEADERS + 1) * FRAME_BITS + RELOCK_LEAD * 8 + FRAME_BITS;
    foreach (episodes[i]) begin
      longint from;
      if (relock_done[i][lane] || !has_prbs(episodes[i]) || prbs_end(episodes[i]) == NEVER)
        continue;
      from = prbs_end(episodes[i]) - RELOCK_LEAD;
      if (e.t < from) continue;
      for (int b = 7; b >= 0; b--) relock_bits[i][lane].push_back(e.data[b]);
      if (relock_bits[i][lane].size() >= need) begin
        relock_done[i][lane] = 1;
        relock_check(i, lane);
        relock_bits[i][lane].delete();
      end
    end
  endfunction

  function automatic void relock_check(int i, int lane);
    longint window_end = prbs_end(episodes[i]) + (LOCK_HEADERS + 3) * FRAME_BITS / 8;
    int found = -1;
    int offset;
    // The check needs a line without PRBS mode for its length
    foreach (episodes[j]) begin
      if (j != i && has_prbs(
              episodes[j]
          ) && prbs_start(
              episodes[j]
          ) >= prbs_end(
              episodes[i]
          ) && prbs_start(
              episodes[j]
          ) < window_end)
        return;
    end
    for (
        int p = 0; p + LOCK_HEADERS * FRAME_BITS <= relock_bits[i][lane].size() && found < 0; p++
    ) begin
      bit ok = 1;
      for (int k = 0; k < LOCK_HEADERS && ok; k++) begin
        if (relock_bits[i][lane][p+k*FRAME_BITS] == relock_bits[i][lane][p+k*FRAME_BITS+1]) ok = 0;
      end
      if (ok) found = p;
    end
    offset = found - int'(RELOCK_LEAD) * 8;
    if (found < 0) begin
      fail($sformatf("lane %0d: no block lock after PRBS episode %0d", lane, i));
    end else if (((offset % int'(FRAME_BITS)) + int'(FRAME_BITS)) % int'(FRAME_BITS) != 0) begin
      fail($sformatf(
           "lane %0d: block lock at bit %0d off the frame grid after episode %0d", lane, offset, i
           ));
    end else if (offset + int'((LOCK_HEADERS + 1) * FRAME_BITS) > int'(RESUME_SLOTS * FRAME_BITS)) begin
      fail($sformatf("lane %0d: block lock at bit %0d too late after episode %0d", lane, offset, i
           ));
    end else begin
      relocks_checked++;
    end
  endfunction

  // Scoreboard of one logical frame
  function automatic void sb_frame(int lane, rx_frame_t f);
    logic [1:0] kind = f.payload[63:62];
    bit is_word = (f.sync == SYNC_DATA) || (kind == CTRL_HEADER);
    bit is_service = (f.sync == SYNC_CTRL) && (kind == CTRL_SERVICE);
    bit is_reply = is_service && f.payload[61];
    bit is_counter = is_service && !f.payload[61];
    bit is_idle = (f.sync == SYNC_CTRL) && (kind == CTRL_IDLE);
    bit service_pos = 0;
    bit word_waits;
    bit reply_waits;

    if (f.sync == SYNC_CTRL && kind == CTRL_ALIGN) begin
      fail($sformatf("alignment frame outside an alignment slot, lane %0d slot %0d", lane, asm_slot
           ));
      return;
    end

    // Service position
    if (ratio_eff != 0) begin
      if (!sb_phase_known && is_counter) begin
        sb_phase_known = 1;
        sb_since = ratio_eff - 1;
      end
      if (sb_phase_known) begin
        service_pos = (sb_since + 1 == ratio_eff);
        sb_since = service_pos ? 0 : sb_since + 1;
      end
    end
    if (service_pos && !is_service)
      fail($sformatf("logical frame at a service position is not a service frame (t=%0d)", f.t));
    if (is_counter && !service_pos)
      fail($sformatf("counter frame outside a service position (t=%0d)", f.t));

    word_waits = exp_words.size() != 0 && exp_words[0].epoch == sb_epoch &&
        exp_words[0].accepted + WAIT_BOUND <= f.t;
    reply_waits = exp_replies.size() != 0 && exp_replies[0].epoch == sb_epoch &&
        exp_replies[0].accepted + WAIT_BOUND <= f.t;
    if (!service_pos && word_waits && !is_word)
      fail(
          $sformatf(
          "event word waiting since %0d but frame at t=%0d carries none", exp_words[0].accepted, f.t
          ));
    if (service_pos && reply_waits && !is_reply)
      fail($sformatf(
           "reply waiting since %0d but service frame at t=%0d carries a counter",
           exp_replies[0].accepted,
           f.t
           ));
    if (is_idle && reply_waits) fail($sformatf("idle frame at t=%0d while a reply waits", f.t));

    if (is_word) begin
      if (exp_words.size() == 0 || exp_words[0].epoch != sb_epoch) begin
        fail($sformatf("unexpected event word %h sync %b", f.payload, f.sync));
      end else begin
        exp_word_t e = exp_words.pop_front();
        if (e.control != (f.sync == SYNC_CTRL) || e.word != f.payload)
          fail($sformatf(
               "event word %0d expected %0b/%h seen sync %b payload %h",
               e.gid,
               e.control,
               e.word,
               f.sync,
               f.payload
               ));
        word_sent_t[e.gid] = f.t;
        words_sent++;
      end
    end else if (is_service) begin
      if ((f.payload & ~64'hE000_0000_01F0_FFFF) != 0)
        fail($sformatf("service frame with stray bits %h", f.payload));
      if (is_reply) begin
        if (exp_replies.size() == 0 || exp_replies[0].epoch != sb_epoch) begin
          fail($sformatf("unexpected reply %h", f.payload));
        end else begin
          exp_reply_t e = exp_replies.pop_front();
          if (f.payload[24:20] != e.reply.addr || f.payload[15:0] != e.reply.data)
            fail($sformatf(
                 "reply %0d expected %h/%h seen %h", e.gid, e.reply.addr, e.reply.data, f.payload));
          reply_sent_t[e.gid] = f.t;
          reply_sent_lane[e.gid] = lane;
          replies_sent++;
        end
      end else begin
        int index = int'(f.payload[24:20]) - int'(COUNTER_BASE);
        if (ratio_eff == 0) fail("counter frame with the service ratio off");
        if (index < 0 || index >= N_COUNTERS) begin
          fail($sformatf("counter address %h out of range", f.payload[24:20]));
        end else begin
          if (sb_rot_known && index != sb_rot)
            fail($sformatf(
                 "counter rotation expected %h seen %h", sb_rot + COUNTER_BASE, f.payload[24:20]));
          sb_rot_known = 1;
          sb_rot = (index + 1) % N_COUNTERS;
          if (counter_value(index, f.t - FILL_LEAD + lane) != f.payload[15:0])
            fail($sformatf(
                 "counter %h value %h at t=%0d on lane %0d, expected %h",
                 f.payload[24:20],
                 f.payload[15:0],
                 f.t,
                 lane,
                 counter_value(
                     index, f.t - FILL_LEAD + lane
                 )
                 ));
          counters_sent++;
        end
      end
    end else if (is_idle) begin
      if (f.payload != 0) fail($sformatf("idle frame with payload %h", f.payload));
      idles_seen++;
    end else begin
      fail($sformatf("unknown frame sync %b payload %h", f.sync, f.payload));
    end
  endfunction

  function automatic void sb_end_epoch(mark_e mark);
    while (exp_words.size() != 0 && exp_words[0].epoch <= sb_epoch) void'(exp_words.pop_front());
    while (exp_replies.size() != 0 && exp_replies[0].epoch <= sb_epoch)
    void'(exp_replies.pop_front());
    sb_epoch++;
    asm_synced = 0;
    asm_from_reset = (mark == MARK_RESET);
    sb_phase_known = (mark == MARK_RESET);
    sb_since = 0;
    sb_rot_known = (mark == MARK_RESET);
    sb_rot = 0;
  endfunction

  // Lane reassembly on the alignment frames
  function automatic void reassemble();
    forever begin
      int markers = 0;
      int prbs_marks = 0;
      slot_kind_e kind;
      bit all_align = 1;
      bit same_t = 1;
      longint t_min = NEVER;

      // Lanes at or above A carry only idle frames
      for (int l = lanes; l < N_LANES; l++) begin
        while (lane_frames[l].size() != 0) begin
          rx_frame_t f = lane_frames[l].pop_front();
          logic [63:0] readable = (slot_kind(
              f.t
          ) == SLOT_RESUME_FIRST) ? f.payload[63-DESCRAMBLER_BITS:0] : f.payload;
          if (f.mark == MARK_NONE && (f.sync != SYNC_CTRL || readable != 0))
            fail($sformatf("inactive lane %0d sent %b/%h", l, f.sync, f.payload));
        end
      end

      for (int l = 0; l < lanes; l++) begin
        if (lane_frames[l].size() == 0) return;
      end
      for (int l = 0; l < lanes; l++) begin
        rx_frame_t f = lane_frames[l][0];
        if (f.mark == MARK_RESET) markers++;
        if (f.mark == MARK_PRBS) prbs_marks++;
        if (f.mark != MARK_NONE || f.sync != SYNC_CTRL || f.payload != {CTRL_ALIGN, 62'd0})
          all_align = 0;
        if (f.t != lane_frames[0][0].t) same_t = 0;
        if (f.mark != MARK_RESET && f.t < t_min) t_min = f.t;
      end

      if (markers == lanes) begin
        mark_e mark = lane_frames[0][0].mark;
        for (int l = 0; l < lanes; l++) begin
          if (lane_frames[l][0].mark != mark) fail("lanes disagree on the stream break");
          void'(lane_frames[l].pop_front());
        end
        sb_end_epoch(mark);
        continue;
      end

      if (!asm_synced) begin
        if (markers == 0 && all_align && same_t) begin
          asm_synced = 1;
          asm_slot = 0;
          // An alignment slot starts a gearbox group
          group_origin = lane_frames[0][0].t;
          if (asm_from_reset && lane_frames[0][0].t > release_cycle[sb_epoch] + FIRST_FRAME_BOUND)
            fail($sformatf(
                 "first frame at t=%0d, reset ended at %0d",
                 lane_frames[0][0].t,
                 release_cycle[sb_epoch]
                 ));
        end else begin
          if (asm_from_reset && markers == 0) begin
            for (int l = 0; l < lanes; l++)
            $display(
                "lane %0d first frame t=%0d sync %b payload %h",
                l,
                lane_frames[l][0].t,
                lane_frames[l][0].sync,
                lane_frames[l][0].payload
            );
            fail("first frames after reset are not alignment frames on every lane");
          end
          asm_from_reset = 0;
          for (int l = 0; l < lanes; l++) begin
            if (lane_frames[l][0].mark != MARK_RESET && lane_frames[l][0].t == t_min)
              void'(lane_frames[l].pop_front());
          end
          continue;
        end
      end

      if (markers != 0) begin
        fail("stream break on some lanes only");
        for (int l = 0; l < lanes; l++) begin
          if (lane_frames[l][0].mark != MARK_RESET) void'(lane_frames[l].pop_front());
        end
        continue;
      end

      // One lane slot, lanes in logical order
      if (!same_t) fail($sformatf("slot %0d not sent in lockstep", asm_slot));
      if (prbs_marks != 0) begin
        if (prbs_marks != lanes) fail("PRBS on some lanes only");
        for (int l = 0; l < lanes; l++) void'(lane_frames[l].pop_front());
        asm_slot++;
        continue;
      end
      kind = slot_kind(lane_frames[0][0].t);
      for (int l = 0; l < lanes; l++) begin
        rx_frame_t f = lane_frames[l].pop_front();
        if (kind == SLOT_RESUME_FIRST) begin
          // Only the bits after the descrambler's span can be read
          if (f.sync != SYNC_CTRL || f.payload[63-DESCRAMBLER_BITS:0] != 0)
            fail($sformatf(
                 "lane %0d first frame after PRBS mode %b/%h is not empty", l, f.sync, f.payload));
        end else if (asm_slot % longint'(ALIGN_INTERVAL) == 0) begin
          if (f.sync != SYNC_CTRL || f.payload != {CTRL_ALIGN, 62'd0})
            fail($sformatf("lane %0d slot %0d is not an alignment frame", l, asm_slot));
        end else if (kind == SLOT_QUIET) begin
          if (f.sync != SYNC_CTRL || f.payload != 0)
            fail($sformatf(
                 "lane %0d slot %0d at t=%0d carries %b/%h while PRBS mode holds the link",
                 l,
                 asm_slot,
                 f.t,
                 f.sync,
                 f.payload
                 ));
        end else begin
          sb_frame(l, f);
        end
      end
      if (kind != SLOT_NORMAL) quiet_slots++;
      asm_slot++;
      slots_seen++;
    end
  endfunction

  // Per-cycle driver and receiver
  always @(posedge clk) begin
    bit zero_due;
    cycle <= cycle + 1;
    zero_due = !prev_rst_n;

    // Reset bookkeeping
    if (!rst_n && prev_rst_n) begin
      tb_epoch++;
      word_epoch_first[tb_epoch]  = word_gid;
      reply_epoch_first[tb_epoch] = reply_gid;
    end
    if (rst_n && !prev_rst_n) release_cycle[tb_epoch] = cycle;
    prev_rst_n <= rst_n;

    // Port checks in reset
    if (started && !rst_n && word_ready) fail("o_word_ready high in reset");
    if (started && zero_due && reply_drop) fail("o_reply_drop in reset");

    // Replies: the drop answer comes one cycle later
    if (started && reply_drop && !reply_pending) fail("o_reply_drop without a reply");
    if (reply_pending && rst_n) begin
      offer_t o;
      o.cycle = reply_pending_cycle;
      o.first_gid = reply_epoch_first[tb_epoch];
      o.accepted_gids = reply_gid;
      o.dropped = reply_drop;
      reply_offers.push_back(o);
      reply_offer_epoch.push_back(tb_epoch);
      if (reply_drop) begin
        drops++;
      end else begin
        exp_reply_t e;
        e.epoch = tb_epoch;
        e.gid = reply_gid++;
        e.reply = reply_pending_data;
        e.accepted = reply_pending_cycle;
        exp_replies.push_back(e);
        reply_sent_t[e.gid] = NEVER;
      end
    end
    reply_pending = reply_valid && rst_n;
    reply_pending_data = reply;
    reply_pending_cycle = cycle;

    // Event words
    if (rst_n && !word_ready) begin
      offer_t o;
      o.cycle = cycle;
      o.first_gid = word_epoch_first[tb_epoch];
      o.accepted_gids = word_gid;
      o.dropped = 0;
      ready_low.push_back(o);
      ready_low_epoch.push_back(tb_epoch);
    end
    if (first_after_reset && rst_n && word_valid && !word_ready)
      fail("word not taken in the first cycle after reset");
    if (word_valid && word_ready) begin
      exp_word_t e;
      e.epoch = tb_epoch;
      e.gid = word_gid++;
      e.control = word.control;
      e.word = word.word;
      e.accepted = cycle;
      exp_words.push_back(e);
      word_sent_t[e.gid] = NEVER;
    end
    if (!(word_valid && !word_ready)) begin
      link_word_t w;
      w.control = ($urandom_range(99) < 20);
      w.word = {$urandom, $urandom};
      if (w.control) w.word[63:62] = CTRL_HEADER;
      word <= w;
      word_valid <= first_after_reset || ($urandom_range(99) < word_rate);
    end

    // New reply offers
    begin
      reply_t r;
      r.addr = reg_addr_t'($urandom);
      r.data = reg_data_t'($urandom);
      reply <= r;
      if (burst_left > 0) begin
        reply_valid <= 1'b1;
        burst_left  <= burst_left - 1;
      end else begin
        reply_valid <= first_after_reset || ($urandom_range(999) < reply_rate);
      end
    end

    // Counters change now and then
    if ($urandom_range(99) == 0) begin
      int index;
      logic [15:0] v;
      index = $urandom_range(N_COUNTERS - 1);
      v = 16'($urandom);
      counters[index] <= v;
      counter_change[index].push_back(cycle + 1);
      counter_hist[index].push_back(v);
    end

    // Lane skew and receivers
    for (int l = 0; l < N_LANES && started; l++) begin
      lane_entry_t e;
      e.data = lane_data[8*l+:8];
      e.zero_due = zero_due;
      e.t = cycle;
      delay_line[l].push_back(e);
      if (delay_line[l].size() > skew[l]) rx_byte(l, delay_line[l].pop_front());
    end
    reassemble();
    if (!rst_n) started = 1;

    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: seed=%0d cycle=%0d", seed, cycle);
  end

  // Handshake counts against the FIFO depths, once the stream is in
  function automatic int sent_by(ref longint sent_t[int], input int first, input int last,
                                 input longint at);
    int n = 0;
    for (int g = last - 1; g >= first; g--) begin
      if (sent_t[g] <= at) begin
        n = g - first + 1;
        break;
      end
    end
    return n;
  endfunction

  function automatic void final_checks();
    longint reply_pop_t[int];
    foreach (ready_low[i]) begin
      offer_t o = ready_low[i];
      int in_system = o.accepted_gids - o.first_gid - sent_by(
          word_sent_t, o.first_gid, o.accepted_gids, o.cycle
      );
      if (in_system < WORD_DEPTH) begin
        fail($sformatf("o_word_ready low at %0d with %0d words in the framer", o.cycle, in_system));
        break;
      end
    end
    // A reply is dropped exactly when 8 replies wait, counting one that
    // leaves in the same cycle
    foreach (reply_sent_t[g])
    reply_pop_t[g] = (reply_sent_t[g] == NEVER) ? NEVER :
        reply_sent_t[g] - FILL_LEAD + longint'(reply_sent_lane[g]);
    foreach (reply_offers[i]) begin
      offer_t o = reply_offers[i];
      int in_system = o.accepted_gids - o.first_gid - sent_by(
          reply_pop_t, o.first_gid, o.accepted_gids, o.cycle - 1
      );
      if (o.dropped != (in_system >= REPLY_DEPTH)) begin
        fail($sformatf(
             "reply at %0d %s with %0d replies in the framer",
             o.cycle,
             o.dropped ? "dropped" : "taken",
             in_system
             ));
        break;
      end
    end
  endfunction

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    // The flag is raised a cycle early so that the driver offers a word and a
    // reply in the first cycle out of reset, and checks them at its end
    rst_n <= 1'b0;
    run_cycles(n - 1);
    first_after_reset <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    first_after_reset <= 1'b0;
  endtask

  task automatic drain();
    int waited = 0;
    word_rate  = 0;
    reply_rate = 0;
    while ((exp_words.size() != 0 || exp_replies.size() != 0 || reply_pending || word_valid) &&
           waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000)
      fail($sformatf("%0d words and %0d replies never sent", exp_words.size(), exp_replies.size()));
  endtask

  task automatic traffic(int n);
    for (int i = 0; i < n; i += 100) begin
      word_rate  = ($urandom_range(3) == 0) ? 100 : $urandom_range(60);
      reply_rate = $urandom_range(30);
      if ($urandom_range(7) == 0) begin
        burst_left = 24;
        word_rate  = 100;
      end
      run_cycles(100);
    end
  endtask

  task automatic check_prbs();
    int with_prbs = 0;
    int reentries = 0;
    foreach (episodes[i]) begin
      longint expected = has_prbs(
          episodes[i]
      ) ? prbs_end(
          episodes[i]
      ) - prbs_start(
          episodes[i]
      ) : 0;
      if (has_prbs(episodes[i])) with_prbs++;
      for (int l = 0; l < N_LANES; l++) begin
        if (prbs_checked[i][l] != expected)
          fail($sformatf(
               "lane %0d sent %0d PRBS bytes in episode %0d, expected %0d",
               l,
               prbs_checked[i][l],
               i,
               expected
               ));
      end
    end
    foreach (episodes[i]) begin
      if (i > 0 && has_prbs(
              episodes[i]
          ) && has_prbs(
              episodes[i-1]
          ) && prbs_start(
              episodes[i]
          ) < quiet_end(
              episodes[i-1]
          ))
        reentries++;
    end
    $display("PRBS episodes %0d, %0d with PRBS, %0d entered in resume slots", episodes.size(),
             with_prbs, reentries);
    if (with_prbs < 2) fail($sformatf("only %0d episodes reached PRBS mode", with_prbs));
    if (relocks_checked < lanes)
      fail($sformatf("only %0d relock searches checked", relocks_checked));
  endtask

  // PRBS mode in mid-event with replies waiting. Some episodes are short
  // enough to end before a group boundary, and some start soon after the
  // previous one, in its resume slots.
  task automatic prbs_episode(int index);
    episode_t e;
    int hold;
    word_rate  = 100;
    burst_left = 2 + $urandom_range(10);
    run_cycles(10 + $urandom_range(GROUP_CYCLES));
    e.on  = cycle - CTRL_SEEN + 1;
    e.off = NEVER;
    episodes.push_back(e);
    ctrl.prbs_enable <= 1'b1;
    case ($urandom_range(
        3
    ))
      0: hold = $urandom_range(40);
      default: hold = 150 + $urandom_range(700);
    endcase
    word_rate  = $urandom_range(100);
    reply_rate = $urandom_range(30);
    run_cycles(hold + 1);
    episodes[index].off = cycle - CTRL_SEEN + 1;
    ctrl.prbs_enable <= 1'b0;
    if ($urandom_range(3) == 0) traffic(100 + 100 * $urandom_range(3));
    else traffic(1200);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("active=%d", active_field)) active_field = N_LANES;
    if (!$value$plusargs("ratio=%d", ratio)) ratio = 64;
    if (!$value$plusargs("prbs=%d", episode_count)) episode_count = 0;
    do_prbs = (episode_count != 0);
    if (episode_count > MAX_EPISODES) $fatal(1, "at most %0d PRBS episodes", MAX_EPISODES);
    prbs_model(PRBS_REF_BYTES, prbs_ref);
    void'($urandom(seed));
    lanes = (active_field < N_LANES) ? active_field : N_LANES;
    ratio_eff = (ratio == 0) ? 0 : (ratio < 4) ? 4 : ratio;
    for (int l = 0; l < N_LANES; l++) skew[l] = (l == 0) ? 0 : $urandom_range(SKEW_MAX);
    for (int i = 0; i < N_COUNTERS; i++) begin
      counters[i] = 16'h1000 * 16'(i) + 16'($urandom_range(255));
      counter_change[i].push_back(0);
      counter_hist[i].push_back(counters[i]);
    end
    ctrl = '0;
    ctrl.active_lanes_m1 = 2'(active_field - 1);
    service_ratio = 16'(ratio);

    // Reset, traffic, reset in mid-traffic, traffic, drain
    run_cycles(5);
    do_reset(4);
    traffic(6000);
    do_reset(2 + $urandom_range(8));
    traffic(6000);
    drain();

    if (do_prbs) begin
      for (int i = 0; i < int'(episode_count); i++) prbs_episode(i);
      drain();
      run_cycles(SKEW_MAX + 600);
      check_prbs();
    end

    // Quiet link: counters and idle frames only
    run_cycles(3000);
    final_checks();
    if (words_sent < 500) fail($sformatf("only %0d event words checked", words_sent));
    if (replies_sent < 50) fail($sformatf("only %0d replies checked", replies_sent));
    if (drops == 0) fail("the reply FIFO never overflowed");
    if (ready_low.size() == 0) fail("o_word_ready never went low");
    if (ratio_eff != 0 && counters_sent < 5) fail("too few counter frames");
    if (idles_seen == 0) fail("no idle frames seen");
    if (do_prbs && quiet_slots < RESUME_SLOTS) fail("too few slots held for PRBS mode");
    $display(
        "words %0d replies %0d drops %0d counters %0d idles %0d slots %0d held %0d relocks %0d",
        words_sent, replies_sent, drops, counters_sent, idles_seen, slots_seen, quiet_slots,
        relocks_checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
