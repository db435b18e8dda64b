source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# A recheck times a finished layout again under the current constraints, and
# every delay that they set replaces the one of the run.
set recheck [expr {[info exists ::env(PNR_RECHECK)] && $::env(PNR_RECHECK) eq "1"}]
if {$recheck} {
  read_sdc $::env(SDC_FILE)
}

read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The reset nets are buffered by now, so recovery and removal are checked
# with setup and hold. The clear-to-Q arcs are timed as well, because the
# edge copy of a reset clears the flops that cross between the reset domains
# on a clock edge.
set sta_recovery_removal_checks_enabled 1
set sta_preset_clear_arcs_enabled 1

set stem [expr {$recheck ? "pnr_recheck" : "pnr"}]
set summary [open $::env(REPORTS_DIR)/${stem}_summary.txt w]
set paths $::env(REPORTS_DIR)/${stem}_timing.txt
file delete $paths

# slack per corner
foreach corner $::env(CORNERS) {
  foreach {check range} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $range -corner $corner \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    puts $summary [format "%s %s ws %.0f tns %.0f fails %d" $corner $check \
      [sta::worst_slack -corner $corner -$range] \
      [sta::total_negative_slack -corner $corner -$range] \
      [llength $path_ends]]
    report_checks -path_delay $range -corner $corner -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $paths
  }
}

# routing and parameters
puts $summary "routed [design_is_routed]"
puts $summary "params [string trim [lindex [array get ::env VERILOG_TOP_PARAMS] 1]]"
close $summary
