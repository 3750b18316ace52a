# OpenSTA timing of one synthesized block at the slow corner
source syn/asap7.tcl
suppress_msg 1212

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

foreach lib [concat $liberty_files $macro_liberty_files $::env(SYN_MODELS)] {
  read_liberty $lib
}
read_verilog $out/sta_netlist.v
link_design $top
source syn/constraints.sdc

# Every path must be constrained
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/timing.rpt
report_checks -path_delay min -digits 1 > $out/hold.rpt

# One line per path for the report: slack, depth, start, end
proc logic_depth {path_end} {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

set summary [open $out/paths.txt w]
puts $summary "period $clock_period"
set path_ends [find_timing_paths -path_delay max -group_path_count 5 -endpoint_path_count 1]
if {[llength $path_ends] == 0} {
  error "no constrained path in $top"
}
foreach path_end $path_ends {
  puts $summary [format "path %.1f %d %s %s" [get_property $path_end slack] \
    [logic_depth $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $summary

# Abstract for the parent block
write_timing_model -library_name ${top}_model -cell_name $top $out/model.lib

# Arrival and required times at the pins of kept children, for their port budgets
if {$::env(SYN_MODELS) ne ""} {
  set budgets [open $out/budgets.txt w]
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                      -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set points [get_property $path_end points]
    set start [get_property [lindex $points 0] pin]
    set end [get_property [lindex $points end] pin]
    set arrival [get_property [lindex $points end] arrival]
    set required [expr {[get_property $path_end slack] + $arrival}]
    set start_arrival [get_property [lindex $points 0] arrival]
    foreach {kind pin} [list output $start input $end] {
      if {[get_property $pin is_port]} {
        continue
      }
      set cell [get_property [get_cells -of_objects $pin] ref_name]
      set port [get_property $pin lib_pin_name]
      if {$kind eq "input"} {
        puts $budgets [format "input %s %s %.1f" $cell $port $arrival]
      } else {
        puts $budgets [format "output %s %s %.1f" $cell $port \
          [expr {$clock_period - $required + $arrival - $start_arrival}]]
      }
    }
  }
  close $budgets
}
