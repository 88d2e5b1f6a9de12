# the flow's timing metrics take the worst of all corners, and its route check gives no count
set checks [open $::env(REPORTS_DIR)/6_pnr_checks.rpt w]
foreach corner $::env(CORNERS) {
  set setup [format %.1f [worst_slack -corner $corner -max]]
  set hold [format %.1f [worst_slack -corner $corner -min]]
  puts $checks "corner $corner setup $setup hold $hold"
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "unrouted nets $unrouted"

# clock
foreach clock [get_clocks -quiet core_clock] {
  set sources {}
  foreach source [$clock sources] {
    lappend sources [get_full_name $source]
  }
  set period [format %.1f [expr {[$clock period] * 1e12}]]
  puts $checks "clock [get_full_name $clock] period $period sources [join [lsort $sources] ,]"
}

# port delays
# openroad's sta has no tcl query for the delays on a port, and check_setup takes a port
# with only a max delay as constrained. the constraints are therefore written out with
# write_sdc, as the flow writes its own, and read back in a safe interpreter that records
# only the port delays.
set sdc_channel [file tempfile sdc_name pnr_checks.sdc]
close $sdc_channel
write_sdc -no_timestamp $sdc_name
set sdc_channel [open $sdc_name]
set sdc_text [read $sdc_channel]
close $sdc_channel
file delete $sdc_name

set reader [interp create -safe]
$reader eval {
  set delays {}

  proc get_ports {names} {
    return [list ports $names]
  }

  proc port_delay {direction arguments} {
    set min_max {min max}
    set rise_fall {rise fall}
    foreach argument [lrange $arguments 0 end-1] {
      switch -exact -- $argument {
        -min {set min_max min}
        -max {set min_max max}
        -rise {set rise_fall rise}
        -fall {set rise_fall fall}
      }
    }
    set object [lindex $arguments end]
    if {[lindex $object 0] ne "ports"} {
      return
    }
    foreach port [lindex $object 1] {
      foreach extreme $min_max {
        foreach edge $rise_fall {
          dict set ::delays $direction $port ${extreme}_$edge 1
        }
      }
    }
  }

  proc set_input_delay {args} {
    port_delay input $args
  }

  proc set_output_delay {args} {
    port_delay output $args
  }

  proc unknown {args} {
    return
  }
}
if {[catch {$reader eval $sdc_text} message]} {
  puts $checks "port delays unreadable: [lindex [split $message \n] 0]"
} else {
  set delays [$reader eval {set delays}]
  set ports 0
  set bare {}
  foreach {direction members} [list input [all_inputs] output [all_outputs]] {
    foreach port $members {
      set name [get_full_name $port]
      if {$name eq "i_clk"} {
        continue
      }
      incr ports
      set missing {}
      foreach kind {min_rise min_fall max_rise max_fall} {
        if {![dict exists $delays $direction $name $kind]} {
          lappend missing $kind
        }
      }
      if {$missing ne ""} {
        lappend bare "port $name $direction without [join $missing]"
      }
    }
  }
  puts $checks "ports $ports without min or max delay [llength $bare]"
  foreach line $bare {
    puts $checks $line
  }
}
interp delete $reader
close $checks
