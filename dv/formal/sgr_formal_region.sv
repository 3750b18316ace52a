// Region stand-in for the column proof. It keeps the region's request and
// record timing and leaves the record contents and everything else free.
module sgr_region
  import sgr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned MAX_LATENCY  = 511,
    parameter int unsigned FINE_W       = 4
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  matrix_ctrl_t                                  i_ctrl,
    input  logic         [REGION_PIXELS-1:0]              i_disc,
    input  hitmap_t                                       i_tdc_hit,
    input  logic         [REGION_PIXELS-1:0][ FINE_W-1:0] i_tdc_code,
    output logic         [REGION_PIXELS-1:0]              o_inject,
    input  slot_t                                         i_read_slot,
    output logic                                          o_req,
    input  logic                                          i_grant,
    output logic                                          o_record_valid,
    output logic         [REGION_PIXELS-1:0][PHASE_W-1:0] o_record_phase,
    output logic         [REGION_PIXELS-1:0][  TOT_W-1:0] o_record_tot,
    output logic         [REGION_PIXELS-1:0][ FINE_W-1:0] o_record_fine,
    output logic                                          o_match,
    output logic                                          o_overflow,
    output logic         [  HITOR_LINES-1:0]              o_hitor,
    input  logic                                          i_cfg_din,
    output logic                                          o_cfg_dout
);

  // Left undriven, so the proof drives them freely in every cycle
  logic raise;
  logic [REGION_PIXELS-1:0] inject;
  logic match;
  logic overflow;
  logic [HITOR_LINES-1:0] hitor;
  logic cfg_dout;
  logic [REGION_PIXELS-1:0][PHASE_W-1:0] read_phase;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] read_tot;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] read_fine;

  logic req_r;
  logic read_r;
  logic read_valid_r;
  logic record_valid_r;
  slot_t read_slot_r;

  // Slot of the last grant, which the harness expects on the record
  slot_t record_slot_r;

  // Record output register, loaded with a free record in the read cycle.
  // The harness reads it too. Each reader of an undriven wire gets a free
  // value of its own in the proof, so the free wires feed this register only.
  logic [REGION_PIXELS-1:0][PHASE_W-1:0] record_phase_r;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] record_tot_r;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] record_fine_r;

  // A request stays up until its grant. Once granted, the region has no
  // other record of that slot, so it stays low until the read slot moves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      read_r <= 1'b0;
      read_valid_r <= 1'b0;
      record_valid_r <= 1'b0;
      read_slot_r <= '0;
      record_slot_r <= '0;
    end else begin
      read_slot_r <= i_read_slot;
      if (i_grant) begin
        record_slot_r <= i_read_slot;
      end
      read_valid_r <= i_grant;
      record_valid_r <= read_valid_r;
      if (i_ctrl.clear || i_grant || i_read_slot != read_slot_r) begin
        req_r <= 1'b0;
      end else if (!read_r && raise) begin
        req_r <= 1'b1;
      end
      if (i_ctrl.clear || i_read_slot != read_slot_r) begin
        read_r <= 1'b0;
      end else if (i_grant) begin
        read_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      record_phase_r <= read_phase;
      record_tot_r   <= read_tot;
      record_fine_r  <= read_fine;
    end
  end

  assign o_req = req_r;
  assign o_record_valid = record_valid_r;
  assign o_record_phase = record_phase_r;
  assign o_record_tot = record_tot_r;
  assign o_record_fine = record_fine_r;
  assign o_inject = inject;
  assign o_match = match;
  assign o_overflow = overflow;
  assign o_hitor = hitor;
  assign o_cfg_dout = cfg_dout;

endmodule
