// Unit testbench of registers, TMR, counters, the latency handshake and the
// pixel configuration path against a behavioural matrix chain
// verilator lint_off UNUSEDSIGNAL
// The model helpers take whole ints and use only some of their bits.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off CMPCONST
// Register values are handled as ints in the model.
module tb_config #(
    parameter int unsigned REGION_COLS = 8,
    parameter int unsigned REGION_ROWS = 2,
    parameter int unsigned N_LANES = 4,
    parameter int unsigned MAX_LATENCY = 511
);
  import sgr_pkg::*;

  localparam int HALF_PERIOD = 1389;
  localparam longint WATCHDOG_CYCLES = 1_500_000;
  localparam int CHAIN = PIXCFG_REGION_BITS * REGION_ROWS;
  localparam int SETTLE = 24;
  localparam int CMD_GAP = 36;

  logic clk;
  logic rst_n;
  reg_cmd_t reg_cmd;
  logic gpulse_valid;
  logic [4:0] gpulse_targets;
  logic locked_in;
  logic clear_busy;
  logic [8:0] latency;
  logic latency_wr_valid;
  logic [8:0] latency_wr_data;
  logic latency_wr_accept;
  logic latency_wr_reject;
  ctrl_reg_t ctrl;
  logic [15:0] service_ratio;
  inj_conf_t inj_conf;
  logic [15:0] selftrig_table;
  logic cfg_shift;
  logic cfg_recirculate;
  logic cfg_din;
  logic cfg_load;
  logic cfg_capture;
  logic cfg_all;
  logic [COL_W-1:0] cfg_col;
  logic [REGION_COLS-1:0] cfg_dout;
  logic reply_valid;
  reply_t reply;
  logic reply_drop;
  logic [11:0] cnt_in;
  logic summary_valid;
  matrix_summary_t summary;
  logic [N_COUNTERS-1:0][COUNTER_W-1:0] counters;

  sgr_config #(
      .REGION_COLS(REGION_COLS),
      .REGION_ROWS(REGION_ROWS),
      .N_LANES    (N_LANES),
      .MAX_LATENCY(MAX_LATENCY)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_reg_cmd           (reg_cmd),
      .i_gpulse_valid      (gpulse_valid),
      .i_gpulse_targets    (gpulse_targets),
      .i_locked            (locked_in),
      .i_clear_busy        (clear_busy),
      .o_latency           (latency),
      .o_latency_wr_valid  (latency_wr_valid),
      .o_latency_wr_data   (latency_wr_data),
      .i_latency_wr_accept (latency_wr_accept),
      .i_latency_wr_reject (latency_wr_reject),
      .o_ctrl              (ctrl),
      .o_service_ratio     (service_ratio),
      .o_inj_conf          (inj_conf),
      .o_selftrig_table    (selftrig_table),
      .o_cfg_shift         (cfg_shift),
      .o_cfg_recirculate   (cfg_recirculate),
      .o_cfg_din           (cfg_din),
      .o_cfg_load          (cfg_load),
      .o_cfg_capture       (cfg_capture),
      .o_cfg_all           (cfg_all),
      .o_cfg_col           (cfg_col),
      .i_cfg_dout          (cfg_dout),
      .o_reply_valid       (reply_valid),
      .o_reply             (reply),
      .i_reply_drop        (reply_drop),
      .i_cnt_cmd_error     (cnt_in[0]),
      .i_cnt_lock_loss     (cnt_in[1]),
      .i_cnt_strobe_error  (cnt_in[2]),
      .i_cnt_trigger       (cnt_in[3]),
      .i_cnt_dropped       (cnt_in[4]),
      .i_cnt_lost          (cnt_in[5]),
      .i_cnt_incomplete    (cnt_in[6]),
      .i_cnt_truncated     (cnt_in[7]),
      .i_cnt_internal_error(cnt_in[8]),
      .i_cnt_cluster_error (cnt_in[9]),
      .i_summary_valid     (summary_valid),
      .i_summary           (summary),
      .o_counters          (counters)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  int unsigned seed;
  longint cyc;
  int errors = 0;

  function automatic void fail(input string what);
    errors++;
    $error("config cols=%0d lanes=%0d maxlat=%0d seed=%0d cycle=%0d: %s", REGION_COLS, N_LANES,
           MAX_LATENCY, seed, cyc, what);
  endfunction

  // Register model
  int m_reg[32];
  bit m_sticky;
  longint m_cnt[N_COUNTERS];
  int pending_cmd_errors;
  int pending_tmr;
  int pending_rejects;

  // Counter inputs mapped to counter indices. Both internal-error inputs
  // add to one counter.
  int cnt_index[12] = '{
      CNT_CMD_ERRORS,
      CNT_LOCK_LOSSES,
      CNT_STROBE_ERRORS,
      CNT_TRIGGERS,
      CNT_DROPPED,
      CNT_LOST,
      CNT_INCOMPLETE,
      CNT_TRUNCATED,
      CNT_INTERNAL_ERRORS,
      CNT_INTERNAL_ERRORS,
      CNT_REPLY_DROPS,
      CNT_LOST_RECORDS
  };

  function automatic int latency_reset();
    return (MAX_LATENCY < 400) ? MAX_LATENCY : 400;
  endfunction

  function automatic void model_reset();
    foreach (m_reg[i]) m_reg[i] = 0;
    m_reg[REG_CHIP_ID] = 16'h5347;
    m_reg[REG_LATENCY] = latency_reset();
    m_reg[REG_CTRL] = N_LANES - 1;
    m_reg[REG_SERVICE_RATIO] = 64;
    m_reg[REG_INJ_CONF] = 16'h0010;
    m_sticky = 0;
    foreach (m_cnt[i]) m_cnt[i] = 0;
    pending_cmd_errors = 0;
    pending_tmr = 0;
    pending_rejects = 0;
  endfunction

  function automatic bit defined(input int addr);
    return addr <= 8 || (addr >= 16 && addr <= 28);
  endfunction

  function automatic int write_mask(input int addr);
    case (addr)
      REG_LATENCY: return 16'h01FF;
      REG_CTRL: return 16'h007F;
      REG_SERVICE_RATIO, REG_SELFTRIG: return 16'hFFFF;
      REG_INJ_CONF: return 16'hF0FF;
      REG_PIXCFG_CTRL: return 16'h00FF;
      default: return 0;
    endcase
  endfunction

  // Matrix chain model driven by the DUT pins, and the expected chains
  bit chain[REGION_COLS][CHAIN];
  bit active[REGION_COLS][CHAIN];
  bit exp_chain[REGION_COLS][CHAIN];
  bit exp_active[REGION_COLS][CHAIN];
  longint pix_start;
  typedef struct {
    longint at;
    bit shift;
    bit capture;
    bit load;
    bit recirc;
    bit din;
    bit all;
    int col;
  } mat_op_t;
  mat_op_t mat_q[$];
  longint last_change = -1000;
  longint last_shift = -1000;
  int shifts_seen = 0;
  bit pix_busy_model = 0;

  function automatic void chain_shift(input int col, input bit in_bit);
    for (int i = CHAIN - 1; i > 0; i--) chain[col][i] = chain[col][i-1];
    chain[col][0] = in_bit;
  endfunction

  function automatic void exp_shift(input int col, input bit in_bit);
    for (int i = CHAIN - 1; i > 0; i--) exp_chain[col][i] = exp_chain[col][i-1];
    exp_chain[col][0] = in_bit;
  endfunction

  // Matrix ops reach the regions FANOUT_DELAY cycles after the matrix input
  task automatic matrix_cycle();
    logic [REGION_COLS-1:0] dout_next;
    if (cfg_shift || cfg_capture || cfg_load)
      mat_q.push_back('{cyc + FANOUT_DELAY, cfg_shift, cfg_capture, cfg_load, cfg_recirculate,
                      cfg_din, cfg_all, int'(cfg_col)});
    if (cfg_shift) begin
      if (cyc - last_shift < PIXCFG_READ_PERIOD)
        fail($sformatf("shifts %0d cycles apart", cyc - last_shift));
      last_shift = cyc;
      shifts_seen++;
    end
    if (cfg_shift || cfg_capture) last_change = cyc;
    while (mat_q.size() != 0 && mat_q[0].at <= cyc) begin
      mat_op_t op;
      op = mat_q.pop_front();
      for (int x = 0; x < REGION_COLS; x++) begin
        if (op.shift && (op.all || op.col == x))
          chain_shift(x, op.recirc ? chain[x][CHAIN-1] : op.din);
        if (op.capture) chain[x] = active[x];
        if (op.load) active[x] = chain[x];
      end
    end
    // The top bits are unknown until SETTLE cycles after a change
    for (int x = 0; x < REGION_COLS; x++)
      dout_next[x] = (cyc - last_change < SETTLE) ? 1'($urandom) : chain[x][CHAIN-1];
    cfg_dout <= dout_next;
  endtask

  // TTC side of the latency handshake
  bit ttc_accept = 1;
  int ttc_delay = 1;
  int ttc_count = -1;
  bit ttc_pending_accept;
  int lat_valid_seen = 0;
  task automatic ttc_cycle();
    latency_wr_accept <= 1'b0;
    latency_wr_reject <= 1'b0;
    if (latency_wr_valid) begin
      lat_valid_seen++;
      ttc_count = ttc_delay;
      ttc_pending_accept = ttc_accept && int'(latency_wr_data) >= MIN_LATENCY &&
          int'(latency_wr_data) <= MAX_LATENCY;
    end
    if (ttc_count == 0) begin
      if (ttc_pending_accept) begin
        latency_wr_accept <= 1'b1;
        m_reg[REG_LATENCY] = int'(latency_wr_data);
      end else begin
        latency_wr_reject <= 1'b1;
        m_sticky = 1;
        pending_rejects++;
      end
    end
    if (ttc_count >= 0) ttc_count--;
  endtask

  // Replies seen
  reply_t replies[$];
  int reply_count = 0;

  // Counter inputs for this cycle and the exact check of the directly
  // driven counters
  bit random_counts = 0;
  bit dense = 0;
  bit clear_now;
  bit [11:0] forced_pulses = '0;
  task automatic counter_cycle();
    int inc[N_COUNTERS];
    for (int i = 0; i < N_COUNTERS; i++) begin
      if (i != CNT_CMD_ERRORS && i != CNT_TMR_CORRECTIONS && i != CNT_LATENCY_REJECTS &&
          counters[i] !== COUNTER_W'(m_cnt[i] > 65535 ? 65535 : m_cnt[i]))
        fail($sformatf("counter %0d exp %0d seen %0d", i, m_cnt[i], counters[i]));
    end
    foreach (inc[i]) inc[i] = 0;
    cnt_in <= '0;
    reply_drop <= 1'b0;
    summary_valid <= 1'b0;
    summary <= '0;
    if (random_counts || forced_pulses != '0) begin
      bit [11:0] pulses;
      int ovf;
      pulses = '0;
      if (random_counts)
        pulses = dense ? 12'($urandom) | 12'($urandom) : 12'($urandom) & 12'($urandom);
      pulses |= forced_pulses;
      forced_pulses = '0;
      cnt_in <= {2'b0, pulses[9:0]};
      reply_drop <= pulses[10];
      for (int k = 0; k < 11; k++) if (pulses[k]) inc[cnt_index[k]]++;
      if (pulses[11]) begin
        ovf = ($urandom_range(3) == 0) ? int'($urandom_range(8191)) : int'($urandom_range(3));
        summary_valid <= 1'b1;
        summary.overflows <= 13'(ovf);
        summary.hitor <= 4'($urandom);
        summary.stamp <= stamp_t'($urandom);
        inc[CNT_LOST_RECORDS] += ovf;
      end
    end
    if (clear_now) begin
      foreach (m_cnt[i]) m_cnt[i] = 0;
      pending_cmd_errors = 0;
      pending_tmr = 0;
      pending_rejects = 0;
    end else begin
      foreach (m_cnt[i]) begin
        m_cnt[i] += inc[i];
        if (m_cnt[i] > 65535) m_cnt[i] = 65535;
      end
    end
  endtask

  // Fold the internally counted events into the model at quiet points
  function automatic void fold_internal();
    m_cnt[CNT_CMD_ERRORS] += pending_cmd_errors;
    m_cnt[CNT_TMR_CORRECTIONS] += pending_tmr;
    m_cnt[CNT_LATENCY_REJECTS] += pending_rejects;
    foreach (m_cnt[i]) if (m_cnt[i] > 65535) m_cnt[i] = 65535;
    pending_cmd_errors = 0;
    pending_tmr = 0;
    pending_rejects = 0;
  endfunction

  task automatic check_internal_counters();
    int idx[3] = '{CNT_CMD_ERRORS, CNT_TMR_CORRECTIONS, CNT_LATENCY_REJECTS};
    fold_internal();
    foreach (idx[k])
      if (counters[idx[k]] !== COUNTER_W'(m_cnt[idx[k]]))
        fail($sformatf("counter %0d exp %0d seen %0d", idx[k], m_cnt[idx[k]], counters[idx[k]]));
  endtask

  // Command requests, applied in the next driven cycle
  bit req_cmd = 0;
  reg_cmd_t req_reg;
  bit req_gp = 0;
  bit [4:0] req_gpt;

  task automatic drive_cycle();
    if (rst_n) begin
      if (reply_valid) begin
        replies.push_back(reply);
        reply_count++;
      end
      matrix_cycle();
      ttc_cycle();
      clear_now = req_gp && req_gpt[GPULSE_CLEAR_COUNTERS];
      counter_cycle();
      if (clear_busy === 1'b0 && $urandom_range(7) == 0) clear_busy <= 1'b1;
      else if ($urandom_range(7) == 0) clear_busy <= 1'b0;
    end
    reg_cmd <= '0;
    gpulse_valid <= 1'b0;
    if (req_cmd) begin
      reg_cmd <= req_reg;
      req_cmd = 0;
    end
    if (req_gp) begin
      gpulse_valid   <= 1'b1;
      gpulse_targets <= req_gpt;
      if (req_gpt[GPULSE_CLEAR_STATUS]) m_sticky = 0;
      req_gp = 0;
    end
  endtask

  initial begin
    cyc = 0;
    forever begin
      @(posedge clk);
      cyc++;
      #1;
      drive_cycle();
      if (cyc > WATCHDOG_CYCLES) $fatal(1, "config seed=%0d: watchdog at cycle %0d", seed, cyc);
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  // Register commands at the decoder's pace
  task automatic write_reg(input int addr, input int data);
    req_reg = '0;
    req_reg.wr_valid = 1'b1;
    req_reg.addr = 5'(addr);
    req_reg.data = 16'(data);
    req_cmd = 1;
    if (addr == REG_PIXCFG_DATA) begin
      if (pix_busy_model) pending_cmd_errors++;
    end else if (write_mask(addr) == 0) begin
      pending_cmd_errors++;
    end else if (addr != REG_LATENCY) begin
      m_reg[addr] = data & write_mask(addr);
    end
    wait_cycles(CMD_GAP);
  endtask

  task automatic read_reg(input int addr, output int value, output bit got);
    int start_count;
    req_reg = '0;
    req_reg.rd_valid = 1'b1;
    req_reg.addr = 5'(addr);
    req_cmd = 1;
    if (!defined(addr) || (addr == REG_PIXCFG_DATA && pix_busy_model)) pending_cmd_errors++;
    start_count = replies.size();
    wait_cycles(4);
    got   = replies.size() > start_count;
    value = got ? int'(replies[$].data) : -1;
    if (got && int'(replies[$].addr) != addr)
      fail($sformatf("reply address %0h for a read of %0h", replies[$].addr, addr));
    if (replies.size() > start_count + 1) fail("two replies to one read");
    wait_cycles(CMD_GAP - 4);
  endtask

  task automatic gpulse(input bit [4:0] targets);
    req_gp  = 1;
    req_gpt = targets;
    if (targets[GPULSE_PIXCFG_LOAD] || targets[GPULSE_PIXCFG_CAPTURE]) begin
      if (pix_busy_model) begin
        pending_cmd_errors++;
      end else begin
        if (targets[GPULSE_PIXCFG_LOAD]) exp_active = exp_chain;
        if (targets[GPULSE_PIXCFG_CAPTURE]) exp_chain = exp_active;
      end
    end
    wait_cycles(CMD_GAP);
  endtask

  function automatic int expected_read(input int addr);
    if (addr == REG_STATUS) return {12'b0, pix_busy_model, clear_busy, m_sticky, locked_in};
    if (addr >= 16) return int'(counters[addr-16]);
    return m_reg[addr];
  endfunction

  task automatic check_read(input int addr);
    int value;
    bit got;
    int expv;
    expv = expected_read(addr);
    read_reg(addr, value, got);
    if (addr == REG_STATUS) expv = expected_read(addr) & ~4;
    if (!defined(addr)) begin
      if (got) fail($sformatf("reply to a read of undefined address %0h", addr));
    end else if (!got) begin
      fail($sformatf("no reply to a read of %0h", addr));
    end else if ((addr == REG_STATUS ? value & ~4 : value) != expv) begin
      fail($sformatf("read of %0h exp %04h seen %04h", addr, expv, value));
    end
  endtask

  // Register outputs against the model
  task automatic check_outputs();
    if (int'(latency) != m_reg[REG_LATENCY]) fail("o_latency");
    if (int'(ctrl) != m_reg[REG_CTRL]) fail("o_ctrl");
    if (int'(service_ratio) != m_reg[REG_SERVICE_RATIO]) fail("o_service_ratio");
    if (int'(inj_conf) != m_reg[REG_INJ_CONF]) fail("o_inj_conf");
    if (int'(selftrig_table) != m_reg[REG_SELFTRIG]) fail("o_selftrig_table");
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    model_reset();
    mat_q.delete();
    foreach (chain[x, i]) begin
      chain[x][i] = 0;
      active[x][i] = 0;
      exp_chain[x][i] = 0;
      exp_active[x][i] = 0;
    end
    pix_busy_model = 0;
  endtask

  // Reset values, access and write/read of every address
  task automatic test_registers();
    int value;
    bit got;
    for (int a = 0; a < 32; a++) if (a != REG_PIXCFG_DATA) check_read(a);
    check_outputs();
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a < 32; a++) begin
        if (a == REG_PIXCFG_DATA || a == REG_LATENCY) continue;
        write_reg(a, int'($urandom_range(65535)));
        if (a == REG_PIXCFG_CTRL) write_reg(a, 0);
      end
      for (int a = 0; a < 32; a++) if (a != REG_PIXCFG_DATA) check_read(a);
      check_outputs();
      check_internal_counters();
    end
    locked_in <= 1'b1;
    wait_cycles(1);
    check_read(REG_STATUS);
    locked_in <= 1'b0;
    read_reg(REG_CHIP_ID, value, got);
    if (value != 16'h5347) fail("chip id");
  endtask

  // Latency handshake accept and reject, both answer delays
  task automatic test_latency();
    int start_count;
    start_count = lat_valid_seen;
    for (int i = 0; i < 12; i++) begin
      int v;
      ttc_accept = (i % 3) != 2;
      ttc_delay = i % 3;
      v = (i == 4) ? 20 : (i == 5) ? 16'h0258 : int'($urandom_range(32, 511));
      write_reg(REG_LATENCY, v);
      check_read(REG_LATENCY);
      check_read(REG_STATUS);
      check_outputs();
      if (i == 7) gpulse(5'b00010);
      check_read(REG_STATUS);
    end
    if (lat_valid_seen != start_count + 12) fail("latency write valid count");
    check_internal_counters();
  endtask

  // Flip one bit of one copy of each TMR register
  task automatic flip(input int reg_index, input int copy);
    case (reg_index)
      0:
      case (copy)
        0: dut.u_latency.copy0_r[$urandom_range(8)] ^= 1'b1;
        1: dut.u_latency.copy1_r[$urandom_range(8)] ^= 1'b1;
        default: dut.u_latency.copy2_r[$urandom_range(8)] ^= 1'b1;
      endcase
      1:
      case (copy)
        0: dut.u_ctrl.copy0_r[$urandom_range(6)] ^= 1'b1;
        1: dut.u_ctrl.copy1_r[$urandom_range(6)] ^= 1'b1;
        default: dut.u_ctrl.copy2_r[$urandom_range(6)] ^= 1'b1;
      endcase
      2:
      case (copy)
        0: dut.u_service_ratio.copy0_r[$urandom_range(15)] ^= 1'b1;
        1: dut.u_service_ratio.copy1_r[$urandom_range(15)] ^= 1'b1;
        default: dut.u_service_ratio.copy2_r[$urandom_range(15)] ^= 1'b1;
      endcase
      3:
      case (copy)
        0: dut.u_inj_conf.copy0_r[$urandom_range(11)] ^= 1'b1;
        1: dut.u_inj_conf.copy1_r[$urandom_range(11)] ^= 1'b1;
        default: dut.u_inj_conf.copy2_r[$urandom_range(11)] ^= 1'b1;
      endcase
      4:
      case (copy)
        0: dut.u_selftrig.copy0_r[$urandom_range(15)] ^= 1'b1;
        1: dut.u_selftrig.copy1_r[$urandom_range(15)] ^= 1'b1;
        default: dut.u_selftrig.copy2_r[$urandom_range(15)] ^= 1'b1;
      endcase
      default:
      case (copy)
        0: dut.u_pixcfg_ctrl.copy0_r[$urandom_range(7)] ^= 1'b1;
        1: dut.u_pixcfg_ctrl.copy1_r[$urandom_range(7)] ^= 1'b1;
        default: dut.u_pixcfg_ctrl.copy2_r[$urandom_range(7)] ^= 1'b1;
      endcase
    endcase
  endtask

  task automatic test_tmr();
    for (int r = 0; r < 6; r++) begin
      for (int c = 0; c < 3; c++) begin
        flip(r, c);
        pending_tmr++;
        wait_cycles(1);
        check_outputs();
        wait_cycles(1);
        check_outputs();
        wait_cycles(4);
        check_internal_counters();
      end
    end
    // Two registers upset in the same cycle count twice
    flip(2, 1);
    flip(4, 0);
    pending_tmr += 2;
    wait_cycles(6);
    check_internal_counters();
    check_outputs();
    // A write in the cycle after an upset wins
    req_reg = '0;
    req_reg.wr_valid = 1'b1;
    req_reg.addr = REG_SELFTRIG;
    req_reg.data = 16'h1234;
    req_cmd = 1;
    m_reg[REG_SELFTRIG] = 16'h1234;
    wait_cycles(1);
    flip(4, 2);
    pending_tmr++;
    wait_cycles(6);
    check_outputs();
    check_internal_counters();
    for (int a = 0; a < 9; a++) if (a != REG_PIXCFG_DATA) check_read(a);
    check_read(REG_CNT_TMR_CORRECTIONS);
  endtask

  // CTRL bits 5 (fine time) and 6 (cluster building): reset value, the cycle
  // a write reaches o_ctrl, read back and upsets
  function automatic bit ctrl_bit(input int index);
    return (index == 6) ? ctrl.cluster_enable : ctrl.fine_enable;
  endfunction

  task automatic write_mode_bit(input int index, input bit value);
    int others;
    bit previous;
    others = m_reg[REG_CTRL] & ~(1 << index) & 16'h007F;
    previous = m_reg[REG_CTRL][index];
    req_reg = '0;
    req_reg.wr_valid = 1'b1;
    req_reg.addr = REG_CTRL;
    req_reg.data = 16'(others | (int'(value) << index));
    req_cmd = 1;
    m_reg[REG_CTRL] = others | (int'(value) << index);
    wait_cycles(1);
    if (!reg_cmd.wr_valid) fail("CTRL write not on the command port");
    if (ctrl_bit(index) !== previous)
      fail($sformatf("CTRL bit %0d changed in the cycle of its write", index));
    wait_cycles(1);
    if (ctrl_bit(index) !== value)
      fail($sformatf("CTRL bit %0d not changed in the cycle after its write", index));
    check_outputs();
    check_read(REG_CTRL);
  endtask

  task automatic upset_mode_bit(input int index);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < 3; c++) begin
        case (c)
          0: dut.u_ctrl.copy0_r[index] ^= 1'b1;
          1: dut.u_ctrl.copy1_r[index] ^= 1'b1;
          default: dut.u_ctrl.copy2_r[index] ^= 1'b1;
        endcase
        pending_tmr++;
        wait_cycles(1);
        check_outputs();
        wait_cycles(1);
        if (dut.u_ctrl.copy0_r[index] !== dut.u_ctrl.copy1_r[index] ||
            dut.u_ctrl.copy1_r[index] !== dut.u_ctrl.copy2_r[index])
          fail($sformatf("CTRL bit %0d copy not corrected", index));
        check_outputs();
        wait_cycles(4);
        check_internal_counters();
      end
      write_mode_bit(index, round == 0 ? 1'b0 : 1'b1);
    end
  endtask

  task automatic test_mode_bits();
    for (int index = 5; index <= 6; index++) begin
      write_mode_bit(index, 1'b0);
      write_mode_bit(index, 1'b1);
      write_mode_bit(index, 1'b0);
      write_mode_bit(index, 1'b1);
    end

    // Each bit alone while the other holds its value
    write_mode_bit(6, 1'b0);
    if (ctrl.fine_enable !== 1'b1) fail("fine-time bit lost in a write of the cluster bit");
    write_mode_bit(5, 1'b0);
    write_mode_bit(6, 1'b1);
    if (ctrl.fine_enable !== 1'b0) fail("fine-time bit set by a write of the cluster bit");
    write_mode_bit(5, 1'b1);
    if (ctrl.cluster_enable !== 1'b1) fail("cluster bit lost in a write of the fine-time bit");

    write_reg(REG_CTRL, 16'hFFE0);
    check_read(REG_CTRL);
    check_outputs();
    if (ctrl.fine_enable !== 1'b1) fail("fine-time bit lost in a write of the reserved bits");
    if (ctrl.cluster_enable !== 1'b1) fail("cluster bit lost in a write of the reserved bits");

    // One copy of either bit upset, at either value
    upset_mode_bit(5);
    upset_mode_bit(6);

    // Both bits upset in different copies in one cycle: one correction cycle
    dut.u_ctrl.copy0_r[5] ^= 1'b1;
    dut.u_ctrl.copy2_r[6] ^= 1'b1;
    pending_tmr++;
    wait_cycles(2);
    check_outputs();
    wait_cycles(4);
    check_internal_counters();
    check_read(REG_CNT_TMR_CORRECTIONS);
  endtask

  // Both internal-error inputs in one cycle add 2, each alone adds 1
  task automatic test_internal_errors();
    int start_count;
    start_count   = int'(counters[CNT_INTERNAL_ERRORS]);
    forced_pulses = 12'h300;
    wait_cycles(1);
    forced_pulses = 12'h200;
    wait_cycles(1);
    forced_pulses = 12'h100;
    wait_cycles(1);
    forced_pulses = 12'h300;
    wait_cycles(4);
    if (start_count <= 65535 - 6 && int'(counters[CNT_INTERNAL_ERRORS]) != start_count + 6)
      fail($sformatf(
           "internal errors exp %0d seen %0d", start_count + 6, counters[CNT_INTERNAL_ERRORS]));
    check_read(REG_CNT_INTERNAL_ERRORS);
  endtask

  // Random increments, saturation and the clear pulse
  task automatic test_counters();
    int value;
    bit got;
    random_counts = 1;
    wait_cycles(3000);
    // Decoder and local command errors in the same cycles
    for (int i = 0; i < 20; i++) read_reg(9 + (i % 7), value, got);
    random_counts = 0;
    wait_cycles(4);
    check_internal_counters();
    random_counts = 1;
    gpulse(5'b00001);
    wait_cycles(2000);
    // A clear in the same cycle as increments wins
    req_gp  = 1;
    req_gpt = 5'b00001;
    wait_cycles(1);
    wait_cycles(1);
    random_counts = 0;
    wait_cycles(2);
    check_internal_counters();
    // Saturate every counter
    random_counts = 1;
    dense = 1;
    wait_cycles(100_000);
    dense = 0;
    random_counts = 0;
    wait_cycles(4);
    for (int i = 0; i < N_COUNTERS; i++) begin
      if (i != CNT_CMD_ERRORS && i != CNT_TMR_CORRECTIONS && i != CNT_LATENCY_REJECTS &&
          counters[i] != 16'hFFFF)
        fail($sformatf("counter %0d did not saturate", i));
    end
    for (int a = 16; a < 29; a++) check_read(a);
    gpulse(5'b00001);
    check_internal_counters();
    for (int a = 16; a < 29; a++) check_read(a);
  endtask

  // Pixel configuration writes and reads against the expected chains
  task automatic wait_pix_idle();
    int value;
    bit got;
    longint start;
    start = pix_start;
    while (dut.pix_busy) begin
      wait_cycles(1);
      if (cyc - start > 16 * PIXCFG_READ_PERIOD + 1)
        fail("pixel configuration access longer than 512 cycles");
    end
    pix_busy_model = 0;
    wait_cycles(FANOUT_DELAY + 2);
  endtask

  task automatic pix_write(input int col, input bit all, input bit [15:0] data);
    write_reg(REG_PIXCFG_CTRL, {8'b0, all, 7'(col)});
    req_reg = '0;
    req_reg.wr_valid = 1'b1;
    req_reg.addr = REG_PIXCFG_DATA;
    req_reg.data = data;
    req_cmd = 1;
    pix_start = cyc + 1;
    for (int b = 15; b >= 0; b--)
      for (int x = 0; x < REGION_COLS; x++) if (all || x == col) exp_shift(x, data[b]);
    wait_cycles(2);
    pix_busy_model = 1;
    if (!dut.pix_busy) fail("busy not set by a write");
    check_read(REG_STATUS);
    write_reg(REG_PIXCFG_DATA, 16'hFFFF);
    gpulse(5'b00100);
    gpulse(5'b01000);
    wait_pix_idle();
  endtask

  task automatic pix_read(input int col);
    bit [15:0] expv;
    longint start;
    int start_count;
    write_reg(REG_PIXCFG_CTRL, {8'b0, 1'($urandom), 7'(col)});
    for (int b = 15; b >= 0; b--) begin
      bit top;
      top = (col < REGION_COLS) ? exp_chain[col][CHAIN-1] : 1'b0;
      expv[b] = top;
      if (col < REGION_COLS) exp_shift(col, top);
    end
    req_reg = '0;
    req_reg.rd_valid = 1'b1;
    req_reg.addr = REG_PIXCFG_DATA;
    req_cmd = 1;
    pix_start = cyc + 1;
    start_count = replies.size();
    start = cyc;
    wait_cycles(2);
    pix_busy_model = 1;
    wait_pix_idle();
    if (replies.size() != start_count + 1) fail("pixel configuration read without one reply");
    else if (replies[$].data != expv || replies[$].addr != REG_PIXCFG_DATA)
      fail($sformatf("pixel read of column %0d exp %04h seen %04h", col, expv, replies[$].data));
  endtask

  task automatic check_chains();
    foreach (chain[x, i])
      if (chain[x][i] != exp_chain[x][i]) begin
        fail($sformatf("chain column %0d bit %0d differs", x, i));
        return;
      end
  endtask

  task automatic test_pixcfg();
    int writes;
    writes = (CHAIN + 15) / 16 + 1;
    for (int x = 0; x < REGION_COLS; x++)
      for (int w = 0; w < writes; w++) pix_write(x, 0, 16'($urandom));
    check_chains();
    pix_write(0, 1, 16'hA5C3);
    check_chains();
    for (int x = 0; x < REGION_COLS; x++) pix_read(x);
    pix_read(REGION_COLS);
    check_chains();
    // Reading the whole chain leaves it as it was
    for (int w = 0; w < (CHAIN + 15) / 16; w++) pix_read(1);
    check_chains();
    // Load, scramble the chain, capture it back
    gpulse(5'b00100);
    pix_write(2, 0, 16'h0F0F);
    gpulse(5'b01000);
    wait_cycles(FANOUT_DELAY + 2);
    check_chains();
    foreach (active[x, i])
      if (active[x][i] != exp_active[x][i]) begin
        fail($sformatf("active configuration column %0d bit %0d differs", x, i));
        break;
      end
    pix_read(2);
    check_internal_counters();
  endtask

  // Reset in mid-access, then an access in the first cycle after it
  task automatic test_reset();
    write_reg(REG_PIXCFG_CTRL, 3);
    req_reg = '0;
    req_reg.wr_valid = 1'b1;
    req_reg.addr = REG_PIXCFG_DATA;
    req_reg.data = 16'hFFFF;
    req_cmd = 1;
    wait_cycles(100);
    if (ctrl.fine_enable !== 1'b1) fail("fine-time bit not set before the reset test");
    if (ctrl.cluster_enable !== 1'b1) fail("cluster bit not set before the reset test");
    do_reset();
    if (ctrl.fine_enable !== 1'b0) fail("fine-time bit not 0 after reset");
    if (ctrl.cluster_enable !== 1'b0) fail("cluster bit not 0 after reset");
    req_reg = '0;
    req_reg.rd_valid = 1'b1;
    req_reg.addr = REG_CTRL;
    reg_cmd <= req_reg;
    wait_cycles(3);
    if (replies.size() == 0 || replies[$].data != 16'(N_LANES - 1))
      fail("read in the first cycle after reset");
    wait_cycles(40);
    check_outputs();
    for (int a = 0; a < 32; a++) if (a != REG_PIXCFG_DATA) check_read(a);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    reg_cmd = '0;
    gpulse_valid = 1'b0;
    gpulse_targets = '0;
    locked_in = 1'b0;
    clear_busy = 1'b0;
    latency_wr_accept = 1'b0;
    latency_wr_reject = 1'b0;
    cfg_dout = '0;
    reply_drop = 1'b0;
    cnt_in = '0;
    summary_valid = 1'b0;
    summary = '0;
    wait_cycles(2);
    do_reset();
    wait_cycles(2);

    test_registers();
    test_latency();
    test_tmr();
    test_pixcfg();
    test_counters();
    test_internal_errors();
    test_mode_bits();
    test_reset();

    if (errors != 0) $fatal(1, "config seed=%0d: %0d errors", seed, errors);
    $display("config cols=%0d seed=%0d: %0d replies, %0d shifts", REGION_COLS, seed, reply_count,
             shifts_seen);
    $display("PASS");
    $finish;
  end

endmodule
