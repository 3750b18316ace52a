# Block power grid of the record store, with its register files on the M5 stripes
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

define_pdn_grid -name {register_files} -voltage_domains {CORE} -macro \
  -cells {fakeregfile_64x64} -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {register_files} -layers {M4 M5}
