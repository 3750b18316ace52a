`verilator_config

// Large builds (make lint-full)
hier_block -module "sgr_column"

// The column's own run takes a module name made from its parameters
// (sgr_column_6), not the name of its file.
lint_off -rule DECLFILENAME -file "*rtl/matrix/sgr_column.sv" -match "*MODULE name: 'sgr_column_*"

// The parameters module is named for the hierarchical build, not after its
// file.
lint_off -rule DECLFILENAME -file "*dv/tests/hier_params.v"

// A run whose top is a unit (the column's own run of make lint-full and the
// cluster builder's of make lint) reads every package, and neither unit uses
// the command decoder's symbol table.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sgr_symbol_pkg.sv" -match "*'SYMBOL_TABLE'*"
