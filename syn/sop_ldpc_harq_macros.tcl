# the two tiles of one column share a channel that both pin edges face, and every
# clock and address pin sits next to the cell strip between the banks. left to the
# macro placer, the clock pins of both banks ended at the die edges, and detailed
# placement moved their clock buffers into the strip, far from the pins.
set tile_width 20.33
set tile_height 166.6
set channel 12.0
set back_gap 4.0
set left 3.1
set bottom 3.1
set strip 36.0
set top [expr {$bottom + $tile_height + $strip}]
set pair_pitch [expr {2 * $tile_width + $channel + $back_gap}]

proc sop_place_tile {name x y orientation} {
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

for {set col 0} {$col < 5} {incr col} {
  set x_pins_right [expr {$left + $col * $pair_pitch}]
  set x_pins_left [expr {$x_pins_right + $tile_width + $channel}]

  # bank 0 below the strip, clock pins at the top
  sop_place_tile "u_bank0/g_tiled.g_row\\\[0\\\].g_col\\\[$col\\\].g_2048x39.u_macro" $x_pins_right $bottom MY
  sop_place_tile "u_bank0/g_tiled.g_row\\\[1\\\].g_col\\\[$col\\\].g_2048x39.u_macro" $x_pins_left $bottom R0

  # bank 1 above the strip, clock pins at the bottom
  sop_place_tile "u_bank1/g_tiled.g_row\\\[0\\\].g_col\\\[$col\\\].g_2048x39.u_macro" $x_pins_right $top R180
  sop_place_tile "u_bank1/g_tiled.g_row\\\[1\\\].g_col\\\[$col\\\].g_2048x39.u_macro" $x_pins_left $top MX
}

# first-touch table in the strip, over the gap between the second and third pairs,
# so that the die edges next to the strip stay free for pins
set touch_x [expr {$left + 2 * $pair_pitch - ($back_gap + 8.36) / 2}]
set touch_y [expr {$bottom + $tile_height + ($strip - 28.0) / 2}]
sop_place_tile "u_touch/u_ram/g_tiled.g_row\\\[0\\\].g_col\\\[0\\\].g_64.u_macro" $touch_x $touch_y R0
