# 360 MHz, times in ps
set clk_period 2778

# Port delays
# The maximum delays leave 80% of the cycle to the block. The minimum input
# delay is a short launch by the neighbour, and the negative minimum output
# delay is the neighbour's hold requirement.
set input_delay_max 556
set input_delay_min 56
set output_delay_max 556
set output_delay_min -56

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# At the top, rst_n only reaches the asynchronous pins of the reset
# synchronizer. A unit's rst_n comes from that synchronizer and stays timed.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "abt_top"} {
  set_false_path -from [get_ports rst_n]
}
