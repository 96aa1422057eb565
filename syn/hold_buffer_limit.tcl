# Macro hold margin, and a higher hold buffer limit for the flow's repair

source [file join [file dirname [info script]] macro_hold_on.tcl]

# The flow's repair helper has no setting for the buffer limit, so we wrap
# it once per stage and pass the limit on every call.
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
