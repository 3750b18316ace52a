// Frame scheduler. At each lane slot it fills the frames of lanes 0 up to
// N_LANES-1, one lane per cycle, so logical frames are decided in order and
// each FIFO is popped at most once a cycle. It keeps the lane slot count for
// the alignment slots, the service ratio count and the counter rotation.
// The hold is taken once per slot, so a held slot is idle on every lane.
module sgr_framer_sched
  import sgr_pkg::*;
#(
    parameter int unsigned N_LANES = 4
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_build,
    input  logic       [           1:0]                i_active_lanes_m1,
    input  logic                                       i_hold,
    input  logic       [REG_DATA_W-1:0]                i_service_ratio,
    input  logic                                       i_word_valid,
    input  link_word_t                                 i_word,
    output logic                                       o_word_pop,
    input  logic                                       i_reply_valid,
    input  reply_t                                     i_reply,
    output logic                                       o_reply_pop,
    input  logic       [N_COUNTERS-1:0][COUNTER_W-1:0] i_counters,
    output logic       [   N_LANES-1:0][   WORD_W+1:0] o_frames
);

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned FRAME_W = SYNC_W + WORD_W;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned LANE_SLOT_W = $clog2(ALIGN_INTERVAL);
  localparam int unsigned COUNTER_INDEX_W = $clog2(N_COUNTERS);
  localparam int unsigned MIN_RATIO = 4;
  localparam logic [FRAME_W-1:0] IDLE_FRAME = {SYNC_CTRL, CTRL_IDLE, (WORD_W - 2)'(0)};
  localparam logic [FRAME_W-1:0] ALIGN_FRAME = {SYNC_CTRL, CTRL_ALIGN, (WORD_W - 2)'(0)};

  logic busy_r;
  logic hold_r;
  logic [LANE_W-1:0] lane_r;
  logic [1:0] active_m1_r;
  logic align_r;
  logic [LANE_SLOT_W-1:0] slot_r;
  logic service_enable_r;
  logic [REG_DATA_W-1:0] service_last_r;
  logic [REG_DATA_W-1:0] service_count_r;
  logic [COUNTER_INDEX_W-1:0] counter_index_r;
  logic [N_LANES-1:0][FRAME_W-1:0] frames_r;

  logic last_lane;
  logic lane_active;
  logic service_due;
  logic counted;
  logic counter_sent;
  logic [FRAME_W-1:0] frame;
  reg_addr_t counter_addr;
  reg_data_t counter_value;

  assign last_lane = (lane_r == LANE_W'(N_LANES - 1));
  assign lane_active = (lane_r <= active_m1_r);
  assign service_due = service_enable_r && (service_count_r >= service_last_r);
  assign counter_addr = reg_addr_t'(COUNTER_BASE) + reg_addr_t'(counter_index_r);
  assign counter_value = i_counters[counter_index_r];

  // Frame decision
  always_comb begin
    frame = IDLE_FRAME;
    o_word_pop = 1'b0;
    o_reply_pop = 1'b0;
    counted = 1'b0;
    counter_sent = 1'b0;
    if (busy_r && lane_active) begin
      if (align_r) begin
        frame = ALIGN_FRAME;
      end else if (!hold_r) begin
        counted = 1'b1;
        if (service_due && i_reply_valid) begin
          frame = {SYNC_CTRL, service_word(1'b1, i_reply.addr, i_reply.data)};
          o_reply_pop = 1'b1;
        end else if (service_due) begin
          frame = {SYNC_CTRL, service_word(1'b0, counter_addr, counter_value)};
          counter_sent = 1'b1;
        end else if (i_word_valid) begin
          frame = {(i_word.control ? SYNC_CTRL : SYNC_DATA), i_word.word};
          o_word_pop = 1'b1;
        end else if (i_reply_valid) begin
          frame = {SYNC_CTRL, service_word(1'b1, i_reply.addr, i_reply.data)};
          o_reply_pop = 1'b1;
        end
      end
    end
  end

  // Slot sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      hold_r <= 1'b0;
      lane_r <= '0;
      active_m1_r <= '0;
      align_r <= 1'b0;
      slot_r <= '0;
    end else if (i_build) begin
      busy_r <= 1'b1;
      hold_r <= i_hold;
      lane_r <= '0;
      active_m1_r <= i_active_lanes_m1;
      align_r <= (slot_r == '0);
      slot_r <= slot_r + 1'b1;
    end else if (busy_r) begin
      busy_r <= !last_lane;
      lane_r <= lane_r + 1'b1;
    end
  end

  // Service ratio and counter rotation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      service_enable_r <= 1'b0;
      service_last_r   <= '0;
      service_count_r  <= '0;
      counter_index_r  <= '0;
    end else begin
      service_enable_r <= (i_service_ratio != '0);
      service_last_r <= (i_service_ratio < REG_DATA_W'(MIN_RATIO)) ?
          REG_DATA_W'(MIN_RATIO - 1) : i_service_ratio - 1'b1;
      if (counted) begin
        service_count_r <= service_due ? '0 : service_count_r + 1'b1;
      end
      if (counter_sent) begin
        counter_index_r <= (counter_index_r == COUNTER_INDEX_W'(N_COUNTERS - 1)) ?
            '0 : counter_index_r + 1'b1;
      end
    end
  end

  // Lane frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= {N_LANES{IDLE_FRAME}};
    end else if (busy_r) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        if (lane_r == LANE_W'(lane)) begin
          frames_r[lane] <= frame;
        end
      end
    end
  end

  assign o_frames = frames_r;

  // Assertions
`ifndef SYNTHESIS
  a_build_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_build |-> !busy_r);
  a_word_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_pop |-> i_word_valid);
  a_reply_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reply_pop |-> i_reply_valid);
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_word_pop && o_reply_pop));
  a_counter_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    counter_index_r < COUNTER_INDEX_W'(N_COUNTERS));
  a_lane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> {1'b0, lane_r} < (LANE_W + 1)'(N_LANES));
  a_no_pop_in_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_r |-> !o_word_pop && !o_reply_pop);
  a_no_pop_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> !o_word_pop && !o_reply_pop && !counter_sent && !counted);
  a_hold_whole_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !i_build |=> $stable(hold_r));
`endif

endmodule
