set corner $::env(GPF_CORNER)
set check $::env(GPF_CHECK)

foreach lib $::env(GPF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GPF_NETLIST)
link_design $::env(GPF_TOP)
read_sdc syn/constraints.sdc

if {[info exists ::env(GPF_SPEF)]} {
  # Routed netlist with its clock tree and extracted wires, resets included
  read_spef $::env(GPF_SPEF)
  set_propagated_clock [all_clocks]

  # Unused inputs and the dummy loads of the clock tree drive no wire
  with_output_to_variable annotation {report_parasitic_annotation -report_unannotated}
  set missing 0
  foreach line [split $annotation "\n"] {
    if {![regexp {^ (\S+)$} $line -> name]} continue
    if {[string match */* $name]} {
      set net [get_nets -quiet -of_objects [get_pins $name]]
    } else {
      set net [get_nets -quiet $name]
    }
    if {[llength [get_pins -quiet -of_objects $net -filter "direction == input"]] > 0} {
      puts "unannotated: $name"
      incr missing
    }
  }
  puts "UNANNOTATED $missing"

  # Abstract timing model of this corner alone
  if {[info exists ::env(GPF_MODEL)]} {
    write_timing_model $::env(GPF_MODEL)
  }
} else {
  # Resets are not buffered before placement, so only data pins are timed
  set sta_recovery_removal_checks_enabled 0
}

report_checks -path_delay $check -group_path_count 10 -fields {fanout} \
  > $::env(GPF_PATHS)
set slack [sta::worst_slack -$check]
set tns [sta::total_negative_slack -$check]
puts "RESULT $corner $check [format %.1f $slack] [format %.1f $tns]"
