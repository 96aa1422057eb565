# Per-corner timing, routing and size figures of the finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "no extracted parasitics in $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# Timing
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set wns [worst_slack $min_max -corner $corner]
    set tns [total_negative_slack $min_max -corner $corner]
    puts [format "timing %s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}

# Slew and load limits
# A slack on a net past the library's slew or load limit is extrapolated.
puts [format "limits slew %d cap %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count]]

# Routing
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts "nets $signal_nets unrouted $unrouted_nets"

# Size
set std_cells 0
set macros 0
set std_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts [format "cells %d macros %d" $std_cells $macros]
puts [format "area std %.0f macro %.0f die %.0f" $std_area $macro_area $die_area]
