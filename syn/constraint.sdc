# units are picoseconds
set clock_period 3125
set io_max 600
set io_min 50

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# the reset tree is built in layout, so before placement only data pins are timed
set_false_path -from [get_ports i_rst_n]
