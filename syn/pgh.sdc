# Pronghorn-LDPC clock and boundary constraints

set period $::env(CLOCK_PERIOD_NS)
create_clock -name clk -period $period [get_ports clk_i]

# Budget half the period on each side of a unit boundary, so that the two sides add up to one period
set boundary [expr {$period / 2.0}]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $boundary -clock clk $data_inputs
set_output_delay $boundary -clock clk [all_outputs]

# The reset is asynchronous and its tree is built in layout, so it is not timed here
set_false_path -from [get_ports rst_ni]
