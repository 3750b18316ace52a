// Reset delay line of a fixed number of register stages
module sgr_column_delay #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    // A zero-stage line is a wire and leaves the clock and reset unused
    input  logic             i_clk,
    input  logic             i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (STAGES == 0) begin : g_wire
    assign o_data = i_data;
  end else begin : g_stages
    logic [STAGES-1:0][WIDTH-1:0] stage_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r <= '0;
      end else begin
        stage_r[0] <= i_data;
        for (int unsigned i = 1; i < STAGES; i++) begin
          stage_r[i] <= stage_r[i-1];
        end
      end
    end

    assign o_data = stage_r[STAGES-1];
  end

  // Assertions
`ifndef SYNTHESIS
  if (STAGES > 0) begin : g_check
    a_first_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 g_stages.stage_r[0] == $past(
        i_data
    ));
  end
`endif

endmodule
