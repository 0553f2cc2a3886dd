# Per-corner timing and routing figures after the final report
set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report_file w]

# Write setup and hold slack at each corner
foreach scene [sta::scenes] {
  set name $scene
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 2]
    puts $out "corner $name $check worst_slack $worst tns $total"
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out
puts "pnr: wrote $report_file"
