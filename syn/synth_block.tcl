# Yosys synthesis of one block to ASAP7 cells at the slow corner
yosys -import
source syn/asap7.tcl

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

set slang_args [list --top $top -f rtl/sgr_top.f -D SYNTHESIS]
foreach param [split $::env(SYN_PARAMS) ","] {
  if {$param ne "-"} {
    lappend slang_args -G $param
  }
}
foreach box [split $::env(SYN_BOXES) ","] {
  if {$box ne "-"} {
    lappend slang_args --blackboxed-module $box
  }
}
if {$::env(SYN_RAM_MACROS)} {
  lappend slang_args -D SGR_RAM_MACROS
}

# Cells and macros as black boxes, then the RTL
foreach lib [concat $liberty_files $macro_liberty_files] {
  read_liberty -lib -overwrite $lib
}
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $top

# Kept children stay instances, everything else is flattened
synth -top $top -flatten
map_asap7 $out/abc.constr
splitnets
opt_clean -purge
insbuf -buf {*}$buffer_cell
check -assert -mapped

set liberty_args {}
foreach lib [concat $liberty_files $macro_liberty_files] {
  lappend liberty_args -liberty $lib
}
tee -o $out/stat.txt stat {*}$liberty_args
if {[info exists ::env(SYN_NETLIST_NAME)]} {
  yosys rename $top $::env(SYN_NETLIST_NAME)
}
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
