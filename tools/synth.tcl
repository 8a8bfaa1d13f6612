# Synthesis of one module at the slow corner

proc usage {} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST SDC \[NAME=VALUE ..\]"
  exit 2
}

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

if {[llength $argv] < 4} {
  usage
}
lassign $argv top out_dir file_list sdc_file
set params [lrange $argv 4 end]

if {![info exists env(FLOW_HOME)]} {
  puts stderr "synth: FLOW_HOME is not set"
  exit 2
}
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef
set vt_list [env_or SYNTH_VT RVT]
set threads [env_or SYNTH_THREADS 4]
set effort [env_or SYNTH_EFFORT 2]
set macros {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39}

puts "synth: $top, threads $threads, effort $effort, Vt $vt_list"
file mkdir $out_dir

# Collect the slow-corner cell libraries of each allowed Vt
set libs {}
foreach vt $vt_list {
  set tag [string map {VT ""} $vt]
  lappend libs \
    $lib_dir/asap7sc7p5t_AO_${tag}VT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_${tag}VT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_${tag}VT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_${tag}VT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_${tag}VT_SS_nldm_211120.lib.gz
}

# Add the macro libraries last, because the first library sets the time unit
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
foreach lib $libs {
  if {![file exists $lib]} {
    puts stderr "synth: missing library $lib"
    exit 2
  }
  read_liberty $lib
}

# Bar the cells that the layout flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the technology, cell and macro views for the wire estimate
set lefs [list $lef_dir/asap7_tech_1x_201209.lef]
foreach vt $vt_list {
  set tag [string map {VT ""} $vt]
  lappend lefs $lef_dir/asap7sc7p5t_28_${tag}_1x_220121a.lef
}
foreach macro $macros {
  lappend lefs $lef_dir/$macro.lef
}
read_lef $lefs
flow_source $platform/setRC.tcl

# Read the sources of the file list
set sources {}
set include_dirs {}
set list_dir [file dirname $file_list]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {#.*$} $line ""]]
  if {$line eq ""} {
    continue
  }
  if {[string match -I* $line]} {
    lappend include_dirs [string range $line 2 end]
  } elseif {[string match -* $line]} {
    puts stderr "synth: option in $file_list not understood: $line"
    exit 2
  } else {
    lappend sources $line
  }
}
close $handle

set read_options [list -top $top -define BZT_RAM_MACROS=1]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach param $params {
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=.+$} $param]} {
    puts stderr "synth: parameter not in the form NAME=VALUE: $param"
    exit 2
  }
  lappend read_options -parameter $param
}
puts "synth: [llength $sources] sources, parameters: [expr {[llength $params] ? $params : {defaults}}]"
read_rtl {*}$read_options {*}$sources

# Keep every register as the source stores it, for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_ni
set_thread_count $threads

read_sdc $sdc_file
synthesize -effort $effort

# Write the netlist and the reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 1 -digits 1 > $out_dir/worst_path.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.txt
report_check_types -digits 1 > $out_dir/design_rules.txt
report_self_check > $out_dir/self_check.txt

# Report the worst paths into and out of the registers named in SYNTH_PATHS
foreach name [env_or SYNTH_PATHS ""] {
  set registers [get_cells -quiet ${name}*]
  if {[llength $registers] == 0} {
    puts stderr "synth: no register matches $name"
    exit 1
  }
  report_checks -to $registers -digits 1 > $out_dir/path_to_$name.txt
  report_checks -from $registers -digits 1 > $out_dir/path_from_$name.txt
}

# Take the latest path of the layout estimate
set estimate_slack ""
set handle [open $out_dir/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)$} $line -> from to slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_from $from
      set estimate_to $to
    }
  }
}
close $handle
if {$estimate_slack eq ""} {
  puts stderr "synth: no timed path in $out_dir/estimate.txt"
  exit 1
}

# Take the worst path under ideal clocks
set ideal_slack [worst_slack -max]
set handle [open $out_dir/worst_path.txt r]
set text [read $handle]
close $handle
if {![regexp {Endpoint (\S+), slack} $text -> ideal_to] ||
    ![regexp {Startpoint (\S+),} $text -> ideal_from]} {
  puts stderr "synth: no worst path in $out_dir/worst_path.txt"
  exit 1
}

# Count cells, macros, registers and area
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells *] {
  incr cell_count
  set area [expr {$area + [get_property $cell area]}]
  if {[lsearch -exact $macros [get_property $cell ref_name]] >= 0} {
    incr macro_count
  }
}
set register_count [expr {[llength [all_registers -edge_triggered]] - $macro_count}]

set handle [open $out_dir/summary.txt w]
puts $handle "module                 $top"
puts $handle "parameters             [expr {[llength $params] ? $params : {defaults}}]"
puts $handle "corner                 slow (SS, 0.63 V, 100 C), Vt $vt_list"
puts $handle "clock_period_ps        [format %.0f [get_property [get_clocks clk] period]]"
puts $handle "setup_slack_ps         [format %.1f $estimate_slack]"
puts $handle "setup_path             $estimate_from -> $estimate_to"
puts $handle "ideal_clock_setup_ps   [format %.1f $ideal_slack]"
puts $handle "ideal_clock_path       $ideal_from -> $ideal_to"
puts $handle "cells                  $cell_count"
puts $handle "registers              $register_count"
puts $handle "macros                 $macro_count"
puts $handle "area_um2               [format %.1f $area]"
close $handle
puts "synth: setup slack [format %.1f $estimate_slack] ps by the layout estimate,\
  [format %.1f $ideal_slack] ps under ideal clocks"
puts "synth: wrote $out_dir"
