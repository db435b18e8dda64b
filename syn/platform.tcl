source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# clear-to-Q arcs timed as data paths
# The edge copy of each reset asserts on a clock edge, and the flops that cross
# between the reset domains are cleared by it, so the path from that copy
# through a clear pin to the next flop must meet setup like any other. The flow
# sources this file inside a procedure, so the variable is set by its global
# name.
set ::sta_preset_clear_arcs_enabled 1
