# Record store on the left and cluster table on the right, both centred
# vertically and kept off the core edge
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set edge_gap $::env(SGR_MACRO_EDGE_GAP)

set placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {$name ne "sgr_cluster_store" && $name ne "sgr_cluster_table"} {
    continue
  }
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$height + 2 * $edge_gap > $core_top - $core_bottom} {
    error "core height [expr {$core_top - $core_bottom}] um is too small for $name"
  }
  set y [expr {($core_bottom + $core_top - $height) / 2.0}]
  if {$name eq "sgr_cluster_store"} {
    set x [expr {$core_left + $edge_gap}]
  } else {
    set x [expr {$core_right - $edge_gap - $width}]
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr placed
}

if {$placed != $::env(SGR_MACRO_COUNT)} {
  error "placed $placed macros, the cluster builder has $::env(SGR_MACRO_COUNT)"
}
