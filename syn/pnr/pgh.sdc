# Pronghorn-LDPC layout constraints

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.1 [get_clocks clk]

# Budget half the period outside each boundary
# A unit's output budget and its neighbour's input budget then add up to one period, so a
# path that crosses a boundary meets the clock when both units meet their budgets. The
# minimum input delay stands for the clock-to-output time of a neighbour's flop, and the
# minimum output delay for the hold time of the flop that captures the output.
set boundary_max [expr {$clk_period / 2.0}]
set input_min 0.3
set output_min 0.0
set inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set reset [get_ports -quiet rst_ni]
set clock_pins [all_registers -clock_pins]
set reset_launched [expr {[llength $reset] && [llength $clock_pins] &&
  [current_design] ne "pgh_rst_sync"}]
set data_inputs $inputs
if {$reset_launched} {
  set data_inputs [lsearch -all -inline -not -exact $inputs $reset]
}

# Drive and load the ports like a neighbouring unit
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.01 [all_outputs]

# Launch every input, the reset included, from the clock of one of the unit's flops
# The neighbour's flop and the reset flop of pgh_rst_sync sit on the same balanced clock tree,
# so their clocks arrive as late as the clocks of the unit. Counted from the ideal edge, the
# reset released up to 0.9 ns too early at the end of a deep clock tree and failed removal, and
# a data input gained the whole clock latency of its capturing flop. The reference pin adds the
# propagated clock latency of the unit after clock tree synthesis, and clock tree skew is left
# to the clock uncertainty. A unit without flops keeps the ideal edge.
set input_reference {}
if {[llength $clock_pins]} {
  set input_reference [list -reference_pin [lindex $clock_pins 0]]
}
set_input_delay -max $boundary_max -clock clk {*}$input_reference $data_inputs
set_input_delay -min $input_min -clock clk {*}$input_reference $data_inputs
if {$reset_launched} {
  set_input_delay -max $boundary_max -clock clk {*}$input_reference $reset
  set_input_delay -min $input_min -clock clk {*}$input_reference $reset
}

# Capture the outputs at the clock of one of the unit's flops
# The flop that captures an output in the neighbouring unit sits on the same balanced clock tree,
# so its clock arrives as late as the clocks of this unit. Counted from the ideal edge, a path
# from a macro at the end of the tree lost its whole clock latency and failed setup. The skew
# between the reference flop and the launching flop is left to the clock uncertainty. A unit
# without flops keeps the ideal edge.
set output_reference {}
if {[llength $clock_pins]} {
  set output_reference [list -reference_pin [lindex $clock_pins 0]]
}
set_output_delay -max $boundary_max -clock clk {*}$output_reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$output_reference [all_outputs]

# Leave the raw reset of the reset synchronizer untimed
# Its input is the asynchronous reset from outside the block, and the two flops release it in
# step with the clock. Every other unit takes the synchronized reset and times it.
if {[current_design] eq "pgh_rst_sync"} {
  set_false_path -from [get_ports rst_ni]
}
