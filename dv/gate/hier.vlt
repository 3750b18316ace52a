`verilator_config

// The largest netlist modules are hierarchical blocks, so Verilator builds
// each of them once, the region's for all 16 instances
hier_block -module "sgr_region"
hier_block -module "sgr_column"
hier_block -module "sgr_ttc"
hier_block -module "sgr_event_builder"
hier_block -module "sgr_hit_encoder"
hier_block -module "sgr_framer"
