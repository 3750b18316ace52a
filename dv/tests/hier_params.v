// Passed to every hierarchical build. In release 5.052 the final run puts a
// hierarchical block's library in place of its instances only when a
// parameters file is given, and otherwise builds the block flat without a
// warning. Nothing in this file is used by the design.
module Vhshsgrhierparams;
  typedef logic unused_t;
endmodule

`verilator_config
hier_params -module "Vhshsgrhierparams"
