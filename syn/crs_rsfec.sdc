set clk_name clk
set clk_port_name clk
set clk_period 2083

# clock
create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# io budget
set io_max [expr {round(0.20 * $clk_period)}]
set io_min [expr {round(0.05 * $clk_period)}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock $clk_name -max $io_max $data_inputs
set_input_delay -clock $clk_name -min $io_min $data_inputs
set_output_delay -clock $clk_name -max $io_max [all_outputs]
# receiver hold less the shortest external path, hence negative
set_output_delay -clock $clk_name -min [expr {-$io_min}] [all_outputs]

# asynchronous resets of the top
# rst_n and presetn assert asynchronously and their release is synchronized
# by crs_reset_sync inside the block, so neither port has a timed path. A unit
# port of the same name carries the synchronized reset and stays timed.
if {$::env(DESIGN_NAME) eq "crs_rsfec_top"} {
  set_false_path -from [get_ports {rst_n presetn}]
}
