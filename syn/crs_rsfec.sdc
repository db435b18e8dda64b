set clk_name clk
set clk_port_name clk
set clk_period 2083

# clock
create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# io budget
set io_max [expr {round(0.20 * $clk_period)}]
set io_min [expr {round(0.05 * $clk_period)}]
set data_inputs [all_inputs -no_clocks]

# port reference in layout
# In the block the flops on the other side of a port hang on the same balanced
# clock tree as the unit's own. A unit laid out alone builds only its own tree,
# so layout times the ports against the clock pin of one of its flops, which
# carries the tree's latency at each corner. Against the ideal clock port,
# inputs would miss hold and outputs lose setup by the whole insertion delay.
set port_reference {}
if {[info exists ::env(LAYOUT)] && $::env(LAYOUT) eq "1"} {
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_memory]} {
      lappend flop_clocks [list [get_full_name $pin] $pin]
    }
  }
  set port_reference [list -reference_pin [lindex [lsort -index 0 $flop_clocks] 0 1]]
}

set_input_delay -clock $clk_name -max $io_max {*}$port_reference $data_inputs
set_input_delay -clock $clk_name -min $io_min {*}$port_reference $data_inputs
set_output_delay -clock $clk_name -max $io_max {*}$port_reference [all_outputs]
# An output must hold for io_min after the edge, the minimum input delay that
# the receiving unit relies on.
set_output_delay -clock $clk_name -min [expr {-$io_min}] {*}$port_reference [all_outputs]

# asynchronous resets of the top
# rst_n and presetn assert asynchronously and their release is synchronized
# by crs_reset_sync inside the block, so neither port has a timed path. A unit
# port of the same name carries the synchronized reset and stays timed.
if {$::env(DESIGN_NAME) eq "crs_rsfec_top"} {
  set_false_path -from [get_ports {rst_n presetn}]
}

# synchronized reset of a unit
# A unit's rst_n is dp_rst_n or apb_rst_n of the block, which asserts without a
# clock, so its paths through the clear-to-Q arcs of the flops are false paths,
# as in the linked block. Its release stays timed by recovery and removal, and
# rst_edge_n stays timed throughout.
set unit_reset [get_ports -quiet rst_n]
if {$::env(DESIGN_NAME) ne "crs_rsfec_top" && [llength $unit_reset] == 1} {
  set_false_path -from $unit_reset -through [all_registers -output_pins]
}
