# the clock enters at the right-hand end of the cell strip
place_pin -pin_name i_clk -layer M4 -location {231.0 193.86} -force_to_die_boundary
