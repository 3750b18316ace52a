// Ports of the ASAP7 fakeregfile_64x64 register file (64 x 64, 1R1W), as its
// liberty view names them. Lint and elaboration read this as a black box
// where SGR_RAM_MACROS is defined, and the layout takes the macro itself.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
(* blackbox *)
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
