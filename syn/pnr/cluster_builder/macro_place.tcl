# Record store in the lower left and cluster table in the upper right corner
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set edge_gap $::env(SGR_MACRO_EDGE_GAP)

set placed 0
set corners {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {$name ne "sgr_cluster_store" && $name ne "sgr_cluster_table"} {
    continue
  }
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$name eq "sgr_cluster_store"} {
    set x [expr {$core_left + $edge_gap}]
    set y [expr {$core_bottom + $edge_gap}]
  } else {
    set x [expr {$core_right - $edge_gap - $width}]
    set y [expr {$core_top - $edge_gap - $height}]
  }
  lappend corners [list $x $y [expr {$x + $width}] [expr {$y + $height}]]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr placed
}

if {$placed != $::env(SGR_MACRO_COUNT)} {
  error "placed $placed macros, the cluster builder has $::env(SGR_MACRO_COUNT)"
}

# The halos of the two must not overlap
set halo [lindex $::env(MACRO_PLACE_HALO) 0]
lassign [lindex $corners 0] a_left a_bottom a_right a_top
lassign [lindex $corners 1] b_left b_bottom b_right b_top
set gap_x [expr {max($b_left - $a_right, $a_left - $b_right)}]
set gap_y [expr {max($b_bottom - $a_top, $a_bottom - $b_top)}]
if {max($gap_x, $gap_y) < 2 * $halo} {
  error "the core is too small for the store and table"
}
