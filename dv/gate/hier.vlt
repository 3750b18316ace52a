`verilator_config

// Netlist blocks built once each by Verilator and shared by their instances
hier_block -module "sgr_region"
hier_block -module "sgr_column"
hier_block -module "sgr_ttc"
hier_block -module "sgr_event_builder"
hier_block -module "sgr_hit_encoder"
hier_block -module "sgr_framer"
