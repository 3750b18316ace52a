# Register file macros along the left and right core edges
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set halo [lindex $::env(MACRO_PLACE_HALO) 0]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_64x64"} {
    lappend macros $inst
  }
}
if {[llength $macros] != $::env(SGR_MACRO_COUNT)} {
  error "found [llength $macros] register file macros, expected $::env(SGR_MACRO_COUNT)"
}

set master [[lindex $macros 0] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# Each side's macros are spread evenly over the core height
set per_side [expr {([llength $macros] + 1) / 2}]
set pitch [expr {($core_top - $core_bottom) / double($per_side)}]
if {$pitch < $height + 2 * $halo} {
  error "core height [expr {$core_top - $core_bottom}] um is too small for $per_side macros a side"
}

set index 0
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  set side [expr {$index % 2}]
  set slot [expr {$index / 2}]
  set y [expr {$core_bottom + $slot * $pitch + ($pitch - $height) / 2.0}]
  if {$side == 0} {
    set x [expr {$core_left + $halo}]
    set orientation MY
  } else {
    set x [expr {$core_right - $halo - $width}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  incr index
}
