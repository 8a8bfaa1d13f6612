# Slack of each corner and the port constraint check, after routing

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_file w]
close $handle

# Report the worst setup and hold endpoint of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "=== $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 \
      -digits 1 >> $report_file
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} \
      -digits 1 >> $report_file
  }
}

# List ports without delays and endpoints without a check
set handle [open $report_file a]
puts $handle "=== constraints"
close $handle
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  >> $report_file

# List signal nets of two or more pins that have no wire
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
set handle [open $report_file a]
puts $handle "=== routing"
puts $handle "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $handle "  $name"
}
puts $handle "=== end"
close $handle
