# Block constraints at the slow corner, in picoseconds

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Port budgets. A port that meets a flop of the neighbouring unit gets
# BOUNDARY_DELAY on the far side, which covers the flop's clock-to-output or
# setup time and the wire between units. A port whose signal passes through
# logic in the neighbour gets the larger delay listed in the port delay file.
set boundary_delay $::env(SYN_BOUNDARY_DELAY)
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay $boundary_delay -clock core_clk $data_inputs
set_output_delay $boundary_delay -clock core_clk [all_outputs]

# The reset is a data input like any other. Each block's i_rst_n is driven by
# a reset stage in its parent, and synthesis buffers the net behind it.
set_driving_cell -lib_cell $driver_cell $data_inputs
set_load $driver_load [all_outputs]

set delay_file [open syn/port_delays r]
while {[gets $delay_file line] >= 0} {
  if {[regexp {^\s*(#|$)} $line]} {
    continue
  }
  if {![regexp {^(\S+)\s+(\S+)\s+(input|output)\s+([0-9]+)$} $line -> block pattern kind delay]} {
    error "port_delays: cannot parse '$line'"
  }
  if {$block ne $::env(SYN_TOP)} {
    continue
  }
  set ports [get_ports $pattern]
  if {[llength $ports] == 0} {
    error "port_delays: no port $pattern on $block"
  }
  if {$kind eq "input"} {
    set_input_delay $delay -clock core_clk $ports
  } else {
    set_output_delay $delay -clock core_clk $ports
  }
}
close $delay_file
