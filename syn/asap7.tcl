# ASAP7 slow-corner setup shared by the Yosys and OpenSTA scripts

# Core clock, 360 MHz, with the period of 2,777.8 ps rounded down
set clock_period 2777

# NLDM libraries of the platform's WC corner, RVT cells
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set liberty_files {}
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
  SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  set path $lib_dir/asap7sc7p5t_$name
  if {![file isfile $path]} {
    error "missing library $path"
  }
  lappend liberty_files $path
}
set dff_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Register file macro of the cluster builder's record store. Its library has
# a single typical corner, which we time with the slow-corner cells.
set macro_liberty_files [list $lib_dir/fakeregfile_64x64.lib]
foreach path $macro_liberty_files {
  if {![file isfile $path]} {
    error "missing library $path"
  }
}

# Cells the platform excludes, and its synthesis driver, load and tie cells
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set driver_cell BUFx2_ASAP7_75t_R
set driver_load 3.898
set tiehi_cell {TIEHIx1_ASAP7_75t_R H}
set tielo_cell {TIELOx1_ASAP7_75t_R L}
set buffer_cell {BUFx2_ASAP7_75t_R A Y}

# Yosys: map a coarse-synthesized design to cells, logic for delay
proc map_asap7 {constraint_file} {
  global liberty_files dff_liberty dont_use_cells driver_cell driver_load clock_period
  global tiehi_cell tielo_cell
  set liberty_args {}
  foreach lib $liberty_files {
    lappend liberty_args -liberty $lib
  }
  set dont_use_args {}
  foreach cell $dont_use_cells {
    lappend dont_use_args -dont_use $cell
  }
  dfflibmap -liberty $dff_liberty {*}$dont_use_args
  opt
  yosys rename -wire -suffix _reg t:DFF*
  setundef -zero
  set constraints [open $constraint_file w]
  puts $constraints "set_driving_cell $driver_cell"
  puts $constraints "set_load $driver_load"
  close $constraints
  abc -D $clock_period {*}$liberty_args {*}$dont_use_args -constr $constraint_file
  opt_clean
  hilomap -singleton -hicell {*}$tiehi_cell -locell {*}$tielo_cell
  check -assert -mapped
}
