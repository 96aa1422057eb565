# Buffer limit of the flow's timing repair, on top of the macro hold margin

source [file join [file dirname [info script]] macro_hold_on.tcl]

# The flow's helper calls repair_timing without -max_buffer_percent, so the
# limit stays at the tool's 20% of the instances. We wrap the helper once to
# pass REPAIR_BUFFER_PERCENT instead.
if { [info commands repair_timing_helper_flow] eq "" } {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper { args } {
    repair_timing_helper_flow {*}$args -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT)
  }
}
