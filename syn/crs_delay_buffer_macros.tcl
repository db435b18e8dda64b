# Each column of the two arrays is a pair of macros, one per bank, that share
# write data and feed one read multiplexer. The two macros of a pair face each
# other across a channel, so their pins and the flops that write and read them
# sit in that channel on the same leaves of the clock tree. The first half of
# the pairs (the larger half) stands in the bottom row with the clock pins at
# their top corners, and the rest in the top row turned over, so every clock
# pin faces the band in the middle.

set macro_width 33.25
set macro_height 84.0
set channel 30.0
set pair_gap 6.0
set edge_band 15.0
set pair_width [expr {2 * $macro_width + $channel}]

set block [ord::get_db_block]
set die [$block getDieArea]
set die_width [expr {[$block dbuToMicrons [$die dx]]}]
set die_height [expr {[$block dbuToMicrons [$die dy]]}]

# macro of a bank and column
proc crs_macro {array bank column} {
  set name "${array}.g_bank\[${bank}\].g_column\[${column}\].u_macro"
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [string map {\\ {}} [$inst getName]] eq $name} {
      lappend found [$inst getName]
    }
  }
  if {[llength $found] != 1} {
    error "crs_delay_buffer_macros: [llength $found] macros named $name"
  }
  return [lindex $found 0]
}

# columns of an array, from the macros of its first bank
proc crs_columns {array} {
  set count 0
  while {![catch {crs_macro $array 0 $count}]} {
    incr count
  }
  if {$count == 0} {
    error "crs_delay_buffer_macros: no macros in $array"
  }
  return $count
}

# pairs per row, bottom row first
set pairs {}
foreach array {u_hard_ram u_conf_ram} {
  for {set column 0} {$column < [crs_columns $array]} {incr column} {
    lappend pairs [list $array $column]
  }
}
set bottom_count [expr {([llength $pairs] + 1) / 2}]
set rows [list [lrange $pairs 0 [expr {$bottom_count - 1}]] [lrange $pairs $bottom_count end]]

foreach row_pairs $rows row {0 1} {
  set count [llength $row_pairs]
  set row_width [expr {$count * $pair_width + ($count - 1) * $pair_gap}]
  set x [expr {($die_width - $row_width) / 2}]
  if {$row == 0} {
    set y $edge_band
    set orients {MY R0}
  } else {
    set y [expr {$die_height - $edge_band - $macro_height}]
    set orients {R180 MX}
  }

  foreach pair $row_pairs {
    lassign $pair array column
    place_macro -macro_name [crs_macro $array 0 $column] -location [list $x $y] \
      -orientation [lindex $orients 0]
    place_macro -macro_name [crs_macro $array 1 $column] \
      -location [list [expr {$x + $macro_width + $channel}] $y] -orientation [lindex $orients 1]
    set x [expr {$x + $pair_width + $pair_gap}]
  }
}
