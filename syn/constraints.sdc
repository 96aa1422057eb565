# 360 MHz, times in ps
set clk_period 2778
set input_delay 556
set output_delay 556

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay $input_delay -clock clk [all_inputs -no_clocks]
set_output_delay $output_delay -clock clk [all_outputs]

# At the top, rst_n only reaches the asynchronous pins of the reset
# synchronizer. A unit's rst_n comes from that synchronizer and stays timed.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "abt_top"} {
  set_false_path -from [get_ports rst_n]
}
