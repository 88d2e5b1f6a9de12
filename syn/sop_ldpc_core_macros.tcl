# the 48 app tiles sit in four rows of twelve, in pairs whose pin edges face one
# channel, so every clock pin is reached from a channel wide enough for clock buffers
set tile_width 8.36
set pin_channel 18.0
set back_channel 9.0
set pair_pitch [expr {2 * $tile_width + $pin_channel + $back_channel}]
set row_y {8.0 70.0 171.0 233.0}
set tiles_per_row 12

set core [ord::get_db_core]
set row_span [expr {($tiles_per_row / 2 - 1) * $pair_pitch + 2 * $tile_width + $pin_channel}]
set first_x [expr {([$core xMin] + [$core xMax]) / 2000.0 - $row_span / 2}]

# app tiles
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {^u_app/g_tiled\.g_row\\?\[0\\?\]\.g_col\\?\[([0-9]+)\\?\]\.} [$inst getName] -> tile]} {
    continue
  }
  set row [expr {$tile / $tiles_per_row}]
  set column [expr {$tile % $tiles_per_row}]
  set pair [expr {$column / 2}]
  set x [expr {$first_x + $pair * $pair_pitch}]
  if {$column % 2 == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $tile_width + $pin_channel}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x [lindex $row_y $row]] -orientation $orientation
}

# rotation table and replay queue in the middle band, next to the control logic
foreach inst [[ord::get_db_block] getInsts] {
  set name [$inst getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[string match u_rotation/* $name]} {
    place_macro -macro_name $name -location {120.0 120.5} -orientation R0
  } elseif {[string match u_replay.u_ram/* $name]} {
    place_macro -macro_name $name -location {146.0 120.5} -orientation MY
  }
}
