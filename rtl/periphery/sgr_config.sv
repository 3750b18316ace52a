// Global registers, monitoring counters and pixel configuration access.
// Register commands from the decoder are checked against the map, writes go
// to the triple-redundant copies and reads leave as one reply pulse to the
// framer. A LATENCY write is first offered to the TTC and written only when
// the TTC accepts it.
module sgr_config
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96,
    // verilator lint_off UNUSEDPARAM
    // Kept for the common parameter set; the chain length is the matrix's own
    parameter int unsigned REGION_ROWS = 80,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned N_LANES = 4,
    parameter int unsigned MAX_LATENCY = 511
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  reg_cmd_t                                              i_reg_cmd,
    input  logic                                                  i_gpulse_valid,
    input  logic            [GPULSE_TARGETS_W-1:0]                i_gpulse_targets,
    input  logic                                                  i_locked,
    input  logic                                                  i_clear_busy,
    output latency_t                                              o_latency,
    output logic                                                  o_latency_wr_valid,
    output latency_t                                              o_latency_wr_data,
    input  logic                                                  i_latency_wr_accept,
    input  logic                                                  i_latency_wr_reject,
    output ctrl_reg_t                                             o_ctrl,
    output logic            [      REG_DATA_W-1:0]                o_service_ratio,
    output inj_conf_t                                             o_inj_conf,
    output logic            [SELFTRIG_TABLE_W-1:0]                o_selftrig_table,
    output logic                                                  o_cfg_shift,
    output logic                                                  o_cfg_recirculate,
    output logic                                                  o_cfg_din,
    output logic                                                  o_cfg_load,
    output logic                                                  o_cfg_capture,
    output logic                                                  o_cfg_all,
    output logic            [           COL_W-1:0]                o_cfg_col,
    input  logic            [     REGION_COLS-1:0]                i_cfg_dout,
    output logic                                                  o_reply_valid,
    output reply_t                                                o_reply,
    input  logic                                                  i_reply_drop,
    input  logic                                                  i_cnt_cmd_error,
    input  logic                                                  i_cnt_lock_loss,
    input  logic                                                  i_cnt_strobe_error,
    input  logic                                                  i_cnt_trigger,
    input  logic                                                  i_cnt_dropped,
    input  logic                                                  i_cnt_lost,
    input  logic                                                  i_cnt_incomplete,
    input  logic                                                  i_cnt_truncated,
    input  logic                                                  i_cnt_internal_error,
    input  logic                                                  i_cnt_cluster_error,
    input  logic                                                  i_summary_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the lost record count is counted here
    input  matrix_summary_t                                       i_summary,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [      N_COUNTERS-1:0][COUNTER_W-1:0] o_counters
);

  localparam int unsigned CTRL_W = 7;
  localparam int unsigned INJ_DELAY_W = 8;
  localparam int unsigned INJ_PHASE_W = 4;
  localparam int unsigned INJ_W = INJ_DELAY_W + INJ_PHASE_W;
  localparam int unsigned PIXCTRL_W = COL_W + 1;
  localparam int unsigned TMR_REGS = 6;
  localparam int unsigned TMR_COUNT_W = $clog2(TMR_REGS + 1);
  localparam int unsigned INCR_W = EVENT_COUNT_W;
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] ANSWER_CYCLES = 2'd3;
  localparam latency_t LATENCY_RESET =
      latency_t'((MAX_LATENCY < DEFAULT_LATENCY) ? MAX_LATENCY : DEFAULT_LATENCY);
  localparam logic [CTRL_W-1:0] CTRL_RESET = CTRL_W'(N_LANES - 1);
  localparam logic [REG_DATA_W-1:0] SERVICE_RATIO_RESET = REG_DATA_W'(64);
  localparam logic [INJ_W-1:0] INJ_RESET = 12'h010;

  if (MAX_LATENCY > LATENCY_LIMIT) begin : g_bad_latency
    $error("sgr_config: MAX_LATENCY %0d is above %0d", MAX_LATENCY, LATENCY_LIMIT);
  end

  // Index of each TMR register in the correction vector
  localparam int unsigned TMR_LATENCY = 0;
  localparam int unsigned TMR_CTRL = 1;
  localparam int unsigned TMR_SERVICE = 2;
  localparam int unsigned TMR_INJ = 3;
  localparam int unsigned TMR_SELFTRIG = 4;
  localparam int unsigned TMR_PIXCTRL = 5;

  // Register command decode
  logic write;
  logic read;
  reg_addr_e addr;
  logic addr_counter;
  logic read_defined;
  logic write_tmr;
  logic wr_latency;
  logic wr_ctrl;
  logic wr_service;
  logic wr_inj;
  logic wr_selftrig;
  logic wr_pixctrl;
  logic wr_pixdata;
  logic rd_pixdata;
  logic pix_busy;
  logic pix_start_write;
  logic pix_start_read;
  logic pix_load;
  logic pix_capture;
  logic local_error;

  // Register values
  latency_t latency;
  logic [CTRL_W-1:0] ctrl_bits;
  reg_data_t service_ratio;
  logic [INJ_W-1:0] inj_bits;
  logic [SELFTRIG_TABLE_W-1:0] selftrig;
  logic [PIXCTRL_W-1:0] pixctrl_bits;
  pixcfg_ctrl_t pixctrl;
  logic [TMR_REGS-1:0] correct;
  logic [TMR_REGS-1:0] correct_r;
  logic [TMR_COUNT_W-1:0] correct_count;
  reg_data_t status;
  logic reject_sticky_r;

  // Latency handshake
  logic latency_wr_valid_r;
  latency_t latency_wr_data_r;
  logic [WAIT_W-1:0] latency_wait_r;
  logic latency_pending;
  logic latency_accept;
  logic latency_reject;

  // Replies
  logic reply_valid_r;
  reply_t reply_r;
  reg_data_t read_data;
  logic pix_read_valid;
  reg_data_t pix_read_data;
  logic pix_reply_held_r;
  reg_data_t pix_reply_data_r;

  // Counters
  logic [N_COUNTERS-1:0][INCR_W-1:0] incr;
  logic [N_COUNTERS-1:0][COUNTER_W-1:0] counters;
  logic error_r;

  assign write = i_reg_cmd.wr_valid;
  assign read = i_reg_cmd.rd_valid;
  assign addr = reg_addr_e'(i_reg_cmd.addr);
  assign addr_counter = (i_reg_cmd.addr >= REG_ADDR_W'(COUNTER_BASE)) &&
      (i_reg_cmd.addr < REG_ADDR_W'(COUNTER_BASE + N_COUNTERS));
  assign latency_pending = (latency_wait_r != '0);

  // Address checks
  always_comb begin
    read_defined = addr_counter;
    wr_latency = 1'b0;
    wr_ctrl = 1'b0;
    wr_service = 1'b0;
    wr_inj = 1'b0;
    wr_selftrig = 1'b0;
    wr_pixctrl = 1'b0;
    wr_pixdata = 1'b0;
    rd_pixdata = 1'b0;
    case (addr)
      REG_CHIP_ID, REG_STATUS: read_defined = 1'b1;
      REG_LATENCY: begin
        read_defined = 1'b1;
        wr_latency   = write;
      end
      REG_CTRL: begin
        read_defined = 1'b1;
        wr_ctrl = write;
      end
      REG_SERVICE_RATIO: begin
        read_defined = 1'b1;
        wr_service   = write;
      end
      REG_INJ_CONF: begin
        read_defined = 1'b1;
        wr_inj = write;
      end
      REG_SELFTRIG: begin
        read_defined = 1'b1;
        wr_selftrig  = write;
      end
      REG_PIXCFG_CTRL: begin
        read_defined = 1'b1;
        wr_pixctrl   = write;
      end
      REG_PIXCFG_DATA: begin
        read_defined = 1'b1;
        wr_pixdata   = write;
        rd_pixdata   = read;
      end
      default: ;
    endcase
    write_tmr = wr_latency || wr_ctrl || wr_service || wr_inj || wr_selftrig || wr_pixctrl;
  end

  // Accepted pixel configuration commands
  always_comb begin
    pix_start_write = wr_pixdata && !pix_busy;
    pix_start_read = rd_pixdata && !pix_busy;
    pix_load = i_gpulse_valid && i_gpulse_targets[GPULSE_PIXCFG_LOAD] && !pix_busy;
    pix_capture = i_gpulse_valid && i_gpulse_targets[GPULSE_PIXCFG_CAPTURE] && !pix_busy;
  end

  // Command errors found here
  always_comb begin
    local_error = 1'b0;
    if (write && !write_tmr && !wr_pixdata) begin
      local_error = 1'b1;
    end
    if (read && !read_defined) begin
      local_error = 1'b1;
    end
    if ((wr_pixdata || rd_pixdata) && pix_busy) begin
      local_error = 1'b1;
    end
    if (wr_latency && latency_pending) begin
      local_error = 1'b1;
    end
    if (i_gpulse_valid && pix_busy &&
        (i_gpulse_targets[GPULSE_PIXCFG_LOAD] || i_gpulse_targets[GPULSE_PIXCFG_CAPTURE])) begin
      local_error = 1'b1;
    end
  end

  // Latency write handshake
  assign latency_accept = latency_pending && i_latency_wr_accept;
  assign latency_reject = latency_pending && i_latency_wr_reject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_wr_valid_r <= 1'b0;
      latency_wr_data_r <= '0;
      latency_wait_r <= '0;
    end else begin
      latency_wr_valid_r <= wr_latency && !latency_pending;
      if (wr_latency && !latency_pending) begin
        latency_wr_data_r <= i_reg_cmd.data[LATENCY_W-1:0];
        latency_wait_r <= ANSWER_CYCLES;
      end else if (latency_accept || latency_reject) begin
        latency_wait_r <= '0;
      end else if (latency_pending && !latency_wr_valid_r) begin
        latency_wait_r <= latency_wait_r - 1'b1;
      end
    end
  end

  // Triple-redundant registers
  sgr_tmr_reg #(
      .WIDTH      (LATENCY_W),
      .RESET_VALUE(LATENCY_RESET)
  ) u_latency (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (latency_accept),
      .i_data   (latency_wr_data_r),
      .o_data   (latency),
      .o_correct(correct[TMR_LATENCY])
  );

  sgr_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE(CTRL_RESET)
  ) u_ctrl (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_ctrl),
      .i_data   (i_reg_cmd.data[CTRL_W-1:0]),
      .o_data   (ctrl_bits),
      .o_correct(correct[TMR_CTRL])
  );

  sgr_tmr_reg #(
      .WIDTH      (REG_DATA_W),
      .RESET_VALUE(SERVICE_RATIO_RESET)
  ) u_service_ratio (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_service),
      .i_data   (i_reg_cmd.data),
      .o_data   (service_ratio),
      .o_correct(correct[TMR_SERVICE])
  );

  sgr_tmr_reg #(
      .WIDTH      (INJ_W),
      .RESET_VALUE(INJ_RESET)
  ) u_inj_conf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_inj),
      .i_data   ({i_reg_cmd.data[15:12], i_reg_cmd.data[INJ_DELAY_W-1:0]}),
      .o_data   (inj_bits),
      .o_correct(correct[TMR_INJ])
  );

  sgr_tmr_reg #(
      .WIDTH      (SELFTRIG_TABLE_W),
      .RESET_VALUE('0)
  ) u_selftrig (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_selftrig),
      .i_data   (i_reg_cmd.data[SELFTRIG_TABLE_W-1:0]),
      .o_data   (selftrig),
      .o_correct(correct[TMR_SELFTRIG])
  );

  sgr_tmr_reg #(
      .WIDTH      (PIXCTRL_W),
      .RESET_VALUE('0)
  ) u_pixcfg_ctrl (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_pixctrl),
      .i_data   (i_reg_cmd.data[PIXCTRL_W-1:0]),
      .o_data   (pixctrl_bits),
      .o_correct(correct[TMR_PIXCTRL])
  );

  // Register outputs
  always_comb begin
    o_ctrl = '0;
    o_ctrl[CTRL_W-1:0] = ctrl_bits;
    o_inj_conf = '0;
    o_inj_conf.delay = inj_bits[INJ_DELAY_W-1:0];
    o_inj_conf.phase = inj_bits[INJ_W-1:INJ_DELAY_W];
    pixctrl = '0;
    pixctrl[PIXCTRL_W-1:0] = pixctrl_bits;
  end

  assign o_latency = latency;
  assign o_latency_wr_valid = latency_wr_valid_r;
  assign o_latency_wr_data = latency_wr_data_r;
  assign o_service_ratio = service_ratio;
  assign o_selftrig_table = selftrig;

  // Status
  always_comb begin
    status = '0;
    status[0] = i_locked;
    status[1] = reject_sticky_r;
    status[2] = i_clear_busy;
    status[3] = pix_busy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_sticky_r <= 1'b0;
    end else if (latency_reject) begin
      reject_sticky_r <= 1'b1;
    end else if (i_gpulse_valid && i_gpulse_targets[GPULSE_CLEAR_STATUS]) begin
      reject_sticky_r <= 1'b0;
    end
  end

  // Pixel configuration
  sgr_config_pixcfg #(
      .REGION_COLS(REGION_COLS)
  ) u_pixcfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start_write    (pix_start_write),
      .i_start_read     (pix_start_read),
      .i_data           (i_reg_cmd.data),
      .i_select_all     (pixctrl.all_columns),
      .i_select_col     (pixctrl.column),
      .i_load           (pix_load),
      .i_capture        (pix_capture),
      .o_busy           (pix_busy),
      .o_read_valid     (pix_read_valid),
      .o_read_data      (pix_read_data),
      .o_cfg_shift      (o_cfg_shift),
      .o_cfg_recirculate(o_cfg_recirculate),
      .o_cfg_din        (o_cfg_din),
      .o_cfg_load       (o_cfg_load),
      .o_cfg_capture    (o_cfg_capture),
      .o_cfg_all        (o_cfg_all),
      .o_cfg_col        (o_cfg_col),
      .i_cfg_dout       (i_cfg_dout)
  );

  // Read data
  always_comb begin
    read_data = '0;
    case (addr)
      REG_CHIP_ID: read_data = CHIP_ID;
      REG_LATENCY: read_data[LATENCY_W-1:0] = latency;
      REG_CTRL: read_data = o_ctrl;
      REG_SERVICE_RATIO: read_data = service_ratio;
      REG_INJ_CONF: read_data = o_inj_conf;
      REG_SELFTRIG: read_data[SELFTRIG_TABLE_W-1:0] = selftrig;
      REG_PIXCFG_CTRL: read_data = pixctrl;
      REG_STATUS: read_data = status;
      default: begin
        if (addr_counter) begin
          read_data = counters[i_reg_cmd.addr-REG_ADDR_W'(COUNTER_BASE)];
        end
      end
    endcase
  end

  // Replies. A pixel configuration read that finishes together with an
  // ordinary read is held for one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reply_valid_r <= 1'b0;
      reply_r <= '0;
      pix_reply_held_r <= 1'b0;
      pix_reply_data_r <= '0;
    end else begin
      reply_valid_r <= 1'b0;
      if (read && read_defined && !rd_pixdata) begin
        reply_valid_r <= 1'b1;
        reply_r.addr  <= i_reg_cmd.addr;
        reply_r.data  <= read_data;
      end else if (pix_reply_held_r) begin
        reply_valid_r <= 1'b1;
        reply_r.addr  <= REG_PIXCFG_DATA;
        reply_r.data  <= pix_reply_data_r;
      end else if (pix_read_valid) begin
        reply_valid_r <= 1'b1;
        reply_r.addr  <= REG_PIXCFG_DATA;
        reply_r.data  <= pix_read_data;
      end

      if (pix_read_valid) begin
        pix_reply_data_r <= pix_read_data;
      end
      if (pix_read_valid && read && read_defined && !rd_pixdata) begin
        pix_reply_held_r <= 1'b1;
      end else if (!(read && read_defined && !rd_pixdata)) begin
        pix_reply_held_r <= 1'b0;
      end
    end
  end

  assign o_reply_valid = reply_valid_r;
  assign o_reply = reply_r;

  // Counter increments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correct_r <= '0;
      error_r   <= 1'b0;
    end else begin
      correct_r <= correct;
      error_r   <= local_error;
    end
  end

  always_comb begin
    correct_count = '0;
    for (int unsigned i = 0; i < TMR_REGS; i++) begin
      correct_count = correct_count + TMR_COUNT_W'(correct_r[i]);
    end
  end

  always_comb begin
    incr = '0;
    incr[CNT_TRIGGERS] = INCR_W'(i_cnt_trigger);
    incr[CNT_DROPPED] = INCR_W'(i_cnt_dropped);
    incr[CNT_LOST] = INCR_W'(i_cnt_lost);
    incr[CNT_INCOMPLETE] = INCR_W'(i_cnt_incomplete);
    incr[CNT_LOST_RECORDS] = i_summary_valid ? i_summary.overflows : '0;
    incr[CNT_TRUNCATED] = INCR_W'(i_cnt_truncated);
    incr[CNT_CMD_ERRORS] = INCR_W'(i_cnt_cmd_error) + INCR_W'(error_r);
    incr[CNT_LOCK_LOSSES] = INCR_W'(i_cnt_lock_loss);
    incr[CNT_TMR_CORRECTIONS] = INCR_W'(correct_count);
    incr[CNT_STROBE_ERRORS] = INCR_W'(i_cnt_strobe_error);
    incr[CNT_LATENCY_REJECTS] = INCR_W'(latency_reject);
    incr[CNT_INTERNAL_ERRORS] = INCR_W'(i_cnt_internal_error) + INCR_W'(i_cnt_cluster_error);
    incr[CNT_REPLY_DROPS] = INCR_W'(i_reply_drop);
  end

  sgr_config_counters #(
      .COUNTERS(N_COUNTERS),
      .INCR_W  (INCR_W)
  ) u_counters (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_gpulse_valid && i_gpulse_targets[GPULSE_CLEAR_COUNTERS]),
      .i_incr    (incr),
      .o_counters(counters)
  );

  assign o_counters = counters;

  // Assertions
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
  a_latency_answer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_latency_wr_accept || i_latency_wr_reject) |-> latency_pending);
  a_latency_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_latency_wr_accept && i_latency_wr_reject));
  a_latency_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_latency_wr_valid |-> ##[0:2] (i_latency_wr_accept || i_latency_wr_reject));
  a_latency_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) latency >= LATENCY_W'(MIN_LATENCY));
  if (MAX_LATENCY < (1 << LATENCY_W) - 1) begin : g_latency_max
    a_latency_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) latency <= LATENCY_W'(MAX_LATENCY));
  end
  a_reply_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reply_valid |-> (o_reply.addr <= REG_STATUS) || (o_reply.addr >= REG_ADDR_W'(COUNTER_BASE) &&
    o_reply.addr < REG_ADDR_W'(COUNTER_BASE + N_COUNTERS)));
  a_held_reply_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pix_reply_held_r |=> !pix_reply_held_r);
  a_status_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status[15:4] == '0);
`endif

endmodule
