`verilator_config

// Line coverage of the testbench and the reference model costs build and run
// time and is not reported, so it is turned off. Cover properties and
// covergroups in these files stay in.
coverage_off -file "dv/*"
