# Layout sign-off figures

set summary_file $::env(REPORTS_DIR)/6_corners.rpt
set paths_file $::env(REPORTS_DIR)/6_corner_paths.rpt
set summary {}

# Start the path report afresh
set handle [open $paths_file w]
close $handle

# Take the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    lappend summary "=== $check $corner"
    if {[string is double -strict $slack] && abs($slack) < 1e6} {
      lappend summary [format "worst_slack %.1f" $slack]
    } else {
      lappend summary "worst_slack none"
    }

    set handle [open $paths_file a]
    puts $handle "=== $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 5 \
      -digits 1 >> $paths_file
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} \
      -digits 1 >> $paths_file
  }
}

# Keep the latency of each clock for the reader
set handle [open $paths_file a]
puts $handle "=== clock latency"
close $handle
report_clock_latency -digits 1 >> $paths_file

# List ports without delays and endpoints without a check
set constraints_file $::env(REPORTS_DIR)/6_constraints.tmp
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  > $constraints_file
set handle [open $constraints_file r]
set constraint_lines [split [string trim [read $handle]] "\n"]
close $handle
file delete $constraints_file
lappend summary "=== constraints"
foreach line $constraint_lines {
  if {[string trim $line] ne ""} {
    lappend summary "unconstrained $line"
  }
}

# Count signal nets of two or more pins that have no wire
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
lappend summary "=== routing"
lappend summary "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  lappend summary "unrouted_net $name"
}

# Write the summary last, so that a partial run leaves no end marker
lappend summary "=== end"
set handle [open $summary_file w]
puts $handle [join $summary "\n"]
close $handle
