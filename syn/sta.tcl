# Slow-corner timing of the synthesized netlist, data pins only
set design $::env(DESIGN_NAME)

# The ASAP7 libraries carry timing groups on output pins, one warning each
suppress_msg 1212

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $design
read_sdc $::env(SDC)

# Endpoints
# Resets are not buffered before placement, so we time register D pins,
# macro inputs and outputs. all_registers -data_pins also returns the
# asynchronous SETN and RESETN pins of the ASAP7 flops, which are dropped here.
set macros [get_cells -quiet -filter "ref_name =~ fakeram*" *]
set macro_pins {}
foreach pin [get_pins -quiet -of_objects $macros -filter "direction == input"] {
  if {[get_property $pin lib_pin_name] ne "clk"} {
    lappend macro_pins $pin
  }
}
set register_pins {}
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] eq "D"} {
    lappend register_pins $pin
  }
}
set endpoints [concat $register_pins $macro_pins [all_outputs]]

# Endpoint groups
# The netlist is flat, and a flop keeps its instance path as a dotted prefix
# (u_accum.sum_q), so the first part of that prefix names the unit.
proc endpoint_group {pin} {
  set name [get_full_name [get_cells -of_objects $pin]]
  set dot [string first . $name]
  if {$dot < 0} {
    return "(own)"
  }
  return [string range $name 0 [expr {$dot - 1}]]
}

set groups [dict create]
foreach pin [concat $register_pins $macro_pins] {
  dict lappend groups [endpoint_group $pin] $pin
}
foreach port [all_outputs] {
  dict lappend groups (outputs) $port
}

proc slack_of {pin} {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack eq "INF" || abs($slack) > 1e20} {
    return ""
  }
  return $slack
}

# Per-group figures
set total_tns 0.0
set total_wns ""
set failing_total 0
set rows {}
foreach group [lsort [dict keys $groups]] {
  set pins [dict get $groups $group]
  set worst ""
  set tns 0.0
  set failing 0
  foreach pin $pins {
    set slack [slack_of $pin]
    if {$slack eq ""} {
      continue
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set tns [expr {$tns + $slack}]
      incr failing
    }
  }
  set path ""
  if {$worst ne ""} {
    set end [find_timing_paths -path_delay max -to $pins]
    set path "[get_full_name [get_property $end startpoint]] -> [get_full_name [get_property $end endpoint]]"
  }
  set total_tns [expr {$total_tns + $tns}]
  incr failing_total $failing
  if {$worst ne "" && ($total_wns eq "" || $worst < $total_wns)} {
    set total_wns $worst
  }
  lappend rows [list $group [llength $pins] $worst $failing $tns $path]
}

# Worst path of each group
foreach row $rows {
  lassign $row group count worst
  if {$worst eq ""} {
    continue
  }
  puts "\n=== worst path into $group"
  report_checks -path_delay max -to [dict get $groups $group] -fields {fanout cap slew} -digits 1
}

# Failing endpoints
if {[info exists ::env(PATHS)]} {
  sta::redirect_file_begin $::env(PATHS)
  report_checks -path_delay max -to $endpoints -group_path_count 500 -endpoint_path_count 1 \
    -slack_max 0 -format end
  sta::redirect_file_end
}

# Summary
puts "\n=== summary (ps)"
puts [format "%-8s %d" cells [llength [get_cells *]]]
puts [format "%-8s %d" macros [llength $macros]]
# An unconstrained design leaves the slack line without a number, which
# run_synth.sh reports as an incomplete timing report.
puts [format "%-8s %s" slack [expr {$total_wns eq "" ? "unconstrained" : [format %.1f $total_wns]}]]
puts [format "%-8s %.1f" tns $total_tns]
puts [format "%-8s %d" failing $failing_total]
puts ""
puts [format "%-16s %9s %9s %8s %11s  %s" group endpoints worst failing tns "worst path"]
foreach row $rows {
  lassign $row group count worst failing tns path
  set worst [expr {$worst eq "" ? "-" : [format %.1f $worst]}]
  puts [format "%-16s %9d %9s %8d %11.1f  %s" $group $count $worst $failing $tns $path]
}
puts "=== end"
