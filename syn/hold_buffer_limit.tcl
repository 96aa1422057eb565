# Larger buffer budget for the hold repair, on top of the macro hold margin

source [file join [file dirname [info script]] macro_hold_on.tcl]

# The flow gives repair_timing no option for its buffer limit, so the helper
# that calls it is wrapped. The check keeps a second source from wrapping twice.
if { [llength [info procs repair_timing_helper_unlimited]] == 0 } {
  rename repair_timing_helper repair_timing_helper_unlimited
  proc repair_timing_helper { args } {
    repair_timing_helper_unlimited -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
  }
}
