// Proof harness of one column readout with stand-in regions
module sgr_formal_column
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS  = 4,
    parameter int unsigned BUFFER_DEPTH = 4,
    parameter int unsigned MAX_LATENCY  = 63
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input matrix_ctrl_t                                 i_ctrl,
    input logic         [REGION_ROWS*REGION_PIXELS-1:0] i_disc,
    input logic                                         i_ready
);

  // The specification's clear lasts 16 crossings (136 cycles at least). We
  // assume a shorter one, which still outlasts the trigger settling delay.
  localparam int unsigned CLEAR_MIN = 24;

  logic init_r = 1'b1;
  slot_t slot_r;
  logic [4:0] clear_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_ctrl.clear) begin
      clear_cycles_r <= '0;
    end else if (clear_cycles_r != 5'(CLEAR_MIN)) begin
      clear_cycles_r <= clear_cycles_r + 1'b1;
    end
  end

  // Trigger items carry consecutive slots, restarted by a clear
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || i_ctrl.clear) begin
      slot_r <= '0;
    end else if (i_ctrl.bcast.kind == BCAST_TRIGGER) begin
      slot_r <= slot_r + 1'b1;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_clear_length :
  assume property (@(posedge i_clk)
    i_ctrl.clear || clear_cycles_r == '0 || clear_cycles_r == 5'(CLEAR_MIN));
  m_trigger_slot :
  assume property (@(posedge i_clk)
    i_ctrl.bcast.kind != BCAST_TRIGGER || i_ctrl.clear || i_ctrl.bcast.slot == slot_r);

  sgr_column #(
      .REGION_ROWS (REGION_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .MAX_LATENCY (MAX_LATENCY)
  ) u_column (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_index('0),
      .i_ctrl     (i_ctrl),
      .i_disc     (i_disc),
      .o_inject   (),
      .o_cfg_dout (),
      .o_valid    (),
      .o_record   (),
      .i_ready    (i_ready),
      .o_passed   (),
      .o_count    (),
      .o_overflows(),
      .o_hitor    ()
  );

endmodule
