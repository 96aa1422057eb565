# Slow-corner timing of the synthesized netlist, data pins only
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design abt_top
read_sdc syn/constraints.sdc

set endpoints [concat [all_registers -data_pins] [all_outputs]]

puts "cells [llength [get_cells *]]"
puts "macros [llength [get_cells -filter {ref_name =~ fakeram*} *]]"

report_checks -path_delay max -to $endpoints -format end -group_path_count 1
puts "worst slack [sta::format_time [sta::worst_slack -max] 3]"
report_tns

foreach unit {u_tbase u_e2r_parse u_e2r_bufm u_stamp u_r2e_parse u_r2e_bufm u_seq u_hold u_egate u_csr} {
  set pins [get_pins -quiet "${unit}.*/D"]
  if {[llength $pins] == 0} {
    puts "unit $unit: no register data pins found"
    continue
  }
  puts "=== worst path into $unit"
  report_checks -path_delay max -to $pins -fields {fanout} -digits 3
}
