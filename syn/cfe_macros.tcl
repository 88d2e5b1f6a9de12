# the big stores stand in two rows with their clock ends toward the cell strip between
# them, in pairs whose pin edges face a shared channel
set macro_pitch 48.33
set channel 26.33
set bottom_y 2.16
set top_y 218.97

proc sop_place {name x y orientation} {
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

# pilot stores
foreach buffer {0 1} {
  foreach column {0 1 2 3} {
    set slot [expr {$buffer * 4 + $column}]
    set x [expr {2.0 + ($slot / 2) * $macro_pitch + ($slot % 2) * $channel}]
    set orientation [expr {$slot % 2 ? "R0" : "MY"}]
    sop_place "u_buffer.g_buffer\\\[$buffer\\\].u_pilot/g_tiled.g_row\\\[0\\\].g_col\\\[$column\\\].g_2048x39.u_macro" \
      $x $bottom_y $orientation
  }
}

# data stores
foreach buffer {0 1} {
  foreach row {0 1} {
    foreach column {0 1} {
      set slot [expr {$buffer * 4 + $row * 2 + $column}]
      set x [expr {2.0 + ($slot / 2) * $macro_pitch + ($slot % 2) * $channel}]
      set orientation [expr {$slot % 2 ? "MX" : "R180"}]
      sop_place "u_buffer.g_buffer\\\[$buffer\\\].u_data/g_tiled.g_row\\\[$row\\\].g_col\\\[$column\\\].g_2048x39.u_macro" \
        $x $top_y $orientation
    }
  }
}

# register files behind the last pair, pins toward the right-hand cell column
set file_x 195.4
set slot 0
foreach {row column} {0 0 0 1 0 2 1 0} {
  sop_place "u_est/u_est_ram/g_tiled.g_row\\\[$row\\\].g_col\\\[$column\\\].g_128.u_macro" \
    $file_x [expr {134.9 - $slot * 35.0}] MY
  incr slot
}
sop_place {u_est/u_est_ram/g_tiled.g_row\[1\].g_col\[1\].g_128.u_macro} $file_x 219.24 R180
sop_place {u_est/u_est_ram/g_tiled.g_row\[1\].g_col\[2\].g_128.u_macro} $file_x 254.24 R180
sop_place {u_map/u_list/g_tiled.g_row\[0\].g_col\[0\].g_128.u_macro} $file_x 289.24 R180
sop_place {u_host.u_seq/u_cand_high.g_ram.u_ram/g_regfile_64x64.u_macro} $file_x 324.24 R180
sop_place {u_host.u_seq/u_cand_low.g_ram.u_ram/g_regfile_64x64.u_macro} $file_x 353.64 R180
