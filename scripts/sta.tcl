set corner $::env(GPF_CORNER)
set check $::env(GPF_CHECK)
set other [expr {$check eq "max" ? "min" : "max"}]

proc figure {value} {
  return [format %.1f $value]
}

# Worst slack, total negative slack and endpoint count of one path group
proc group_slack {group delay} {
  if {[catch {find_timing_paths -path_group $group -path_delay $delay \
    -group_path_count 1000000 -endpoint_path_count 1} ends]} {
    set ends {}
  }
  set worst 0.0
  set total 0.0
  foreach end $ends {
    set slack [get_property $end slack]
    if {$end eq [lindex $ends 0] || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  return [list [figure $worst] [figure $total] [llength $ends]]
}

foreach lib $::env(GPF_LIBS) {
  read_liberty $lib
}
foreach lib [get_libs *] {
  puts "LIBRARY [get_property $lib filename]"
}
read_verilog $::env(GPF_NETLIST)
link_design $::env(GPF_TOP)
read_sdc syn/constraints.sdc

if {[info exists ::env(GPF_SPEF)]} {
  read_spef $::env(GPF_SPEF)
  puts "SPEF $::env(GPF_SPEF)"
  # The virtual neighbour clock of the unit ports has no source and stays ideal
  foreach clock [all_clocks] {
    if {[llength [get_property $clock sources]] == 0} {
      puts "VIRTUAL [get_name $clock]"
    } else {
      set_propagated_clock $clock
      puts "PROPAGATED [get_name $clock] [get_property $clock is_propagated]"
    }
  }
  # The flow switches recovery and removal off before placement
  set ::sta_recovery_removal_checks_enabled 1

  # PARASITICS
  # A net without extracted parasitics counts when it drives a load. Unused
  # inputs and the dummy loads of the clock tree drive none. A name that
  # cannot be looked up counts, so it cannot hide a bare wire.
  with_output_to_variable annotation {report_parasitic_annotation -report_unannotated}
  set missing 0
  foreach line [split $annotation "\n"] {
    if {![regexp {^ (\S+)$} $line -> name]} continue
    set pin [get_pins -quiet $name]
    if {$pin ne ""} {
      set net [get_nets -quiet -of_objects $pin]
    } else {
      set net [get_nets -quiet $name]
    }
    if {$net eq ""} {
      set loads 1
    } elseif {$net eq "NULL"} {
      set loads 0
    } else {
      set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
      incr loads [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]
    }
    if {$loads > 0} {
      puts "unannotated: $name"
      incr missing
    }
  }
  puts "UNANNOTATED $missing"

  # UNCONSTRAINED ENDPOINTS
  # Every output port and every input pin of a flop or macro that is not tied
  # off needs a required time for both check types. The write clock of a
  # register-file macro is a clock pin with no required time of its own.
  set endpoints {}
  foreach port [all_outputs] {
    lappend endpoints [sta::get_port_pin $port]
  }
  foreach pin [sta::endpoints] {
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "input"
        && ![get_property $pin is_clock]} {
      lappend endpoints $pin
    }
  }
  set endpoints [lsort -unique $endpoints]
  set unconstrained 0
  foreach pin $endpoints {
    if {[sta::pin_sim_logic_value $pin] ne "X"} continue
    if {[get_property $pin slack_max] eq "INF" || [get_property $pin slack_min] eq "INF"} {
      puts "unconstrained: [get_full_name $pin]"
      incr unconstrained
    }
  }
  puts "ENDPOINTS [llength $endpoints]"
  puts "UNCONSTRAINED $unconstrained"
  with_output_to_variable setup {check_setup -verbose}
  set warnings 0
  foreach line [split $setup "\n"] {
    if {[string trim $line] ne ""} {
      puts "setup check: [string trim $line]"
      incr warnings
    }
  }
  puts "CHECK_SETUP $warnings"

  # ELECTRICAL LIMITS
  puts "SLEW [sta::max_slew_violation_count]"
  puts "CAPACITANCE [sta::max_capacitance_violation_count]"
  with_output_to_variable fanout {report_check_types -max_fanout}
  if {[string trim $fanout] eq ""} {
    puts "FANOUT none"
  } else {
    puts "FANOUT [sta::max_fanout_violation_count]"
  }

  # RESET RECOVERY AND REMOVAL
  puts "ASYNC_PINS [llength [all_registers -async_pins]]"
  puts "ASYNC $corner recovery [group_slack asynchronous max]"
  puts "ASYNC $corner removal [group_slack asynchronous min]"

  # OTHER CHECK TYPE, paths next to those of the main one
  regsub "_$check\\.rpt\$" $::env(GPF_PATHS) "_$other.rpt" other_paths
  report_checks -path_delay $other -group_path_count 10 -fields {fanout slew cap} > $other_paths
  puts "OTHER $corner $other [figure [sta::worst_slack -$other]] [figure [sta::total_negative_slack -$other]]"
} else {
  # Resets are not buffered before placement, so only data pins are timed.
  # rst_ni also feeds the data pins of the exchange's reset synchronizers and
  # of the flops with a synchronous clear, and on one unbuffered net to every
  # reset pin those paths would fail by tens of ns. They are timed in each
  # unit's layout once the net is buffered.
  set sta_recovery_removal_checks_enabled 0
  set_false_path -from [get_ports -quiet rst_ni]
}

report_checks -path_delay $check -group_path_count 10 -fields {fanout slew cap} > $::env(GPF_PATHS)
puts "RESULT $corner $check [figure [sta::worst_slack -$check]] [figure [sta::total_negative_slack -$check]]"
