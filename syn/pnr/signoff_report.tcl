# Per-corner slack and unrouted nets, read by check_reports.py
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Worst slack in ps
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    puts $report [format "slack %s %s %.1f" $corner $check $slack]
  }
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
