// Unit testbench of sgr_region against its own model of the region contract
`timescale 1ps / 1ps

module tb_region;
  import sgr_pkg::*;

  parameter int unsigned BUFFER_DEPTH = 12;
  parameter int unsigned MAX_LATENCY = 511;
  parameter int unsigned FINE_W = 4;

  localparam int HALF_PERIOD = 1389;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int SLOT_COUNT = SLOTS;
  localparam int REQ_TIMEOUT = 24;
  localparam longint EXPIRY_DELAY = longint'(D_EXP);
  localparam longint CYCLES_PER_CROSSING = longint'(PHASES);

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  matrix_ctrl_t ctrl;
  hitmap_t disc;
  hitmap_t tdc_hit;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] tdc_code;
  hitmap_t inject;
  slot_t read_slot;
  logic req;
  logic grant;
  logic record_valid;
  logic [REGION_PIXELS-1:0][PHASE_W-1:0] record_phase;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] record_tot;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] record_fine;
  logic match;
  logic overflow;
  logic [HITOR_LINES-1:0] hitor;
  logic cfg_din;
  logic cfg_dout;

  always #HALF_PERIOD clk = ~clk;

  sgr_region #(
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .MAX_LATENCY (MAX_LATENCY),
      .FINE_W      (FINE_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctrl        (ctrl),
      .i_disc        (disc),
      .i_tdc_hit     (tdc_hit),
      .i_tdc_code    (tdc_code),
      .o_inject      (inject),
      .i_read_slot   (read_slot),
      .o_req         (req),
      .i_grant       (grant),
      .o_record_valid(record_valid),
      .o_record_phase(record_phase),
      .o_record_tot  (record_tot),
      .o_record_fine (record_fine),
      .o_match       (match),
      .o_overflow    (overflow),
      .o_hitor       (hitor),
      .i_cfg_din     (cfg_din),
      .o_cfg_dout    (cfg_dout)
  );

  // Knobs, set by the scenario
  int unsigned seed = 1;
  int latency = 32;
  int trig_delay = 3;
  int scale = 1;
  int hit_permille = 0;
  int trig_percent = 0;
  int inject_permille = 0;
  int late_permille = 0;
  int block_permille = 0;
  bit reader_hold = 1'b0;
  bit grant_before_marker = 1'b0;
  int reset_request = 0;
  int reset_marker_offset = -1;
  longint forced_trigger = -1;
  hitmap_t quiet = '0;
  longint quiet_until = 0;
  int clear_request = 0;
  string directed_run = "";
  bit finished = 1'b0;

  // Periphery state
  longint cyc = 0;
  longint marker_start = -1;
  longint crossing = -1;
  longint last_trig_due = 0;
  longint end_cycle[REGION_PIXELS];
  // A pulse converts at its leading edge unless convert is 0, and a code
  // below 0 is drawn at random
  typedef struct {
    int pixel;
    longint at;
    int len;
    bit convert;
    int code;
  } pulse_t;
  pulse_t pulses[$];
  typedef struct {
    int pixel;
    longint at;
    int code;
  } conversion_t;
  conversion_t conversions[$];
  hitmap_t disc_d1 = '0;
  hitmap_t disc_d2 = '0;
  hitmap_t tdc_hit_d1 = '0;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] tdc_code_d1 = '0;
  int clear_left = 0;
  bit clear_was_high = 1'b0;
  bit clear_ended = 1'b0;
  int first_after_reset = 0;
  longint bcast_crossing = 0;

  typedef struct {
    longint crossing;
    longint due;
  } trig_t;
  trig_t  trig_q  [$];
  longint expire_q[$];

  typedef enum int {
    CFG_SHIFT,
    CFG_LOAD,
    CFG_CAPTURE
  } cfg_kind_e;
  typedef struct {
    cfg_kind_e kind;
    bit din;
  } cfg_op_t;
  cfg_op_t cfg_q[$];
  longint cfg_next = 0;

  // Reader, one entry per trigger item in slot order
  typedef struct {
    int slot;
    longint crossing;
    bit known;
    bit matched;
  } read_t;
  read_t rq[$];
  int next_slot = 0;
  longint slot_since = 0;
  longint last_grant = -10;
  longint block_until = 0;

  // Model state
  typedef enum int {
    REC_PENDING,
    REC_UNMATCHED,
    REC_MATCHED
  } rec_state_e;
  typedef struct {
    bit [REGION_PIXELS-1:0] hitmap;
    int phase[REGION_PIXELS];
    int tot[REGION_PIXELS];
    int code[REGION_PIXELS];
    rec_state_e state;
    int slot;
  } model_rec_t;
  model_rec_t recs[longint];
  longint mlist[$];
  bit m_running = 1'b0;
  longint m_crossing = -1;
  int m_phase = 0;
  bit m_fired[REGION_PIXELS];
  bit m_tracking[REGION_PIXELS];
  bit m_waiting[REGION_PIXELS];
  int m_tot[REGION_PIXELS];
  longint m_pulse_crossing[REGION_PIXELS];
  int m_pulse_phase[REGION_PIXELS];
  bit [PIXCFG_REGION_BITS-1:0] m_chain = '0;
  bit [PIXCFG_REGION_BITS-1:0] m_active = '0;

  // Expected outputs
  bit exp_match = 1'b0;
  bit exp_record_valid = 1'b0;
  model_rec_t exp_record;
  longint exp_record_crossing;
  bit read_record_valid = 1'b0;
  model_rec_t read_record;
  longint read_record_crossing;
  hitmap_t exp_inject = '0;
  bit exp_dout = 1'b0;
  bit exp_overflow[longint];
  bit [HITOR_LINES-1:0] exp_hitor[longint];

  // Request history, indexed by cycle modulo 4
  bit hist_slot_matched[4];
  int hist_read_slot[4];
  bit hist_grant[4];
  bit hist_clear[4];
  bit hist_rst_n[4];

  // Statistics
  int n_records = 0;
  int n_overflows = 0;
  int n_matches = 0;
  int n_expired = 0;
  int n_hitor = 0;
  int n_injects = 0;
  int n_saturated = 0;
  int n_req_checks = 0;
  int n_second_conversions = 0;
  int n_codes = 0;
  int n_blind_hits = 0;
  int n_silent_pulses = 0;
  int n_masked_conversions = 0;
  int n_ended_by_hit = 0;
  int n_last_phase_pointers = 0;
  int n_late_pulses = 0;
  int n_late_on_marker = 0;

  // Directed expectations, worked out by hand from the hit rules
  typedef struct {
    string name;
    longint crossing;
    int pixel;
    bit fired;
    int phase;
    int tot;
    int code;
    bit checked;
  } expect_t;
  expect_t expects[$];

  // Records that a directed run must read, by crossing, with a pixel that
  // each must hold
  int must_read[longint];

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic string config_text();
    return $sformatf(
        "depth=%0d max_latency=%0d latency=%0d seed=%0d cycle=%0d",
        BUFFER_DEPTH,
        MAX_LATENCY,
        latency,
        seed,
        cyc
    );
  endfunction

  task automatic fail(input string what);
    $error("%s: %s", config_text(), what);
    $fatal(1, "FAIL");
  endtask

  function automatic int allocated_count();
    int count = 0;
    foreach (recs[k]) begin
      if (recs[k].state != REC_PENDING) count++;
    end
    return count;
  endfunction

  // Directed expectations of a record that leaves now
  task automatic check_directed(input longint crossing_read);
    foreach (expects[k]) begin
      if (expects[k].checked || expects[k].crossing != crossing_read) continue;
      if ((record_phase[expects[k].pixel] < PHASE_W'(PHASES)) !== expects[k].fired) begin
        fail($sformatf(
             "%s: pixel %0d of crossing %0d fired expected %0b",
             expects[k].name,
             expects[k].pixel,
             crossing_read,
             expects[k].fired
             ));
      end
      if (expects[k].fired && (record_phase[expects[k].pixel] !== PHASE_W'(expects[k].phase) ||
          record_tot[expects[k].pixel] !== TOT_W'(expects[k].tot) ||
          record_fine[expects[k].pixel] !== FINE_W'(expects[k].code))) begin
        fail($sformatf(
             "%s: pixel %0d of crossing %0d expected phase %0d ToT %0d code %0d, seen %0d %0d %0d",
             expects[k].name,
             expects[k].pixel,
             crossing_read,
             expects[k].phase,
             expects[k].tot,
             expects[k].code,
             record_phase[expects[k].pixel],
             record_tot[expects[k].pixel],
             record_fine[expects[k].pixel]
             ));
      end
      expects[k].checked = 1'b1;
    end
  endtask

  // Output checks for the current cycle
  task automatic check_outputs();
    int h1 = int'((cyc - 1) % 4);
    int h2 = int'((cyc - 2) % 4);
    bit exp_overflow_now = exp_overflow.exists(cyc) ? exp_overflow[cyc] : 1'b0;
    bit [HITOR_LINES-1:0] exp_hitor_now = exp_hitor.exists(cyc) ? exp_hitor[cyc] : '0;
    bit want1;
    bit want2;

    exp_overflow.delete(cyc);
    exp_hitor.delete(cyc);

    if (match !== exp_match) fail($sformatf("o_match expected %0b seen %0b", exp_match, match));
    if (overflow !== exp_overflow_now) begin
      fail($sformatf("o_overflow expected %0b seen %0b", exp_overflow_now, overflow));
    end
    if (hitor !== exp_hitor_now) begin
      fail($sformatf("o_hitor expected %b seen %b", exp_hitor_now, hitor));
    end
    if (inject !== exp_inject) fail($sformatf("o_inject expected %h seen %h", exp_inject, inject));
    if (cfg_dout !== exp_dout)
      fail($sformatf("o_cfg_dout expected %0b seen %0b", exp_dout, cfg_dout));
    if (record_valid !== exp_record_valid) begin
      fail($sformatf("o_record_valid expected %0b seen %0b", exp_record_valid, record_valid));
    end
    // A pixel without a hit has a phase code from PHASES up, and any ToT and
    // fine code
    if (exp_record_valid) begin
      check_directed(exp_record_crossing);
      if (must_read.exists(exp_record_crossing)) begin
        if (exp_record.hitmap[must_read[exp_record_crossing]])
          must_read.delete(exp_record_crossing);
      end
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if ((record_phase[p] < PHASE_W'(PHASES)) !== exp_record.hitmap[p]) begin
          fail($sformatf(
               "record of crossing %0d pixel %0d hit expected %0b, phase code %0d",
               exp_record_crossing,
               p,
               exp_record.hitmap[p],
               record_phase[p]
               ));
        end
        if (!exp_record.hitmap[p]) continue;
        if (record_fine[p] !== FINE_W'(exp_record.code[p])) begin
          fail($sformatf(
               "record of crossing %0d pixel %0d code expected %0d seen %0d",
               exp_record_crossing,
               p,
               exp_record.code[p],
               record_fine[p]
               ));
        end
        n_codes++;
        if (record_phase[p] !== PHASE_W'(exp_record.phase[p])) begin
          fail($sformatf(
               "record of crossing %0d pixel %0d phase expected %0d seen %0d",
               exp_record_crossing,
               p,
               exp_record.phase[p],
               record_phase[p]
               ));
        end
        if (record_tot[p] !== TOT_W'(exp_record.tot[p])) begin
          fail($sformatf(
               "record of crossing %0d pixel %0d ToT expected %0d seen %0d",
               exp_record_crossing,
               p,
               exp_record.tot[p],
               record_tot[p]
               ));
        end
      end
      n_records++;
    end
    if (overflow === 1'b1) n_overflows++;
    if (hitor !== '0) n_hitor++;
    if (inject !== '0) n_injects++;

    // Request: exact when its inputs were steady for two cycles, never spurious
    if (cyc >= 3 && rst_n) begin
      want1 = hist_slot_matched[h1];
      want2 = hist_slot_matched[h2];
      if (hist_rst_n[h1] && hist_rst_n[h2] && !hist_grant[h1] && !hist_grant[h2] &&
          !hist_clear[h1] && !hist_clear[h2] && want1 == want2 &&
          hist_read_slot[h1] == hist_read_slot[h2]) begin
        n_req_checks++;
        if (req !== want1)
          fail($sformatf(
               "o_req expected %0b seen %0b for read slot %0d", want1, req, hist_read_slot[h1]));
      end else if (req === 1'b1 && !want1 && !want2) begin
        fail($sformatf("o_req raised with no matched record of read slot %0d", hist_read_slot[h1]));
      end
    end
  endtask

  // Stimulus for the current cycle
  // A cluster of one to four pixels, sometimes with a second short pulse on
  // one of them in the same crossing. A few pulses make no conversion, and
  // a few conversions come without a leading edge, in the pulse or outside.
  task automatic schedule_cluster();
    int pixels = urange(1, 4);
    int base = urange(0, REGION_PIXELS - 1);
    bit same_start = ($urandom % 2) == 0;
    int start = urange(1, 9);
    for (int k = 0; k < pixels; k++) begin
      int kind = urange(0, 99);
      int len;
      pulse_t pulse;
      if (kind < 25) len = urange(1, 10);
      else if (kind < 85) len = urange(9, 140);
      else if (kind < 95) len = urange(130, 200);
      else len = urange(300, 1200);
      pulse.pixel = (base + urange(0, 5)) % REGION_PIXELS;
      if (cyc < quiet_until && quiet[pulse.pixel]) continue;
      pulse.at = cyc + longint'(same_start ? start : urange(1, 9));
      pulse.len = len;
      pulse.convert = urange(0, 99) >= 4;
      pulse.code = -1;
      pulses.push_back(pulse);
      if (len <= 3 && urange(0, 1) == 0) begin
        pulse.at  = pulse.at + longint'(len + urange(1, 4));
        pulse.len = urange(1, 30);
        pulses.push_back(pulse);
      end
      if (urange(0, 99) < 8) begin
        conversions.push_back('{pixel: pulse.pixel, at: pulse.at + longint'(urange(-3, 60)),
                              code: -1});
      end
    end
  endtask

  function automatic logic [FINE_W-1:0] random_code();
    return FINE_W'($urandom);
  endfunction

  // Every crossing that a directed case needs is triggered
  function automatic bit trigger_wanted(input longint target);
    return urange(0, 99) < trig_percent || target == forced_trigger;
  endfunction

  // A random pixel outside the quiet set of a directed case
  function automatic int free_pixel();
    int p = urange(0, REGION_PIXELS - 1);
    while (cyc < quiet_until && quiet[p]) p = urange(0, REGION_PIXELS - 1);
    return p;
  endfunction

  task automatic drive_inputs();
    ctrl = '0;
    ctrl.bcast.kind = BCAST_IDLE;
    grant = 1'b0;
    cfg_din = 1'b0;

    // Reset
    if (reset_request > 0) begin
      rst_n = 1'b0;
      reset_request--;
      marker_start = cyc + 1 +
          longint'(reset_marker_offset < 0 ? urange(0, 4) : reset_marker_offset);
      crossing = -1;
      trig_q.delete();
      expire_q.delete();
      rq.delete();
      next_slot = 0;
      clear_left = 0;
      last_trig_due = 0;
      first_after_reset = 1;
    end else begin
      rst_n = 1'b1;
    end

    // Clear
    if (rst_n && clear_request > 0) begin
      clear_left = clear_request;
      clear_request = 0;
    end
    if (clear_left > 0) begin
      ctrl.clear = 1'b1;
      clear_left--;
    end
    clear_ended = clear_was_high && !ctrl.clear;
    clear_was_high = ctrl.clear;

    // Crossing marker, expiry and trigger decisions
    if (rst_n && marker_start >= 0 && cyc >= marker_start && (cyc - marker_start) % CYCLES_PER_CROSSING == 0) begin
      crossing = (cyc - marker_start) / CYCLES_PER_CROSSING;
      ctrl.bx_start = 1'b1;
      if (crossing - latency - EXPIRY_DELAY >= 0) begin
        expire_q.push_back(crossing - latency - EXPIRY_DELAY);
      end
      if (crossing - latency >= 0 && trigger_wanted(crossing - latency)) begin
        trig_t item;
        item.crossing = crossing - latency;
        item.due = cyc + trig_delay * CYCLES_PER_CROSSING + longint'(urange(1, 8));
        if (item.due <= last_trig_due) item.due = last_trig_due + 1;
        last_trig_due = item.due;
        trig_q.push_back(item);
      end
      if (urange(0, 999) < hit_permille) schedule_cluster();
    end
    ctrl.stamp = stamp_t'(crossing < 0 ? 0 : crossing);

    // Reader
    if (rst_n && !ctrl.clear && !clear_ended && rq.size() > 0 && !reader_hold &&
        cyc >= block_until) begin
      if (urange(0, 999) < block_permille) begin
        block_until = cyc + urange(1, 300);
      end else if (int'(read_slot) != rq[0].slot) begin
        read_slot  = slot_t'(rq[0].slot);
        slot_since = cyc;
      end else if (rq[0].known && !rq[0].matched) begin
        if (cyc - slot_since >= 3) void'(rq.pop_front());
      end else if (rq[0].known) begin
        bit marker_next = (cyc + 1 - marker_start) % CYCLES_PER_CROSSING == 0;
        if (cyc - slot_since >= 2 && cyc - last_grant >= 2 && req === 1'b1 &&
            (marker_next || !grant_before_marker)) begin
          grant = 1'b1;
          last_grant = cyc;
          void'(rq.pop_front());
        end else if (req !== 1'b1 && cyc - slot_since > REQ_TIMEOUT &&
                     cyc - last_grant > REQ_TIMEOUT) begin
          fail($sformatf(
               "no request for matched record of crossing %0d in slot %0d",
               rq[0].crossing,
               rq[0].slot
               ));
        end
      end
    end

    // Broadcast bus, triggers first. The slot of a record granted in this
    // cycle is still taken, so it is not given out again before the next.
    if (rst_n) begin
      if (first_after_reset == 1 || clear_ended) begin
        // Trigger item in the first cycle after reset or clear, for a crossing that has no data
        ctrl.bcast.kind  = BCAST_TRIGGER;
        ctrl.bcast.stamp = stamp_t'(crossing - 3);
        ctrl.bcast.slot  = slot_t'(next_slot % SLOT_COUNT);
        bcast_crossing   = crossing - 3;
        if (rq.size() + int'(grant) < SLOT_COUNT) begin
          rq.push_back('{slot: next_slot % SLOT_COUNT, crossing: crossing - 3, known: 0,
                       matched: 0});
          next_slot++;
        end else begin
          ctrl.bcast.kind = BCAST_IDLE;
        end
      end else if (trig_q.size() > 0 && trig_q[0].due <= cyc) begin
        trig_t item = trig_q.pop_front();
        if (rq.size() + int'(grant) < SLOT_COUNT) begin
          ctrl.bcast.kind  = BCAST_TRIGGER;
          ctrl.bcast.stamp = stamp_t'(item.crossing);
          ctrl.bcast.slot  = slot_t'(next_slot % SLOT_COUNT);
          bcast_crossing   = item.crossing;
          rq.push_back('{slot: next_slot % SLOT_COUNT, crossing: item.crossing, known: 0,
                       matched: 0});
          next_slot++;
        end
      end else if (expire_q.size() > 0 && urange(0, 3) == 0) begin
        ctrl.bcast.kind  = BCAST_EXPIRE;
        ctrl.bcast.stamp = stamp_t'(expire_q[0]);
        bcast_crossing   = expire_q.pop_front();
      end
    end
    if (first_after_reset > 0 && first_after_reset < 3 && rst_n) first_after_reset++;

    // Pixel configuration
    if (rst_n && cfg_q.size() > 0 && cyc >= cfg_next) begin
      cfg_op_t op = cfg_q.pop_front();
      case (op.kind)
        CFG_SHIFT: begin
          ctrl.cfg_shift = 1'b1;
          cfg_din = op.din;
        end
        CFG_LOAD: ctrl.cfg_load = 1'b1;
        default:  ctrl.cfg_capture = 1'b1;
      endcase
      cfg_next = cyc + urange(1, 4);
    end

    // Injection
    if (rst_n && urange(0, 999) < inject_permille) ctrl.inject = 1'b1;

    // Directed edges: one in the first cycle after reset, one at phase 1 of
    // crossing 0, and one that the region sees in the first cycle after clear
    if (rst_n && (first_after_reset == 2 || cyc == marker_start - 1 || clear_left == 1)) begin
      pulses.push_back('{pixel: free_pixel(), at: cyc, len: urange(20, 60), convert: 1'b1,
                       code: -1});
    end

    // Conversions dated to the first cycle of the first crossing, which
    // counts, and to the cycle before it, which does not
    if (rst_n && (cyc == marker_start - 2 || cyc == marker_start - 3)) begin
      pulses.push_back('{pixel: free_pixel(), at: cyc, len: urange(1, 30), convert: 1'b1,
                       code: -1});
    end

    // Discriminators at the port, overlapping pulses merged. The TDC model
    // converts one cycle after the first high cycle of each pulse of the
    // merged waveform, or in that cycle for an edge in the synchronizer's
    // setup window.
    for (int k = pulses.size() - 1; k >= 0; k--) begin
      if (pulses[k].at <= cyc) begin
        int p = pulses[k].pixel;
        if (end_cycle[p] < cyc) begin
          if (pulses[k].convert) begin
            longint lag = urange(0, 999) < late_permille ? 0 : 1;
            conversions.push_back('{pixel: p, at: cyc + lag, code: pulses[k].code});
          end else begin
            n_silent_pulses++;
          end
        end
        if (end_cycle[p] < cyc + longint'(pulses[k].len))
          end_cycle[p] = cyc + longint'(pulses[k].len);
        pulses.delete(k);
      end
    end
    for (int p = 0; p < REGION_PIXELS; p++) disc[p] = (cyc < end_cycle[p]);

    // Conversions and codes. Between conversions the code lines carry noise,
    // since only the code of the conversion cycle counts.
    tdc_hit = '0;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      if (urange(0, 1) == 0) tdc_code[p] = random_code();
    end
    for (int k = conversions.size() - 1; k >= 0; k--) begin
      if (conversions[k].at <= cyc) begin
        int p = conversions[k].pixel;
        tdc_hit[p]  = 1'b1;
        tdc_code[p] = conversions[k].code < 0 ? random_code() : FINE_W'(conversions[k].code);
        conversions.delete(k);
      end
    end
  endtask

  // Model of the region contract for the current cycle
  // The model works on port cycle e = cyc - 2: the discriminator of e, the
  // marker that makes e phase 0, and the conversion of e + 1 with its code.
  task automatic model_step();
    int h = int'(cyc % 4);
    hitmap_t sample = disc_d2;
    hitmap_t conversion = tdc_hit_d1;
    bit marker = ctrl.bx_start;
    hitmap_t mask = m_active[REGION_PIXELS-1:0];
    hitmap_t inject_enable = m_active[2*REGION_PIXELS-1:REGION_PIXELS];
    logic [HITOR_GROUP_W-1:0] group = m_active[PIXCFG_REGION_BITS-1:2*REGION_PIXELS];
    bit next_match = 1'b0;
    bit next_record_valid = 1'b0;

    // State seen by the request register in this cycle
    // A matched record of the read slot requests, oldest or not
    hist_slot_matched[h] = 1'b0;
    foreach (mlist[k]) begin
      if (recs[mlist[k]].slot == int'(read_slot)) hist_slot_matched[h] = 1'b1;
    end
    hist_read_slot[h] = int'(read_slot);
    hist_grant[h] = grant;
    hist_clear[h] = ctrl.clear;
    hist_rst_n[h] = rst_n;

    if (!rst_n) begin
      recs.delete();
      mlist.delete();
      m_running = 1'b0;
      m_crossing = -1;
      m_phase = 0;
      for (int p = 0; p < REGION_PIXELS; p++) begin
        m_fired[p] = 1'b0;
        m_tracking[p] = 1'b0;
        m_waiting[p] = 1'b0;
      end
      m_chain = '0;
      m_active = '0;
      exp_match = 1'b0;
      exp_record_valid = 1'b0;
      read_record_valid = 1'b0;
      exp_inject = '0;
      exp_dout = 1'b0;
      foreach (exp_overflow[k]) if (k > cyc) exp_overflow[k] = 1'b0;
      foreach (exp_hitor[k]) if (k > cyc) exp_hitor[k] = '0;
      // Both inputs are ignored in reset, so the discriminator of a reset
      // cycle reads low and its conversion is lost
      disc_d2 = '0;
      disc_d1 = '0;
      tdc_hit_d1 = '0;
      tdc_code_d1 = tdc_code;
      return;
    end

    // Crossing end: one record of every edge of the crossing
    if (marker) begin
      if (!ctrl.clear && recs.exists(m_crossing) && recs[m_crossing].state == REC_PENDING) begin
        exp_hitor[cyc+1] = HITOR_LINES'(1) << group;
        if (allocated_count() < int'(BUFFER_DEPTH)) begin
          recs[m_crossing].state = REC_UNMATCHED;
        end else begin
          recs.delete(m_crossing);
          exp_overflow[cyc+1] = 1'b1;
        end
      end
      m_crossing = crossing;
      m_phase = 0;
      for (int p = 0; p < REGION_PIXELS; p++) m_fired[p] = 1'b0;
    end else if (m_phase < int'(PHASES) - 1) begin
      m_phase++;
    end

    // Clear forgets everything
    if (ctrl.clear) begin
      recs.delete();
      mlist.delete();
      for (int p = 0; p < REGION_PIXELS; p++) m_fired[p] = 1'b0;
      foreach (rq[k]) begin
        rq[k].known   = 1'b1;
        rq[k].matched = 1'b0;
      end
    end

    // Hits, one per pixel and crossing, from the first marker on. A hit
    // ends the count of the pixel's previous hit. Its own count starts with a
    // pulse that is high in its cycle, or else with one that starts in the
    // next cycle, unless a new hit of the pixel comes in that cycle.
    for (int p = 0; p < REGION_PIXELS; p++) begin
      bit hit = 1'b0;
      if ((m_running || marker) && !ctrl.clear && conversion[p]) begin
        if (mask[p]) n_masked_conversions++;
        else if (m_fired[p]) n_second_conversions++;
        else hit = 1'b1;
      end
      if (m_waiting[p]) begin
        m_waiting[p] = 1'b0;
        if (!hit && sample[p]) begin
          m_tracking[p] = 1'b1;
          n_late_pulses++;
          if (marker) n_late_on_marker++;
        end
      end
      if (m_tracking[p]) begin
        if (hit) begin
          m_tracking[p] = 1'b0;
          n_ended_by_hit++;
        end else if (!sample[p]) begin
          m_tracking[p] = 1'b0;
        end else if (marker) begin
          if (m_pulse_crossing[p] != m_crossing && m_pulse_phase[p] == int'(PHASES) - 1) begin
            n_last_phase_pointers++;
          end
          m_tot[p]++;
          if (m_tot[p] == TOT_MAX) begin
            m_tracking[p] = 1'b0;
            n_saturated++;
          end
          if (recs.exists(m_pulse_crossing[p])) recs[m_pulse_crossing[p]].tot[p] = m_tot[p];
        end
      end
      if (hit) begin
        m_fired[p] = 1'b1;
        m_tracking[p] = sample[p];
        m_waiting[p] = !sample[p];
        m_tot[p] = (marker && sample[p]) ? 1 : 0;
        m_pulse_crossing[p] = m_crossing;
        m_pulse_phase[p] = m_phase;
        if (!sample[p]) n_blind_hits++;
        if (!recs.exists(m_crossing)) begin
          model_rec_t fresh;
          fresh.hitmap = '0;
          for (int q = 0; q < REGION_PIXELS; q++) begin
            fresh.phase[q] = 0;
            fresh.tot[q]   = 0;
            fresh.code[q]  = 0;
          end
          fresh.state = REC_PENDING;
          fresh.slot = -1;
          recs[m_crossing] = fresh;
        end
        recs[m_crossing].hitmap[p] = 1'b1;
        recs[m_crossing].phase[p] = m_phase;
        recs[m_crossing].tot[p] = m_tot[p];
        recs[m_crossing].code[p] = int'(tdc_code_d1[p]);
      end
    end
    if (marker) m_running = 1'b1;

    // Broadcast items
    if (!ctrl.clear && ctrl.bcast.kind == BCAST_TRIGGER) begin
      longint target = bcast_crossing;
      if (recs.exists(target) && recs[target].state == REC_UNMATCHED) begin
        recs[target].state = REC_MATCHED;
        recs[target].slot  = int'(ctrl.bcast.slot);
        mlist.push_back(target);
        next_match = 1'b1;
        n_matches++;
      end
      rq[rq.size()-1].known   = 1'b1;
      rq[rq.size()-1].matched = next_match;
    end else if (ctrl.clear && ctrl.bcast.kind == BCAST_TRIGGER) begin
      rq[rq.size()-1].known   = 1'b1;
      rq[rq.size()-1].matched = 1'b0;
    end
    if (!ctrl.clear && ctrl.bcast.kind == BCAST_EXPIRE) begin
      if (recs.exists(bcast_crossing) && recs[bcast_crossing].state == REC_UNMATCHED) begin
        recs.delete(bcast_crossing);
        n_expired++;
      end
    end

    // Readout
    // A grant's record is read in the next cycle and shows in the one after
    exp_record_valid = read_record_valid;
    exp_record = read_record;
    exp_record_crossing = read_record_crossing;
    if (grant) begin
      if (mlist.size() == 0) fail("grant with no matched record in the model");
      read_record_crossing = mlist.pop_front();
      read_record = recs[read_record_crossing];
      if (read_record.slot != int'(read_slot)) begin
        fail($sformatf(
             "granted slot %0d but the oldest matched record has slot %0d",
             read_slot,
             read_record.slot
             ));
      end
      recs.delete(read_record_crossing);
      next_record_valid = 1'b1;
    end

    // Configuration chain and injection
    exp_inject = ctrl.inject ? inject_enable : '0;
    if (ctrl.cfg_load) m_active = m_chain;
    if (ctrl.cfg_capture) m_chain = m_active;
    else if (ctrl.cfg_shift) m_chain = {m_chain[PIXCFG_REGION_BITS-2:0], cfg_din};
    exp_dout = m_chain[PIXCFG_REGION_BITS-1];

    exp_match = next_match;
    read_record_valid = next_record_valid;
    disc_d2 = disc_d1;
    disc_d1 = disc;
    tdc_hit_d1 = tdc_hit;
    tdc_code_d1 = tdc_code;
  endtask

  function automatic string activity_text();
    return $sformatf(
        {
          "records %0d overflows %0d matches %0d expired %0d hitor %0d injects %0d ",
          "saturated %0d request checks %0d codes %0d second conversions %0d ",
          "blind hits %0d silent pulses %0d masked conversions %0d ended by a hit %0d ",
          "last-phase pointers %0d late pulses %0d late pulses on a marker %0d directed %0d"
        },
        n_records,
        n_overflows,
        n_matches,
        n_expired,
        n_hitor,
        n_injects,
        n_saturated,
        n_req_checks,
        n_codes,
        n_second_conversions,
        n_blind_hits,
        n_silent_pulses,
        n_masked_conversions,
        n_ended_by_hit,
        n_last_phase_pointers,
        n_late_pulses,
        n_late_on_marker,
        expects.size()
    );
  endfunction

  // Scenario helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic program_config(input bit [PIXCFG_REGION_BITS-1:0] value, input bit capture_after);
    for (int b = PIXCFG_REGION_BITS - 1; b >= 0; b--)
      cfg_q.push_back('{kind: CFG_SHIFT, din: value[b]});
    cfg_q.push_back('{kind: CFG_LOAD, din: 1'b0});
    if (capture_after) begin
      cfg_q.push_back('{kind: CFG_CAPTURE, din: 1'b0});
      for (int b = 0; b < PIXCFG_REGION_BITS; b++) begin
        cfg_q.push_back('{kind: CFG_SHIFT, din: 1'($urandom)});
      end
    end
    while (cfg_q.size() > 0) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic bit [PIXCFG_REGION_BITS-1:0] random_config();
    bit [PIXCFG_REGION_BITS-1:0] value;
    hitmap_t mask = '0;
    repeat (urange(0, 3)) mask[urange(0, REGION_PIXELS-1)] = 1'b1;
    value = {2'($urandom), 16'($urandom), mask};
    return value;
  endfunction

  task automatic traffic(input int cycles, input int hits, input int trigs, input int blocks);
    hit_permille = hits;
    trig_percent = trigs;
    block_permille = blocks;
    inject_permille = 5;
    late_permille = 100;
    wait_cycles(cycles);
  endtask

  task automatic drain();
    hit_permille = 0;
    trig_percent = 0;
    block_permille = 0;
    inject_permille = 0;
    late_permille = 0;
    reader_hold = 1'b0;
    wait_cycles((latency + D_EXP + 20) * PHASES + 200);
    while (rq.size() > 0 || trig_q.size() > 0) @(posedge clk);
    wait_cycles(20);
  endtask

  // Directed hit cases
  // Port cycle of a phase of a crossing, as the markers number them
  function automatic longint port_cycle(input longint crossing_at, input int phase);
    return marker_start + crossing_at * CYCLES_PER_CROSSING + longint'(phase) - 2;
  endfunction

  function automatic int other_code(input int code);
    return (code + 1) % (1 << FINE_W);
  endfunction

  task automatic add_pulse(input int pixel, input longint at, input int len, input bit convert,
                           input int code);
    pulses.push_back('{pixel: pixel, at: at, len: len, convert: convert, code: code});
  endtask

  task automatic add_conversion(input int pixel, input longint at, input int code);
    conversions.push_back('{pixel: pixel, at: at, code: code});
  endtask

  // Edge in the synchronizer's setup window: the hit is dated to cycle e and
  // the discriminator is first high in e + 1
  task automatic add_late_pulse(input int pixel, input longint e, input int len, input int code);
    add_conversion(pixel, e + 1, code);
    add_pulse(pixel, e + 1, len, 1'b0, 0);
  endtask

  task automatic expect_hit(input string name, input longint crossing_at, input int pixel,
                            input int phase, input int tot, input int code);
    expects.push_back('{name: name, crossing: crossing_at, pixel: pixel, fired: 1'b1,
                      phase: phase, tot: tot, code: code, checked: 1'b0});
  endtask

  task automatic expect_none(input string name, input longint crossing_at, input int pixel);
    expects.push_back('{name: name, crossing: crossing_at, pixel: pixel, fired: 1'b0, phase: 0,
                      tot: 0, code: 0, checked: 1'b0});
  endtask

  // Each case but the last forms at most two records and is read out before
  // the next one starts, so even four entries never overflow. Pixel 5 is
  // masked.
  task automatic directed_cases();
    localparam bit [PIXCFG_REGION_BITS-1:0] DIRECTED_CONFIG = {2'd1, 16'h0000, 16'h0020};
    hit_permille = 0;
    trig_percent = 100;
    block_permille = 0;
    inject_permille = 0;
    reader_hold = 1'b0;
    program_config(DIRECTED_CONFIG, 1'b0);
    wait_cycles((latency + int'(D_EXP) + 4) * int'(PHASES));
    for (int step = 0; step < 10; step++) begin
      longint x = crossing + 3;
      int a = urange(0, (1 << FINE_W) - 1);
      int b = other_code(a);
      int c = urange(0, (1 << FINE_W) - 1);
      int d = urange(0, (1 << FINE_W) - 1);
      case (step)
        0: begin
          // Hit in the last cycle of a crossing keeps its ToT, a conversion
          // with no pulse has ToT 0, and a pulse with no conversion no hit
          add_pulse(0, port_cycle(x, 8), 30, 1'b1, a);
          expect_hit("last phase", x, 0, 8, 4, a);
          add_conversion(4, port_cycle(x + 2, 3), c);
          expect_hit("conversion without pulse", x + 2, 4, 2, 0, c);
          add_pulse(6, port_cycle(x + 2, 1), 25, 1'b0, d);
          expect_none("pulse without conversion", x + 2, 6);
        end
        1: begin
          // One-cycle pulses and gaps, in one crossing and across a marker
          add_pulse(1, port_cycle(x, 3), 1, 1'b1, a);
          add_pulse(1, port_cycle(x, 5), 1, 1'b1, b);
          expect_hit("one-cycle gap in a crossing", x, 1, 3, 0, a);
          add_pulse(2, port_cycle(x, 7), 1, 1'b1, c);
          add_pulse(2, port_cycle(x + 1, 0), 1, 1'b1, d);
          expect_hit("one-cycle pulse before a marker", x, 2, 7, 0, c);
          expect_hit("one-cycle pulse at a marker", x + 1, 2, 0, 1, d);
          add_conversion(11, port_cycle(x + 1, 1), a);
          expect_hit("conversion without pulse on a marker", x + 1, 11, 0, 0, a);
        end
        2: begin
          // One-cycle pulse in the last cycle, then a gap on the marker
          add_pulse(3, port_cycle(x, 8), 1, 1'b1, a);
          add_pulse(3, port_cycle(x + 1, 1), 20, 1'b1, c);
          expect_hit("one-cycle pulse in the last phase", x, 3, 8, 0, a);
          expect_hit("pulse after a gap on the marker", x + 1, 3, 1, 2, c);
          // A hit two cycles before a pulse starts has ToT 0
          add_conversion(10, port_cycle(x, 3), b);
          add_pulse(10, port_cycle(x, 4), 30, 1'b1, d);
          expect_hit("conversion before a pulse", x, 10, 2, 0, b);
        end
        3: begin
          // A second conversion in the crossing is ignored and leaves the
          // count running, and a masked pixel ignores its conversion
          add_pulse(7, port_cycle(x, 1), 12, 1'b1, a);
          add_conversion(7, port_cycle(x, 6), b);
          expect_hit("second conversion in a crossing", x, 7, 1, 1, a);
          add_pulse(5, port_cycle(x, 3), 10, 1'b1, c);
          expect_none("masked pixel", x, 5);
        end
        4: begin
          // A later hit in the same pulse ends the earlier count
          add_pulse(8, port_cycle(x, 2), 60, 1'b1, a);
          add_conversion(8, port_cycle(x + 2, 5), b);
          expect_hit("count ended by a later hit", x, 8, 2, 2, a);
          expect_hit("later hit in a running pulse", x + 2, 8, 4, 4, b);
        end
        5: begin
          // A later hit on the marker that closes the earlier hit's crossing
          add_pulse(9, port_cycle(x, 4), 40, 1'b1, a);
          add_conversion(9, port_cycle(x + 1, 1), b);
          expect_hit("count ended on the closing marker", x, 9, 4, 0, a);
          expect_hit("later hit on the closing marker", x + 1, 9, 0, 4, b);
        end
        6: begin
          // Pulses first high in the cycle after the hit, lengths 1, 8, 9, 10
          // and 140 at phases 0, 4 and 8. The ToT counts the phase-0 cycles
          // in e + 1 to e + length. At phase 8, e + 1 is the next marker and
          // counts, so 10 cycles there reach two markers. At phase 4 the
          // 140-cycle pulse passes 16 markers and saturates.
          localparam int LATE_LENGTH[5] = '{1, 8, 9, 10, 140};
          localparam int LATE_PHASE[3] = '{0, 4, 8};
          localparam int LATE_TOT[15] = '{0, 0, 1, 1, 15, 0, 1, 1, 1, 15, 1, 1, 1, 2, 15};
          for (int i = 0; i < 3; i++) begin
            for (int j = 0; j < 5; j++) begin
              int pixel = 5 * i + j + (5 * i + j >= 5 ? 1 : 0);
              int code = urange(0, (1 << FINE_W) - 1);
              string name = $sformatf(
                  "late pulse of %0d cycles at phase %0d", LATE_LENGTH[j], LATE_PHASE[i]
              );
              add_late_pulse(pixel, port_cycle(x, LATE_PHASE[i]), LATE_LENGTH[j], code);
              expect_hit(name, x, pixel, LATE_PHASE[i], LATE_TOT[5*i+j], code);
            end
          end
        end
        7: begin
          // Pixel 0: a hit of the next crossing dated to its marker, which
          // is e + 1 of a phase-8 hit, takes the pulse, and the 30 cycles
          // from that marker on reach four markers. Pixel 1: a second
          // conversion of the same crossing in e + 1 makes no hit and leaves
          // the late pulse to the first. Pixels 2 and 3: the example of the
          // specification, a phase-4 hit with its pulse in 95 to 112 when
          // phase 0 is 90, alone and with a later hit dated to 99.
          longint e0 = port_cycle(x, 8);
          longint e1 = port_cycle(x, 3);
          longint e2 = port_cycle(x, 4);
          add_late_pulse(0, e0, 30, a);
          add_conversion(0, e0 + 2, b);
          expect_hit("late pulse taken by the next crossing's hit", x, 0, 8, 0, a);
          expect_hit("next crossing's hit in e + 1", x + 1, 0, 0, 4, b);
          add_late_pulse(1, e1, 12, c);
          add_conversion(1, e1 + 2, d);
          expect_hit("late pulse with a second conversion in e + 1", x, 1, 3, 1, c);
          add_late_pulse(2, e2, 18, d);
          expect_hit("late pulse of the specification's example", x, 2, 4, 2, d);
          add_late_pulse(3, e2, 18, a);
          add_conversion(3, port_cycle(x + 1, 1), c);
          expect_hit("late pulse ended by a hit on the next marker", x, 3, 4, 0, a);
          expect_hit("hit on the marker in a late pulse", x + 1, 3, 0, 2, c);
        end
        8: begin
          // Clear in e + 1 to e + 3 of a phase-2 hit of pixel 0 whose pulse
          // starts in e + 1. The clear drops the hit, and pixel 1 makes the
          // crossing's record after it. Pixel 0 converts again at phase 3 of
          // the next crossing while its pulse is still high, and that hit
          // counts the two markers 6 and 15 cycles after its own cycle.
          longint e0 = port_cycle(x, 2);
          quiet = '0;
          quiet[0] = 1'b1;
          quiet[1] = 1'b1;
          quiet_until = e0 + 100;
          add_late_pulse(0, e0, 30, a);
          add_pulse(1, port_cycle(x, 6), 20, 1'b1, b);
          add_conversion(0, port_cycle(x + 1, 4), c);
          expect_none("hit dropped by a clear in e + 1", x, 0);
          expect_hit("hit after a clear", x, 1, 6, 2, b);
          expect_hit("hit in a late pulse that a clear crossed", x + 1, 0, 3, 2, c);
          // The scenario acts one cycle before the testbench drives, and the
          // region sees port cycle e + 1 two cycles later
          while (cyc < e0 + 2) @(posedge clk);
          clear_request = 3;
        end
        default: begin
          // Grants only in the cycle before a marker, so the record that
          // closes at the marker takes the entry just granted while the
          // granted record is still on its way out. The buffer is empty
          // apart from these records, and the freed entry is the lowest.
          add_pulse(12, port_cycle(x, 2), 3, 1'b1, a);
          expect_hit("record read while its entry is taken again", x, 12, 2, 0, a);
          for (longint y = x + latency - 1; y <= x + latency + trig_delay + 6; y++) begin
            add_pulse(12, port_cycle(y, 4), 3, 1'b1, b);
          end
          grant_before_marker = 1'b1;
        end
      endcase
      wait_cycles((latency + trig_delay + 10) * int'(PHASES));
      grant_before_marker = 1'b0;
    end
  endtask

  // Reset in mid-traffic
  // Pixel a converts in the last cycle of reset and b in the first cycle
  // after it, with its discriminator high since before the reset. Pixel c
  // converts one cycle later, in a pulse that started in reset. The first
  // marker comes offset cycles after reset ends, so with offset 0 the
  // conversion of a would be a hit of phase 0 if it were taken. The hit of b
  // is dated to the last reset cycle, whose discriminator reads low, so its
  // pulse starts in the first cycle after reset and runs 26 cycles from
  // there. It reaches the markers 7, 16 and 25 cycles after reset with
  // offset 0, and only the first two with offset 1.
  task automatic reset_in_traffic(input int offset, input int hits);
    int a = urange(0, REGION_PIXELS - 1);
    int b = (a + urange(1, 5)) % REGION_PIXELS;
    int c = (b + urange(1, 5)) % REGION_PIXELS;
    int length = urange(4, 6);
    int code_a = urange(0, (1 << FINE_W) - 1);
    int code_b = urange(0, (1 << FINE_W) - 1);
    int code_c = urange(0, (1 << FINE_W) - 1);
    longint first;

    // Keep the three pixels free of other traffic until the case is over
    quiet = '0;
    quiet[a] = 1'b1;
    quiet[b] = 1'b1;
    quiet[c] = 1'b1;
    quiet_until = cyc + 100_000;
    for (int k = pulses.size() - 1; k >= 0; k--) if (quiet[pulses[k].pixel]) pulses.delete(k);
    for (int k = conversions.size() - 1; k >= 0; k--) begin
      if (quiet[conversions[k].pixel]) conversions.delete(k);
    end
    hit_permille = hits;
    trig_percent = 60;
    block_permille = 0;
    reader_hold = 1'b0;
    while (end_cycle[a] >= cyc || end_cycle[b] >= cyc || end_cycle[c] >= cyc) @(posedge clk);

    // The scenario acts before the testbench drives the next cycle, so
    // reset covers the next length cycles
    forced_trigger = 0;
    reset_marker_offset = offset;
    reset_request = length;
    first = cyc + longint'(length) + 1;
    quiet_until = first + 40;
    add_pulse(b, first - 4, 30, 1'b0, 0);
    add_conversion(a, first - 1, code_a);
    add_conversion(b, first, code_b);
    add_pulse(c, first - 3, 33, 1'b0, 0);
    add_conversion(c, first + 1, code_c);
    expect_none("conversion in reset", 0, a);
    expect_hit("conversion in the first cycle after reset", 0, b, 1 - offset, offset == 0 ? 3 : 2,
               code_b);
    expect_hit("pulse across the end of reset", 0, c, 2 - offset, 3, code_c);

    wait_cycles((latency + trig_delay + 12) * int'(PHASES) + length);
    foreach (expects[k]) begin
      if (!expects[k].checked) begin
        fail($sformatf("%s: record of crossing 0 after reset not read", expects[k].name));
      end
    end
    forced_trigger = -1;
    reset_marker_offset = -1;
    quiet = '0;
  endtask

  // Clear as the matrix sends it, from the cycle after this call up to the
  // 16th marker after that. The marker in which clear falls starts the first
  // crossing after the clear, so the clear lasts 136 to 144 cycles.
  task automatic matrix_clear();
    int rise_phase = int'((cyc + 1 - marker_start) % CYCLES_PER_CROSSING);
    clear_request = int'(CLEAR_CROSSINGS * PHASES) - rise_phase;
  endtask

  // Clear between two pulses of one pixel, once for every phase at which
  // the clear can rise. Pixel 0 converts at phase 0 of crossing x with a
  // 21-cycle pulse, whose ToT is written after the record of x has closed.
  // The clear rises in x + 4 and falls with the marker of x + 20, where
  // pixel 0 converts at phase 3 with its discriminator low (ToT 0). In
  // x + 22 it converts at phase 0 with a 3-cycle pulse that ends before
  // x + 22 closes. The records of x and x + 20 both find the buffer empty,
  // so a buffer that takes the lowest free entry puts them in the same one,
  // and a ToT pointer left over from x would write the count of the last
  // pulse into the triggered record of x + 20.
  task automatic clear_pointer_run();
    longint ready_at = longint'(latency) + EXPIRY_DELAY + 4;
    reset_request = 4;
    wait_cycles(12);
    quiet = '0;
    quiet[0] = 1'b1;
    quiet_until = WATCHDOG_CYCLES;
    for (int rise_phase = 0; rise_phase < int'(PHASES); rise_phase++) begin
      longint x;
      longint rise;

      // Buffer empty again
      while (crossing < ready_at) @(posedge clk);
      x = crossing + 2;
      add_pulse(0, port_cycle(x, 0), 21, 1'b1, urange(0, (1 << FINE_W) - 1));

      rise = marker_start + (x + 4) * CYCLES_PER_CROSSING + longint'(rise_phase);
      while (cyc < rise - 1) @(posedge clk);
      matrix_clear();

      add_conversion(0, port_cycle(x + 20, 4), urange(0, (1 << FINE_W) - 1));
      add_pulse(0, port_cycle(x + 22, 0), 3, 1'b1, urange(0, (1 << FINE_W) - 1));
      forced_trigger = x + 20;
      must_read[x+20] = 0;
      ready_at = x + 22 + longint'(latency + trig_delay) + EXPIRY_DELAY + 4;
    end
    drain();
    finished = 1'b1;
  endtask

  // Scenario
  // The hit rate keeps the buffer about half full at the run's latency, and
  // the phases get longer with the latency so that enough records are read.
  task automatic scenario();
    int lifetime = latency + int'(D_EXP);
    int base = 4000 * scale * (lifetime > 80 ? lifetime / 80 : 1);
    int hits = 600 * int'(BUFFER_DEPTH) / lifetime;
    if (hits > 350) hits = 350;
    if (hits < 15) hits = 15;

    // Reset, configuration write and read back through capture
    reset_request = 4;
    wait_cycles(12);
    program_config(random_config(), 1'b1);
    program_config(random_config(), 1'b0);

    directed_cases();

    // Random traffic with a reader that stalls now and then
    traffic(base, hits, 60, 4);

    // Region full of matched records while new hits arrive
    reader_hold = 1'b1;
    traffic((int'(BUFFER_DEPTH) + 8) * PHASES * 3 + latency * PHASES, 700, 100, 0);
    wait_cycles(40 * PHASES);
    reader_hold = 1'b0;
    traffic(base / 2, hits, 60, 0);

    // Reading blocked for a long time under normal traffic
    reader_hold = 1'b1;
    traffic(3000, hits, 60, 0);
    reader_hold = 1'b0;
    traffic(base / 2, hits, 60, 2);

    // Clear in mid-traffic, at its full length and then shorter than a ToT,
    // with pulses that started before it and end after it, so their ToT must
    // not reach entries that the clear has freed
    for (int round = 0; round < 3; round++) begin
      int length = round == 0 ? int'(CLEAR_CROSSINGS * PHASES) : urange(20, 60);
      for (int k = 0; k < 4; k++) begin
        pulses.push_back('{pixel: urange(0, REGION_PIXELS - 1), at: cyc + 1,
                         len: urange(60, 140), convert: 1'b1, code: -1});
      end
      wait_cycles(30);
      clear_request = length;
      traffic(length + 2, 1000, 100, 0);
      traffic(int'(BUFFER_DEPTH) * PHASES * 2, 1000, 100, 0);
      traffic(base / 2, hits, 60, 4);
    end
    traffic(base / 2, hits, 60, 4);

    // New configuration under traffic
    fork
      program_config(random_config(), 1'b1);
      traffic(600, hits, 60, 2);
    join

    // Reset in mid-traffic, with the first marker in the first cycle after
    // reset and in the second, then configure again
    reset_in_traffic(0, hits);
    traffic(base / 2, hits, 60, 4);
    reset_in_traffic(1, hits);
    traffic(base / 4, hits, 60, 4);
    program_config(random_config(), 1'b0);
    traffic(base, hits, 60, 4);

    drain();
    finished = 1'b1;
  endtask

  // Main loop
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 32;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    void'($urandom(seed));
    if (!$value$plusargs("trig_delay=%d", trig_delay)) trig_delay = urange(0, 4);
    void'($value$plusargs("scenario=%s", directed_run));
    if (latency < int'(MIN_LATENCY) || latency > int'(MAX_LATENCY)) begin
      $fatal(1, "latency %0d outside %0d to %0d", latency, MIN_LATENCY, MAX_LATENCY);
    end
    for (int p = 0; p < REGION_PIXELS; p++) end_cycle[p] = 0;
    ctrl = '0;
    disc = '0;
    read_slot = '0;
    grant = 1'b0;
    cfg_din = 1'b0;

    fork
      if (directed_run == "") scenario();
      else if (directed_run == "clear_pointer") clear_pointer_run();
      else $fatal(1, "unknown scenario %s", directed_run);
    join_none

    while (!finished) begin
      @(posedge clk);
      #1;
      cyc++;
      check_outputs();
      drive_inputs();
      model_step();
      if (cyc > WATCHDOG_CYCLES) fail("watchdog: scenario did not finish");
    end

    // Nothing may be left behind
    if (allocated_count() != 0) fail($sformatf("%0d records left in the model", allocated_count()));
    if (dut.u_buffer.free_r != '1) fail("buffer entries left allocated after drain");
    foreach (expects[k]) begin
      if (!expects[k].checked) begin
        fail($sformatf(
             "%s: record of crossing %0d was never read out", expects[k].name, expects[k].crossing
             ));
      end
    end
    foreach (must_read[k]) begin
      fail($sformatf("record of crossing %0d with pixel %0d was never read out", k, must_read[k]));
    end
    if (directed_run == "" &&
        (n_records < 20 || n_overflows < 1 || n_matches < 20 || n_expired < 20 || n_hitor < 20 ||
         n_injects < 1 || n_saturated < 1 || n_req_checks < 1000 || n_codes < 40 ||
         n_second_conversions < 1 || n_blind_hits < 1 || n_silent_pulses < 1 ||
         n_masked_conversions < 1 || n_ended_by_hit < 1 || n_last_phase_pointers < 1 ||
         n_late_pulses < 20 || n_late_on_marker < 3)) begin
      fail($sformatf("too little activity: %s", activity_text()));
    end
    $display("%s", activity_text());
    $display("PASS");
    $finish;
  end

endmodule
