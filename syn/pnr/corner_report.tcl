# Setup and hold slack at each corner, and nets left unrouted

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_file w]
close $handle

# Write the worst slack of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -path_delay $path_delay -corner $corner -format slack_only >> $report_file
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $report_file a]
puts $handle "unrouted nets $unrouted"
close $handle
puts "corner report: written to $report_file"
