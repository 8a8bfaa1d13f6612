# Hold timing of a synthesized netlist

foreach name {FLOW_HOME SYNTH_TOP SYNTH_OUT SYNTH_SDC} {
  if {![info exists env($name)] || $env($name) eq ""} {
    puts stderr "synth hold: $name is not set"
    exit 2
  }
}
set top $env(SYNTH_TOP)
set out_dir $env(SYNTH_OUT)
set vt_list RVT
if {[info exists env(SYNTH_VT)] && $env(SYNTH_VT) ne ""} {
  set vt_list $env(SYNTH_VT)
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39}
set corners {slow SS fast FF}

# Read the cell libraries of both corners, macros last
define_corners slow fast
foreach {corner suffix} $corners {
  set libs {}
  foreach vt $vt_list {
    set tag [string map {VT ""} $vt]
    lappend libs \
      $lib_dir/asap7sc7p5t_AO_${tag}VT_${suffix}_nldm_211120.lib.gz \
      $lib_dir/asap7sc7p5t_INVBUF_${tag}VT_${suffix}_nldm_220122.lib.gz \
      $lib_dir/asap7sc7p5t_OA_${tag}VT_${suffix}_nldm_211120.lib.gz \
      $lib_dir/asap7sc7p5t_SEQ_${tag}VT_${suffix}_nldm_220123.lib \
      $lib_dir/asap7sc7p5t_SIMPLE_${tag}VT_${suffix}_nldm_211120.lib.gz
  }
  foreach macro $macros {
    lappend libs $lib_dir/$macro.lib
  }
  foreach lib $libs {
    read_liberty -corner $corner $lib
  }
}

read_verilog $out_dir/$top.v
link_design $top
read_sdc $env(SYNTH_SDC)

# Report the worst hold path of each corner. Clocks are ideal and wires are
# left out, which is the early case for hold.
set summary [open $out_dir/summary.txt a]
foreach {corner suffix} $corners {
  puts "synth hold: $corner corner"
  report_checks -path_delay min -corner $corner -digits 1 > $out_dir/hold_$corner.txt
  report_checks -path_delay min -corner $corner -format end -group_path_count 50 -digits 1 \
    >> $out_dir/hold_$corner.txt
  set slack [worst_slack -min -corner $corner]
  puts $summary [format "%-22s %.1f" hold_slack_${corner}_ps $slack]
}
close $summary
