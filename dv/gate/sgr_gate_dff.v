// Flop model for the Verilator build of the netlist, for its one flop cell
//
// The PDK model updates its state with a blocking UDP assignment. Verilator
// then orders a flop that reads another flop's output after that flop has
// already been updated at the same edge, and it also evaluates some flops in
// its active region ahead of the rest, so register stages silently merge. We
// use a plain nonblocking flop instead. Icarus keeps the PDK model.
`timescale 1ns / 10ps
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
