# A unit with a clock tree far shallower than the neighbour clock needs hold
# buffers on nearly every output, more than the resizer's default cap of 20%
# of the unit's instances. The flow sources this file inside a procedure,
# hence the global names.
# The resizer counts its cap from the instances at the start of a repair and
# stops the flow when it reaches it. A unit that needs more hold buffers than
# the largest cap of 100% repairs again from there, up to GPF_REPAIR_PASSES
# times in all.
if {[info commands ::repair_timing_helper_flow] eq ""} {
  rename ::repair_timing_helper ::repair_timing_helper_flow
  proc ::repair_timing_helper {args} {
    set passes [expr {[info exists ::env(GPF_REPAIR_PASSES)] ? $::env(GPF_REPAIR_PASSES) : 1}]
    if {![string is integer -strict $passes] || $passes < 1} {
      error "hold_buffers.tcl: GPF_REPAIR_PASSES must be 1 or more, not '$passes'"
    }
    for {set pass 1} {$pass <= $passes} {incr pass} {
      set failed [catch {
        ::repair_timing_helper_flow -max_buffer_percent $::env(GPF_BUFFER_PERCENT) {*}$args
      } message options]
      if {!$failed} {
        return
      }
      if {$pass == $passes || ![string match *RSZ-0060* "$message $::errorInfo"]} {
        return -options $options $message
      }
      puts "hold_buffers.tcl: buffer cap reached, repair pass [expr {$pass + 1}] of $passes"
    }
  }
}
