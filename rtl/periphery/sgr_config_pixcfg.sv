// Pixel configuration access engine. A PIXCFG_DATA write shifts 16 bits into
// the chosen column chains and a read shifts one column 16 times with the top
// bit fed back, collecting the bits that leave. Shifts are spaced by at least
// PIXCFG_READ_PERIOD cycles, and the top bit is sampled in the cycle before
// each shift, once the matrix has had time to settle.
module sgr_config_pixcfg
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start_write,
    input  logic                        i_start_read,
    input  reg_data_t                   i_data,
    input  logic                        i_select_all,
    input  logic      [      COL_W-1:0] i_select_col,
    input  logic                        i_load,
    input  logic                        i_capture,
    output logic                        o_busy,
    output logic                        o_read_valid,
    output reg_data_t                   o_read_data,
    output logic                        o_cfg_shift,
    output logic                        o_cfg_recirculate,
    output logic                        o_cfg_din,
    output logic                        o_cfg_load,
    output logic                        o_cfg_capture,
    output logic                        o_cfg_all,
    output logic      [      COL_W-1:0] o_cfg_col,
    input  logic      [REGION_COLS-1:0] i_cfg_dout
);

  localparam int unsigned SPACING_W = $clog2(PIXCFG_READ_PERIOD);
  localparam logic [SPACING_W-1:0] SAMPLE_AT = SPACING_W'(PIXCFG_READ_PERIOD - 2);
  localparam int unsigned BIT_COUNT_W = $clog2(REG_DATA_W);
  localparam int unsigned COL_INDEX_W = (REGION_COLS > 1) ? $clog2(REGION_COLS) : 1;

  typedef enum logic [1:0] {
    PIX_IDLE,
    PIX_WRITE,
    PIX_READ
  } pix_state_e;

  pix_state_e state_r;
  pix_state_e state_nxt;
  logic [BIT_COUNT_W-1:0] bit_count_r;
  reg_data_t data_r;
  logic [SPACING_W-1:0] since_r;
  logic top_bit_r;
  logic step;
  logic last_step;

  logic shift_r;
  logic recirculate_r;
  logic din_r;
  logic load_r;
  logic capture_r;
  logic all_r;
  logic [COL_W-1:0] col_r;
  logic read_valid_r;

  // Top bit of the selected column, registered to cut the column mux off the
  // engine path; the sample then lags the port by one cycle, well inside the
  // settled window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_bit_r <= 1'b0;
    end else if (int'(col_r) < REGION_COLS) begin
      top_bit_r <= i_cfg_dout[col_r[COL_INDEX_W-1:0]];
    end else begin
      top_bit_r <= 1'b0;
    end
  end

  // One step per shift: sample, then shift in the next cycle
  assign step = (state_r != PIX_IDLE) && !shift_r && (since_r >= SAMPLE_AT);
  assign last_step = step && (bit_count_r == BIT_COUNT_W'(REG_DATA_W - 1));

  always_comb begin
    state_nxt = state_r;
    if (state_r == PIX_IDLE) begin
      if (i_start_write) begin
        state_nxt = PIX_WRITE;
      end else if (i_start_read) begin
        state_nxt = PIX_READ;
      end
    end else if (last_step) begin
      state_nxt = PIX_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PIX_IDLE;
      bit_count_r <= '0;
      data_r <= '0;
      since_r <= '0;
      shift_r <= 1'b0;
      recirculate_r <= 1'b0;
      din_r <= 1'b0;
      load_r <= 1'b0;
      capture_r <= 1'b0;
      all_r <= 1'b0;
      col_r <= '0;
      read_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      shift_r <= step;
      load_r <= i_load && (state_r == PIX_IDLE);
      capture_r <= i_capture && (state_r == PIX_IDLE);
      read_valid_r <= last_step && (state_r == PIX_READ);

      // Spacing since the last shift or capture at the matrix input. A new
      // access also waits one cycle so that top_bit_r follows its column.
      if (shift_r || capture_r) begin
        since_r <= '0;
      end else if ((state_r == PIX_IDLE) && (i_start_write || i_start_read) &&
                   (since_r >= SAMPLE_AT)) begin
        since_r <= SAMPLE_AT - 1'b1;
      end else if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end

      // Access start
      if ((state_r == PIX_IDLE) && (i_start_write || i_start_read)) begin
        bit_count_r <= '0;
        data_r <= i_start_write ? i_data : '0;
        all_r <= i_start_write && i_select_all;
        col_r <= i_select_col;
        recirculate_r <= !i_start_write;
        din_r <= 1'b0;
      end

      // Shift step: the write sends bit 15 first, the read collects the
      // leaving bits from bit 0 upwards so the first ends in bit 15
      if (step) begin
        bit_count_r <= bit_count_r + 1'b1;
        din_r <= (state_r == PIX_WRITE) && data_r[REG_DATA_W-1];
        data_r <= {data_r[REG_DATA_W-2:0], (state_r == PIX_READ) && top_bit_r};
      end
    end
  end

  assign o_busy = (state_r != PIX_IDLE);
  assign o_read_valid = read_valid_r;
  assign o_read_data = data_r;
  assign o_cfg_shift = shift_r;
  assign o_cfg_recirculate = recirculate_r;
  assign o_cfg_din = din_r;
  assign o_cfg_load = load_r;
  assign o_cfg_capture = capture_r;
  assign o_cfg_all = all_r;
  assign o_cfg_col = col_r;

  // Assertions
`ifndef SYNTHESIS
  a_shift_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_shift |=> !o_cfg_shift [* (PIXCFG_READ_PERIOD - 1)]);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start_write || i_start_read || i_load || i_capture) |-> !o_busy);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start_write && i_start_read));
  a_sixteen_shifts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_step |-> bit_count_r == BIT_COUNT_W'(REG_DATA_W - 1));
  a_reply_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid |-> o_cfg_shift && o_cfg_recirculate);
  a_no_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cfg_load || o_cfg_capture) |-> !o_cfg_shift);
`endif

endmodule
