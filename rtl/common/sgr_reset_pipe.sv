// Register stages that carry the synchronized reset to the flops it drives
module sgr_reset_pipe #(
    parameter int unsigned STAGES = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // A pipe of no stages is a wire and leaves the clock unused
    input  logic i_clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic i_rst_n,
    output logic o_rst_n
);

  if (STAGES == 0) begin : g_wire
    assign o_rst_n = i_rst_n;
  end else begin : g_stages
    logic [STAGES-1:0] stage_r;

    // Pipes that leave one synchronizer have equal stages, which synthesis
    // would merge into one flop driving every unit, so the stages are kept.
    (* keep *)
    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_rst_n;
      for (int unsigned i = 1; i < STAGES; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end

    assign o_rst_n = stage_r[STAGES-1];
  end

  // Assertions
`ifndef SYNTHESIS
  if (STAGES > 0) begin : g_check
    a_fixed_delay :
    assert property (@(posedge i_clk) ##STAGES o_rst_n == $past(i_rst_n, STAGES));
  end
`endif

endmodule
