# ASAP7 netlists of sgr_config for the TMR upset test, and a check that no flow merges the copies
yosys -import
source syn/asap7.tcl

set params {-G REGION_COLS=96 -G REGION_ROWS=80 -G N_LANES=4 -G MAX_LATENCY=511}
set out build/tmrnet
file mkdir $out

# Register instance and width of every TMR register
set tmr_regs {
  u_latency 9
  u_ctrl 7
  u_service_ratio 16
  u_inj_conf 12
  u_selftrig 16
  u_pixcfg_ctrl 8
}

proc read_config {} {
  global params liberty_files
  design -reset
  foreach lib $liberty_files {
    read_liberty -lib -overwrite $lib
  }
  read_slang --top sgr_config -f rtl/sgr_top.f -D SYNTHESIS {*}$params
  setattr -unset init
  hierarchy -check -top sgr_config
}

# Every bit of every copy must keep a cell flop of its own. A merged copy
# leaves its register name as an alias of the surviving flop, so the count
# of distinct flops behind the three copies drops below three per bit.
proc check_copies {label} {
  global tmr_regs
  foreach {instance width} $tmr_regs {
    set flops [expr {3 * $width}]
    puts "$label: $instance needs $flops copy flops"
    select -assert-count $flops w:$instance.copy?_r %ci1:+\[Q\] t:DFF*_ASAP7_75t_R %i
  }
}

# Flow as in make synth
read_config
synth -top sgr_config -flatten
map_asap7 $out/abc_flow.constr
check_copies flow
write_verilog -noattr $out/sgr_config_syn.v

# Aggressive merging before mapping
read_config
synth -top sgr_config -flatten
opt -full
opt_merge -share_all
map_asap7 $out/abc_merge.constr
opt_merge -share_all
check_copies merge
yosys rename sgr_config sgr_config_merge
write_verilog -noattr $out/sgr_config_merge.v
