`verilator_config

// Every unit that holds flops is a hierarchical block, so Verilator builds it
// once and its outputs change after the clock edge as in the RTL. The PDK flop
// models update in the active region, so a netlist flop beside a block in the
// same model races the block's inputs at the clock edge.
hier_block -module "sgr_reset_sync"
hier_block -module "sgr_timing"
hier_block -module "sgr_cmd_decoder"
hier_block -module "sgr_ttc"
hier_block -module "sgr_inject"
hier_block -module "sgr_config"
hier_block -module "sgr_matrix"
hier_block -module "sgr_event_builder"
hier_block -module "sgr_hit_encoder"
hier_block -module "sgr_framer"
