foreach lib $::env(SOP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SOP_NETLIST)
link_design $::env(SOP_TOP)
set sop_prelayout 1
read_sdc $::env(SOP_SDC)
report_checks -path_delay max -group_path_count 3 -format full
puts "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 1] ps"
