# units are picoseconds
set clock_period 3125

# chip pins
set chip_max 600
set chip_min 50

# pins between units, cut at a point of the cycle that is the receiver's input delay
set unit_split 1500
set unit_min 50
set unit_splits {
  sop_scu/o_leaf_llr 800
  sop_select/i_leaf_llr 800
  sop_crc/i_leaf_llr 800
  sop_pathmem/o_row_ptr 800
  sop_scu/i_row_ptr 800
  sop_ratercv/o_chan_rd_data_lo 1100
  sop_ratercv/o_chan_rd_data_hi 1100
  sop_scu/i_chan_rd_data_lo 1100
  sop_scu/i_chan_rd_data_hi 1100
  sop_pattern/o_leaf_type_valid 1100
  sop_scu/i_leaf_type_valid 1100
  sop_host/o_dec_job 1100
  sop_scu/i_dec_n_log 1100
  sop_pathmem/i_dec_k 1100
  sop_crc/i_dec_k 1100
  sop_crc/i_dec_rnti 1100
  sop_scu/o_leaf_type 1100
  sop_pathmem/i_leaf_type 1100
  sop_select/i_leaf_type 1100
  sop_crc/i_leaf_type 1100
  sop_select/o_surv_valid 1100
  sop_scu/i_surv_valid 1100
  sop_pathmem/i_surv_valid 1100
  sop_crc/i_surv_valid 1100
  sop_select/o_metric 1100
  sop_select/o_order 1100
  sop_crc/i_metric 1100
  sop_crc/i_order 1100
  sop_crc/o_early_stop 1100
  sop_scu/i_abort 1100
  sop_scu/o_leaf_type_pop 2000
  sop_pattern/i_leaf_type_pop 2000
  sop_select/o_surv_parent 2000
  sop_select/o_surv_bit 2000
  sop_scu/i_surv_bit 2000
  sop_pathmem/i_surv_parent 2000
  sop_pathmem/i_surv_bit 2000
  sop_crc/i_surv_parent 2000
  sop_crc/i_surv_bit 2000
}

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set top_name [current_design]
if {$top_name in {sop_top sop_ldpc_top sop_cfe_top}} {
  set chip_pins [delete_from_list [all_inputs] [get_ports i_clk]]
  set chip_pins [concat $chip_pins [all_outputs]]
  set reference {}
} else {
  set chip_pins [get_ports -quiet {i_rst_n i_axil_* o_axil_* i_job_* o_job_* i_res_* o_res_* o_irq i_llr_* o_llr_* i_re_* o_re_*}]

  # time the pins from the clock at one flop of the unit, because the flops at the other
  # end sit on the same balanced tree. timed from the clock pin, every input would need
  # hold buffers as long as the insertion delay of the unit's own tree.
  set clock_pin_names {}
  foreach clock_pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pin_names [get_full_name $clock_pin]
  }
  set reference [list -reference_pin [get_pins [lindex [lsort [lsearch -all -inline $clock_pin_names */CLK]] 0]]]
}
set chip_names {}
foreach unit_pin $chip_pins {
  lappend chip_names [get_full_name $unit_pin]
}

foreach unit_pin [get_ports *] {
  set pin_name [get_full_name $unit_pin]
  set pin_direction [get_property $unit_pin direction]
  if {$pin_name eq "i_clk" || $pin_direction ni {input output}} {
    continue
  }
  set pin_input [expr {$pin_direction eq "input"}]

  # chip pins
  if {[lsearch -exact $chip_names $pin_name] >= 0} {
    if {$pin_input} {
      set_input_delay -max $chip_max -clock core_clock {*}$reference $unit_pin
      set_input_delay -min $chip_min -clock core_clock {*}$reference $unit_pin
    } else {
      set_output_delay -max $chip_max -clock core_clock {*}$reference $unit_pin
      set_output_delay -min $chip_min -clock core_clock {*}$reference $unit_pin
    }
    continue
  }

  # pins between units
  set pin_key $top_name/[regsub {\[[0-9]+\]$} $pin_name ""]
  set pin_split $unit_split
  if {[dict exists $unit_splits $pin_key]} {
    set pin_split [dict get $unit_splits $pin_key]
  }
  if {$pin_input} {
    set_input_delay -max $pin_split -clock core_clock {*}$reference $unit_pin
    set_input_delay -min $unit_min -clock core_clock {*}$reference $unit_pin
  } else {
    set_output_delay -max [expr {$clock_period - $pin_split}] -clock core_clock {*}$reference $unit_pin
    set_output_delay -min [expr {-$unit_min}] -clock core_clock {*}$reference $unit_pin
  }
}

# make synth times the netlist before any buffer is placed on the reset net, which
# fans out to every flop, so there the reset pin is left out. layout times it.
if {[info exists ::sop_prelayout]} {
  set_false_path -from [get_ports i_rst_n]
}
