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

sgr_cover #(
  .N_LANES    (N_LANES),
  .MAX_LATENCY(MAX_LATENCY)
) u_cover (
  .i_clk          (clk),
  .i_rst_n        (rst_n),
  .i_bx_strobe    (bx_strobe),
  .i_cmd_data     (cmd_data),
  .i_cmd_valid    (cmd_valid),
  .i_disc_any     (|disc),
  .i_word_valid   (u_dut.u_framer.i_word_valid),
  .i_word_ready   (u_dut.u_framer.o_word_ready),
  .i_word_control (u_dut.u_framer.i_word.control),
  .i_word         (u_dut.u_framer.i_word.word),
  .i_latency      (cover_latency),
  .i_ctrl         (cover_ctrl),
  .i_service_ratio(cover_service_ratio)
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
// on hits. Then good no-op frames and a global pulse to bit 4 alone, which
// has no effect. Every bad frame must count one command error.
task automatic test_commands();
  int unsigned latency = 100;
  int unsigned first_values[11] = '{0, 5, 16, 17, 18, 19, 20, 21, 22, 23, 24};
  longint start;
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  for (int round = 0; round < 14; round++) begin
    hit_and_trigger(start + 30 * round, latency);
    if (round < 11) begin
      bit [7:0] second = tb_symbol($urandom_range(31)) ^ (8'h01 << $urandom_range(7));
      u_cmd.send_raw(tb_symbol(first_values[round]), second);
    end else if (round == 11) begin
      u_cmd.send_noop();
      u_cmd.send_noop();
    end else begin
      u_cmd.send_gpulse(5'b10000);
    end
    read_reg(5'h16);
  end
  wait_crossing(start + 30 * 14 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_link_clean();
endtask

task automatic run_cover_test(string name);
  case (name)
    "lanes_ratio": test_lanes_ratio();
    "commands": test_commands();
    default: $fatal(1, "FAIL [%s seed %0d]: unknown test %s", setup, seed, name);
  endcase
endtask
