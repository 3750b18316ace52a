// Upset test of the TMR registers on the ASAP7 netlists of sgr_config
module tb_tmrnet #(
    parameter bit MERGE = 1'b0
);
  import sgr_pkg::*;

  // Parameters the netlist was synthesized with
  localparam int unsigned REGION_COLS = 96;
  localparam int unsigned N_LANES = 4;
  localparam int unsigned MAX_LATENCY = 511;

  localparam int HALF_PERIOD = 1389;
  localparam int TMR_REGS = 6;
  localparam int COPIES = 3;
  localparam int COUNT_DELAY = 4;
  localparam int CTRL_INDEX = 1;
  localparam longint WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic rst_n;
  reg_cmd_t reg_cmd;
  logic [8:0] latency;
  logic latency_wr_valid;
  logic [8:0] latency_wr_data;
  logic latency_wr_accept;
  ctrl_reg_t ctrl;
  logic [15:0] service_ratio;
  inj_conf_t inj_conf;
  logic [15:0] selftrig_table;
  logic [5:0] cfg_pins;
  logic [COL_W-1:0] cfg_col;
  logic reply_valid;
  reply_t reply;
  logic [N_COUNTERS-1:0][COUNTER_W-1:0] counters;

  // TTC accepts every latency write at once
  assign latency_wr_accept = latency_wr_valid;

  // Netlist under test
  if (MERGE) begin : g_netlist
    sgr_config_merge dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_reg_cmd           (reg_cmd),
        .i_gpulse_valid      (1'b0),
        .i_gpulse_targets    (5'd0),
        .i_locked            (1'b1),
        .i_clear_busy        (1'b0),
        .o_latency           (latency),
        .o_latency_wr_valid  (latency_wr_valid),
        .o_latency_wr_data   (latency_wr_data),
        .i_latency_wr_accept (latency_wr_accept),
        .i_latency_wr_reject (1'b0),
        .o_ctrl              (ctrl),
        .o_service_ratio     (service_ratio),
        .o_inj_conf          (inj_conf),
        .o_selftrig_table    (selftrig_table),
        .o_cfg_shift         (cfg_pins[0]),
        .o_cfg_recirculate   (cfg_pins[1]),
        .o_cfg_din           (cfg_pins[2]),
        .o_cfg_load          (cfg_pins[3]),
        .o_cfg_capture       (cfg_pins[4]),
        .o_cfg_all           (cfg_pins[5]),
        .o_cfg_col           (cfg_col),
        .i_cfg_dout          ({REGION_COLS{1'b0}}),
        .o_reply_valid       (reply_valid),
        .o_reply             (reply),
        .i_reply_drop        (1'b0),
        .i_cnt_cmd_error     (1'b0),
        .i_cnt_lock_loss     (1'b0),
        .i_cnt_strobe_error  (1'b0),
        .i_cnt_trigger       (1'b0),
        .i_cnt_dropped       (1'b0),
        .i_cnt_lost          (1'b0),
        .i_cnt_incomplete    (1'b0),
        .i_cnt_truncated     (1'b0),
        .i_cnt_internal_error(1'b0),
        .i_cnt_cluster_error (1'b0),
        .i_summary_valid     (1'b0),
        .i_summary           ('0),
        .o_counters          (counters)
    );
  end else begin : g_netlist
    sgr_config dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_reg_cmd           (reg_cmd),
        .i_gpulse_valid      (1'b0),
        .i_gpulse_targets    (5'd0),
        .i_locked            (1'b1),
        .i_clear_busy        (1'b0),
        .o_latency           (latency),
        .o_latency_wr_valid  (latency_wr_valid),
        .o_latency_wr_data   (latency_wr_data),
        .i_latency_wr_accept (latency_wr_accept),
        .i_latency_wr_reject (1'b0),
        .o_ctrl              (ctrl),
        .o_service_ratio     (service_ratio),
        .o_inj_conf          (inj_conf),
        .o_selftrig_table    (selftrig_table),
        .o_cfg_shift         (cfg_pins[0]),
        .o_cfg_recirculate   (cfg_pins[1]),
        .o_cfg_din           (cfg_pins[2]),
        .o_cfg_load          (cfg_pins[3]),
        .o_cfg_capture       (cfg_pins[4]),
        .o_cfg_all           (cfg_pins[5]),
        .o_cfg_col           (cfg_col),
        .i_cfg_dout          ({REGION_COLS{1'b0}}),
        .o_reply_valid       (reply_valid),
        .o_reply             (reply),
        .i_reply_drop        (1'b0),
        .i_cnt_cmd_error     (1'b0),
        .i_cnt_lock_loss     (1'b0),
        .i_cnt_strobe_error  (1'b0),
        .i_cnt_trigger       (1'b0),
        .i_cnt_dropped       (1'b0),
        .i_cnt_lost          (1'b0),
        .i_cnt_incomplete    (1'b0),
        .i_cnt_truncated     (1'b0),
        .i_cnt_internal_error(1'b0),
        .i_cnt_cluster_error (1'b0),
        .i_summary_valid     (1'b0),
        .i_summary           ('0),
        .o_counters          (counters)
    );
  end

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  int errors = 0;
  longint cycle = 0;
  int corrections = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * HALF_PERIOD * WATCHDOG_CYCLES);
    $fatal(1, "tmrnet: watchdog expired");
  end

  function automatic void fail(input string what);
    errors++;
    $error("tmrnet merge=%0d cycle=%0d: %s", MERGE, cycle, what);
  endfunction

  // Register table, in the order of the correction vector
  reg_addr_e reg_addr[TMR_REGS] = '{
      REG_LATENCY,
      REG_CTRL,
      REG_SERVICE_RATIO,
      REG_INJ_CONF,
      REG_SELFTRIG,
      REG_PIXCFG_CTRL
  };
  int reg_width[TMR_REGS] = '{9, 7, 16, 12, 16, 8};
  logic [15:0] reg_mask[TMR_REGS] = '{16'h01FF, 16'h007F, 16'hFFFF, 16'hF0FF, 16'hFFFF, 16'h00FF};
  logic [15:0] reg_reset[TMR_REGS] = '{16'd400, 16'(N_LANES - 1), 16'd64, 16'h0010, 16'h0000,
                                       16'h0000};
  logic [15:0] reg_value[TMR_REGS];

  // INJ_CONF keeps its phase field above the delay in its copies
  function automatic logic [15:0] copy_bits(input int index, input logic [15:0] data);
    if (reg_addr[index] == REG_INJ_CONF) begin
      return {4'd0, data[15:12], data[7:0]};
    end
    return data & reg_mask[index];
  endfunction

  // Netlist copy flops, named after the RTL copy registers
  function automatic logic [15:0] copy_value(input int index, input int copy);
    case ({index[3:0], copy[1:0]})
      {4'd0, 2'd0}: return g_netlist.dut.\u_latency.copy0_r ;
      {4'd0, 2'd1}: return g_netlist.dut.\u_latency.copy1_r ;
      {4'd0, 2'd2}: return g_netlist.dut.\u_latency.copy2_r ;
      {4'd1, 2'd0}: return g_netlist.dut.\u_ctrl.copy0_r ;
      {4'd1, 2'd1}: return g_netlist.dut.\u_ctrl.copy1_r ;
      {4'd1, 2'd2}: return g_netlist.dut.\u_ctrl.copy2_r ;
      {4'd2, 2'd0}: return g_netlist.dut.\u_service_ratio.copy0_r ;
      {4'd2, 2'd1}: return g_netlist.dut.\u_service_ratio.copy1_r ;
      {4'd2, 2'd2}: return g_netlist.dut.\u_service_ratio.copy2_r ;
      {4'd3, 2'd0}: return g_netlist.dut.\u_inj_conf.copy0_r ;
      {4'd3, 2'd1}: return g_netlist.dut.\u_inj_conf.copy1_r ;
      {4'd3, 2'd2}: return g_netlist.dut.\u_inj_conf.copy2_r ;
      {4'd4, 2'd0}: return g_netlist.dut.\u_selftrig.copy0_r ;
      {4'd4, 2'd1}: return g_netlist.dut.\u_selftrig.copy1_r ;
      {4'd4, 2'd2}: return g_netlist.dut.\u_selftrig.copy2_r ;
      {4'd5, 2'd0}: return g_netlist.dut.\u_pixcfg_ctrl.copy0_r ;
      {4'd5, 2'd1}: return g_netlist.dut.\u_pixcfg_ctrl.copy1_r ;
      {4'd5, 2'd2}: return g_netlist.dut.\u_pixcfg_ctrl.copy2_r ;
      default: return 'x;
    endcase
  endfunction

  // An upset seen at a copy's outputs: the copy wire is forced until the
  // next clock edge has voted and rewritten it.
  logic [15:0] force_value;

  task automatic force_copy(input int index, input int copy, input int bit_index);
    force_value = copy_value(index, copy) ^ (16'd1 << bit_index);
    case ({index[3:0], copy[1:0]})
      {4'd0, 2'd0}: force g_netlist.dut.\u_latency.copy0_r = force_value[8:0];
      {4'd0, 2'd1}: force g_netlist.dut.\u_latency.copy1_r = force_value[8:0];
      {4'd0, 2'd2}: force g_netlist.dut.\u_latency.copy2_r = force_value[8:0];
      {4'd1, 2'd0}: force g_netlist.dut.\u_ctrl.copy0_r = force_value[6:0];
      {4'd1, 2'd1}: force g_netlist.dut.\u_ctrl.copy1_r = force_value[6:0];
      {4'd1, 2'd2}: force g_netlist.dut.\u_ctrl.copy2_r = force_value[6:0];
      {4'd2, 2'd0}: force g_netlist.dut.\u_service_ratio.copy0_r = force_value;
      {4'd2, 2'd1}: force g_netlist.dut.\u_service_ratio.copy1_r = force_value;
      {4'd2, 2'd2}: force g_netlist.dut.\u_service_ratio.copy2_r = force_value;
      {4'd3, 2'd0}: force g_netlist.dut.\u_inj_conf.copy0_r = force_value[11:0];
      {4'd3, 2'd1}: force g_netlist.dut.\u_inj_conf.copy1_r = force_value[11:0];
      {4'd3, 2'd2}: force g_netlist.dut.\u_inj_conf.copy2_r = force_value[11:0];
      {4'd4, 2'd0}: force g_netlist.dut.\u_selftrig.copy0_r = force_value;
      {4'd4, 2'd1}: force g_netlist.dut.\u_selftrig.copy1_r = force_value;
      {4'd4, 2'd2}: force g_netlist.dut.\u_selftrig.copy2_r = force_value;
      {4'd5, 2'd0}: force g_netlist.dut.\u_pixcfg_ctrl.copy0_r = force_value[7:0];
      {4'd5, 2'd1}: force g_netlist.dut.\u_pixcfg_ctrl.copy1_r = force_value[7:0];
      {4'd5, 2'd2}: force g_netlist.dut.\u_pixcfg_ctrl.copy2_r = force_value[7:0];
      default: fail("no such copy");
    endcase
  endtask

  task automatic release_copy(input int index, input int copy);
    case ({index[3:0], copy[1:0]})
      {4'd0, 2'd0}: release g_netlist.dut.\u_latency.copy0_r ;
      {4'd0, 2'd1}: release g_netlist.dut.\u_latency.copy1_r ;
      {4'd0, 2'd2}: release g_netlist.dut.\u_latency.copy2_r ;
      {4'd1, 2'd0}: release g_netlist.dut.\u_ctrl.copy0_r ;
      {4'd1, 2'd1}: release g_netlist.dut.\u_ctrl.copy1_r ;
      {4'd1, 2'd2}: release g_netlist.dut.\u_ctrl.copy2_r ;
      {4'd2, 2'd0}: release g_netlist.dut.\u_service_ratio.copy0_r ;
      {4'd2, 2'd1}: release g_netlist.dut.\u_service_ratio.copy1_r ;
      {4'd2, 2'd2}: release g_netlist.dut.\u_service_ratio.copy2_r ;
      {4'd3, 2'd0}: release g_netlist.dut.\u_inj_conf.copy0_r ;
      {4'd3, 2'd1}: release g_netlist.dut.\u_inj_conf.copy1_r ;
      {4'd3, 2'd2}: release g_netlist.dut.\u_inj_conf.copy2_r ;
      {4'd4, 2'd0}: release g_netlist.dut.\u_selftrig.copy0_r ;
      {4'd4, 2'd1}: release g_netlist.dut.\u_selftrig.copy1_r ;
      {4'd4, 2'd2}: release g_netlist.dut.\u_selftrig.copy2_r ;
      {4'd5, 2'd0}: release g_netlist.dut.\u_pixcfg_ctrl.copy0_r ;
      {4'd5, 2'd1}: release g_netlist.dut.\u_pixcfg_ctrl.copy1_r ;
      {4'd5, 2'd2}: release g_netlist.dut.\u_pixcfg_ctrl.copy2_r ;
      default: fail("no such copy");
    endcase
  endtask

  // An upset of the stored state of a CTRL copy flop. The flop's D pin is
  // forced over one clock edge, so the flop itself holds the wrong bit and
  // only the voter's rewrite can clear it.
  logic flip_bit;

  `define TMRNET_FORCE_D(COPY, BIT) \
      force g_netlist.dut.\u_ctrl.copy``COPY``_r[BIT]_reg .D = flip_bit;
  `define TMRNET_RELEASE_D(COPY, BIT) \
      release g_netlist.dut.\u_ctrl.copy``COPY``_r[BIT]_reg .D;

  task automatic force_ctrl_flop(input int copy, input int bit_index);
    flip_bit = ~copy_value(CTRL_INDEX, copy)[bit_index];
    case ({copy[1:0], bit_index[2:0]})
      {2'd0, 3'd0}: `TMRNET_FORCE_D(0, 0)
      {2'd0, 3'd1}: `TMRNET_FORCE_D(0, 1)
      {2'd0, 3'd2}: `TMRNET_FORCE_D(0, 2)
      {2'd0, 3'd3}: `TMRNET_FORCE_D(0, 3)
      {2'd0, 3'd4}: `TMRNET_FORCE_D(0, 4)
      {2'd0, 3'd5}: `TMRNET_FORCE_D(0, 5)
      {2'd0, 3'd6}: `TMRNET_FORCE_D(0, 6)
      {2'd1, 3'd0}: `TMRNET_FORCE_D(1, 0)
      {2'd1, 3'd1}: `TMRNET_FORCE_D(1, 1)
      {2'd1, 3'd2}: `TMRNET_FORCE_D(1, 2)
      {2'd1, 3'd3}: `TMRNET_FORCE_D(1, 3)
      {2'd1, 3'd4}: `TMRNET_FORCE_D(1, 4)
      {2'd1, 3'd5}: `TMRNET_FORCE_D(1, 5)
      {2'd1, 3'd6}: `TMRNET_FORCE_D(1, 6)
      {2'd2, 3'd0}: `TMRNET_FORCE_D(2, 0)
      {2'd2, 3'd1}: `TMRNET_FORCE_D(2, 1)
      {2'd2, 3'd2}: `TMRNET_FORCE_D(2, 2)
      {2'd2, 3'd3}: `TMRNET_FORCE_D(2, 3)
      {2'd2, 3'd4}: `TMRNET_FORCE_D(2, 4)
      {2'd2, 3'd5}: `TMRNET_FORCE_D(2, 5)
      {2'd2, 3'd6}: `TMRNET_FORCE_D(2, 6)
      default: fail("no such CTRL flop");
    endcase
  endtask

  task automatic release_ctrl_flop(input int copy, input int bit_index);
    case ({copy[1:0], bit_index[2:0]})
      {2'd0, 3'd0}: `TMRNET_RELEASE_D(0, 0)
      {2'd0, 3'd1}: `TMRNET_RELEASE_D(0, 1)
      {2'd0, 3'd2}: `TMRNET_RELEASE_D(0, 2)
      {2'd0, 3'd3}: `TMRNET_RELEASE_D(0, 3)
      {2'd0, 3'd4}: `TMRNET_RELEASE_D(0, 4)
      {2'd0, 3'd5}: `TMRNET_RELEASE_D(0, 5)
      {2'd0, 3'd6}: `TMRNET_RELEASE_D(0, 6)
      {2'd1, 3'd0}: `TMRNET_RELEASE_D(1, 0)
      {2'd1, 3'd1}: `TMRNET_RELEASE_D(1, 1)
      {2'd1, 3'd2}: `TMRNET_RELEASE_D(1, 2)
      {2'd1, 3'd3}: `TMRNET_RELEASE_D(1, 3)
      {2'd1, 3'd4}: `TMRNET_RELEASE_D(1, 4)
      {2'd1, 3'd5}: `TMRNET_RELEASE_D(1, 5)
      {2'd1, 3'd6}: `TMRNET_RELEASE_D(1, 6)
      {2'd2, 3'd0}: `TMRNET_RELEASE_D(2, 0)
      {2'd2, 3'd1}: `TMRNET_RELEASE_D(2, 1)
      {2'd2, 3'd2}: `TMRNET_RELEASE_D(2, 2)
      {2'd2, 3'd3}: `TMRNET_RELEASE_D(2, 3)
      {2'd2, 3'd4}: `TMRNET_RELEASE_D(2, 4)
      {2'd2, 3'd5}: `TMRNET_RELEASE_D(2, 5)
      {2'd2, 3'd6}: `TMRNET_RELEASE_D(2, 6)
      default: fail("no such CTRL flop");
    endcase
  endtask

  // Register access at the falling edge
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic write_reg(input reg_addr_e addr, input logic [15:0] data);
    reg_cmd = '{wr_valid: 1'b1, rd_valid: 1'b0, addr: addr, data: data};
    @(negedge clk);
    reg_cmd = '0;
  endtask

  task automatic issue_read(input reg_addr_e addr);
    reg_cmd = '{wr_valid: 1'b0, rd_valid: 1'b1, addr: addr, data: '0};
  endtask

  task automatic finish_read(input reg_addr_e addr, input logic [15:0] expected);
    @(negedge clk);
    reg_cmd = '0;
    if (!reply_valid) begin
      fail($sformatf("no reply to the read of 0x%02h", addr));
    end else if (reply.addr != addr || reply.data != expected) begin
      fail($sformatf("read 0x%02h replied 0x%02h data 0x%04h, expected 0x%04h", addr, reply.addr,
                     reply.data, expected));
    end
  endtask

  task automatic read_reg(input reg_addr_e addr, input logic [15:0] expected);
    issue_read(addr);
    finish_read(addr, expected);
  endtask

  // Every copy must hold the register value
  function automatic void check_copies(input int index, input string when);
    logic [15:0] expected = copy_bits(index, reg_value[index]);
    for (int copy = 0; copy < COPIES; copy++) begin
      if (copy_value(index, copy) != expected) begin
        fail($sformatf("%s: %s copy %0d holds 0x%04h, expected 0x%04h", when,
                       reg_addr[index].name(), copy, copy_value(index, copy), expected));
      end
    end
  endfunction

  function automatic void check_counters();
    for (int i = 0; i < N_COUNTERS; i++) begin
      if (counters[i] != ((i == CNT_TMR_CORRECTIONS) ? 16'(corrections) : 16'd0)) begin
        fail($sformatf("counter %0d is %0d, expected %0d", i, counters[i],
                       (i == CNT_TMR_CORRECTIONS) ? corrections : 0));
      end
    end
  endfunction

  task automatic write_tmr(input int index, input logic [15:0] data);
    write_reg(reg_addr[index], data);
    if (reg_addr[index] == REG_LATENCY) begin
      idle(1);
    end
    reg_value[index] = data & reg_mask[index];
    check_copies(index, "after write");
  endtask

  // One flip, read back in the cycle that the copy disagrees
  task automatic flip_one(input int index, input int copy, input int bit_index);
    logic [15:0] prior[COPIES];
    for (int other = 0; other < COPIES; other++) prior[other] = copy_value(index, other);

    force_copy(index, copy, bit_index);
    #1;
    check_flip(index, copy, bit_index, prior);

    issue_read(reg_addr[index]);
    finish_read(reg_addr[index], reg_value[index]);
    release_copy(index, copy);
    #1;
    corrections++;
    check_copies(index, $sformatf("rewrite of copy %0d bit %0d", copy, bit_index));

    idle(COUNT_DELAY);
    check_counters();
  endtask

  // Only the flipped bit of the flipped copy may differ
  function automatic void check_flip(input int index, input int copy, input int bit_index,
                                     input logic [15:0] prior[COPIES]);
    for (int other = 0; other < COPIES; other++) begin
      logic [15:0] flipped = prior[other] ^ ((other == copy) ? (16'd1 << bit_index) : 16'd0);
      if (copy_value(index, other) != flipped) begin
        fail($sformatf("flip of %s copy %0d bit %0d left copy %0d at 0x%04h, expected 0x%04h",
                       reg_addr[index].name(), copy, bit_index, other,
                       copy_value(index, other), flipped));
      end
    end
  endfunction

  // One flip of a CTRL flop's stored bit, voted out and rewritten at the next edge
  task automatic flip_state(input int copy, input int bit_index);
    logic [15:0] prior[COPIES];
    for (int other = 0; other < COPIES; other++) prior[other] = copy_value(CTRL_INDEX, other);

    force_ctrl_flop(copy, bit_index);
    @(posedge clk);
    #1;
    release_ctrl_flop(copy, bit_index);
    #1;
    check_flip(CTRL_INDEX, copy, bit_index, prior);

    @(negedge clk);
    check_flip(CTRL_INDEX, copy, bit_index, prior);
    issue_read(REG_CTRL);
    finish_read(REG_CTRL, reg_value[CTRL_INDEX]);
    corrections++;
    check_copies(CTRL_INDEX, $sformatf("rewrite of stored copy %0d bit %0d", copy, bit_index));

    idle(COUNT_DELAY);
    check_counters();
  endtask

  // A write in the cycle of a flip takes the register
  task automatic flip_with_write(input int index, input int copy, input int bit_index,
                                 input logic [15:0] data);
    reg_cmd = '{wr_valid: 1'b1, rd_valid: 1'b0, addr: reg_addr[index], data: data};
    force_copy(index, copy, bit_index);
    @(negedge clk);
    reg_cmd = '0;
    release_copy(index, copy);
    #1;
    corrections++;
    reg_value[index] = data & reg_mask[index];
    check_copies(index, "write over a flip");
    read_reg(reg_addr[index], reg_value[index]);
    idle(COUNT_DELAY);
    check_counters();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reg_cmd = '0;
    rst_n = 1'b0;
    idle(8);
    rst_n = 1'b1;
    idle(2);

    // Reset values
    for (int index = 0; index < TMR_REGS; index++) begin
      reg_value[index] = reg_reset[index];
      check_copies(index, "reset");
      read_reg(reg_addr[index], reg_value[index]);
    end
    check_counters();

    // Every bit of every copy of every register
    for (int index = 0; index < TMR_REGS; index++) begin
      logic [15:0] data = $urandom();
      if (reg_addr[index] == REG_LATENCY) begin
        data = 16'($urandom_range(MAX_LATENCY, MIN_LATENCY));
      end
      write_tmr(index, data);
      read_reg(reg_addr[index], reg_value[index]);
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int bit_index = 0; bit_index < reg_width[index]; bit_index++) begin
          flip_one(index, copy, bit_index);
        end
      end
    end

    // Stored-state flips of every CTRL flop
    write_tmr(CTRL_INDEX, $urandom());
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int bit_index = 0; bit_index < reg_width[CTRL_INDEX]; bit_index++) begin
        flip_state(copy, bit_index);
      end
    end

    // Write against a flip in the same cycle
    for (int copy = 0; copy < COPIES; copy++) begin
      flip_with_write(CTRL_INDEX, copy, $urandom_range(reg_width[CTRL_INDEX] - 1), $urandom());
    end

    read_reg(REG_CNT_TMR_CORRECTIONS, 16'(corrections));
    $display("tmrnet merge=%0d: %0d flips corrected and counted", MERGE, corrections);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
