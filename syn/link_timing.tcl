# Run by OpenSTA alone, which links and times a large design in far less
# memory than OpenROAD, because no database of the design is built. Setup
# after synthesis is checked at WC only, so the BC libraries are not read.
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

# OpenSTA can't parse the parameter list that Yosys writes on an instance of a
# black box, so every netlist is read from a copy without those lists. The
# linked netlists were mapped with the same parameters.
proc read_without_parameters {source} {
  set target $::env(RESULTS_DIR)/linked_[file tail [file dirname $source]].v
  set in [open $source]
  set out [open $target w]
  set cell {}
  while {[gets $in line] >= 0} {
    if {$cell ne {}} {
      if {[regexp {^\s*\)\s+(.*)$} $line -> rest]} {
        puts $out "$cell $rest"
        set cell {}
      }
    } elseif {[regexp {^(\s*\S+) #\($} $line -> cell]} {
    } else {
      puts $out $line
    }
  }
  close $in
  close $out
  read_verilog $target
}

# netlists of the linked units, then the design's own
set results [file dirname $::env(RESULTS_DIR)]
set variant [string range $::env(FLOW_VARIANT) [string length $::env(DESIGN_NAME)] end]
foreach unit $::env(LINK_UNITS) {
  read_without_parameters $results/$unit$variant/1_2_yosys.v
}
read_without_parameters $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The synchronized resets of the block are single nets into every flop of
# their domain, driven by one gate until placement buffers them, and they
# assert without a clock, so the paths through them are left to the recovery
# and removal checks of the routed design. The edge copies assert on a clock
# edge and clear the flops that cross between the domains, so their paths
# through the clear-to-Q arcs are timed here.
set sta_preset_clear_arcs_enabled 1
set reset_nets [get_nets -quiet {dp_rst_n apb_rst_n}]
if {$::env(DESIGN_NAME) eq "crs_rsfec_top" && [llength $reset_nets] != 2} {
  error "reset nets dp_rst_n and apb_rst_n not found in the linked block"
}
if {[llength $reset_nets]} {
  set_false_path -through $reset_nets
}

# cells and area, linked units included
foreach lib_cell [get_lib_cells */*] {
  set cell_area([get_name $lib_cell]) [get_property $lib_cell area]
}
set cells 0
set macros 0
set area 0.0
foreach inst [get_cells -hierarchical *] {
  set ref [get_property $inst ref_name]
  if {![info exists cell_area($ref)]} {
    continue
  }
  incr cells
  if {[string match fakeram* $ref]} {
    incr macros
  }
  set area [expr {$area + $cell_area($ref)}]
}
set out [open $::env(REPORTS_DIR)/block_stat.txt w]
puts $out [format "cells %d area %.1f macros %d" $cells $area $macros]
close $out

# the design is loaded already
proc load_design {args} {}
source [file join [file dirname [info script]] sta.tcl]
