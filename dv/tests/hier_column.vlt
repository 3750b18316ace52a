`verilator_config

// One model of the column, shared by every column instance
hier_block -module "sgr_column"
