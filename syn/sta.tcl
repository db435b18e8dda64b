source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal checks are left for after placement, because the
# reset nets are not buffered yet and would hide the data paths.
set sta_recovery_removal_checks_enabled 0

set corner WC
set report $::env(REPORTS_DIR)/synth_timing.txt
set inputs [all_inputs -no_clocks]
set registers [all_registers]
set classes [list \
  reg2reg [list -from $registers -to $registers] \
  in2reg [list -from $inputs -to $registers] \
  reg2out [list -from $registers -to [all_outputs]] \
  in2out [list -from $inputs -to [all_outputs]]]

proc worst_slack_of {corner range} {
  set path_ends [find_timing_paths -path_delay max -corner $corner {*}$range]
  if {[llength $path_ends] == 0} {
    return -
  }
  return [format %.0f [sta::time_sta_ui [[lindex $path_ends 0] slack]]]
}

# worst endpoints, then the worst path of each class
report_checks -path_delay max -corner $corner -group_path_count 20 \
  -endpoint_path_count 1 -format summary > $report
foreach {class range} $classes {
  report_checks -path_delay max -corner $corner {*}$range \
    -fields {fanout cap slew} -digits 1 >> $report
}

# summary
set line [format "wns %.0f tns %.0f fails %d" \
  [sta::worst_slack -corner $corner -max] \
  [sta::total_negative_slack -corner $corner -max] \
  [sta::endpoint_violation_count max]]
foreach {class range} $classes {
  append line " $class [worst_slack_of $corner $range]"
}
set out [open $::env(REPORTS_DIR)/synth_summary.txt w]
puts $out $line
close $out
