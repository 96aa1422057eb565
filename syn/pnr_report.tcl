# Per-corner timing, routing and size figures of the finished layout
source $::env(SCRIPTS_DIR)/load.tcl

# Sign-off constraints
# We time against our own constraints.sdc, not the flow's 6_final.sdc, so that
# nothing a flow step or hook changed on the way can reach the figures.
file copy -force [file join [file dirname [info script]] constraints.sdc] \
  $::env(RESULTS_DIR)/6_signoff.sdc
load_design 6_final.odb 6_signoff.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "no extracted parasitics in $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# Parasitic annotation
# A driver that the extraction does not cover, or covers only up to some of
# its loads, would be timed with pin loads alone. OpenSTA also lists output
# pins that drive nothing, and those are left out of the count.
sta::with_output_to_variable annotation { report_parasitic_annotation -report_unannotated }
if {![regexp {Found (\d+) unannotated drivers\.\n(.*)Found (\d+) partially unannotated drivers} \
        $annotation -> listed pins partial]} {
  puts "cannot read the parasitic annotation report:\n$annotation"
  exit 1
}
set block [ord::get_db_block]
set unannotated 0
set pins [lmap line [split [string trim $pins] \n] {string trim $line}]
foreach pin $pins {
  set term [$block findITerm $pin]
  if {$term eq "NULL"} {
    set term [$block findBTerm $pin]
  }
  if {$term eq "NULL"} {
    puts "unannotated driver $pin is not in the database"
    incr unannotated
    continue
  }
  set net [$term getNet]
  if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2} {
    puts "no extracted parasitics on $pin"
    incr unannotated
  }
}
if {[llength $pins] != $listed} {
  puts "read [llength $pins] of $listed unannotated drivers"
  exit 1
}
puts "parasitics unannotated $unannotated partial $partial"

# Constraint checks
# An unclocked register, an endpoint without a check or a port without a delay
# is left out of worst_slack, so every one of them is counted as a problem.
set problems 0
foreach error [sta::check_timing_cmd 1 1 1 1 1 1 1] {
  set objects [lrange $error 1 end]
  puts "[lindex $error 0] [lrange $objects 0 9]"
  incr problems [expr {max(1, [llength $objects])}]
}

# Port delays
# Every port but the clock needs a min and a max delay on both edges.
set written $::env(RESULTS_DIR)/6_signoff_written.sdc
write_sdc -no_timestamp $written
set file [open $written]
while {[gets $file line] >= 0} {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{(.*)\}\]$} $line -> direction ports]} {
    continue
  }
  foreach min_max {min max} {
    foreach edge {rise fall} {
      if {([string match "* -$min_max *" $line] || ![regexp { -(min|max) } $line]) &&
          ([string match "* -$edge *" $line] || ![regexp { -(rise|fall) } $line])} {
        foreach port $ports {
          set port_delay($direction,$min_max,$edge,$port) 1
        }
      }
    }
  }
}
close $file

set ports_missing 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    set missing {}
    foreach min_max {min max} {
      foreach edge {rise fall} {
        if {![info exists port_delay($direction,$min_max,$edge,$name)]} {
          lappend missing "$min_max $edge"
        }
      }
    }
    if {$missing ne {}} {
      puts "$name lacks [join $missing {, }] $direction delay"
      incr ports_missing
    }
  }
}
puts "constraints problems $problems ports $ports_missing"

# Timing
# worst_slack gives a huge positive value when nothing is timed.
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set wns [worst_slack $min_max -corner $corner]
    set tns [total_negative_slack $min_max -corner $corner]
    if {$wns > 1e20} {
      puts "no timed $check path at $corner"
      exit 1
    }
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
