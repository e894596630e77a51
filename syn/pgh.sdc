# Pronghorn-LDPC clock and boundary constraints

# Time a unit alone with the constraints of its layout, whose port budgets come from the
# timing of the whole top (syn/pnr/budgets.tsv)
if {[current_design] ne "pgh_top"} {
  source [file join [file dirname [file normalize [info script]]] pnr pgh.sdc]
  return
}

set period $::env(CLOCK_PERIOD_NS)
create_clock -name clk -period $period [get_ports clk_i]

# Budget a third of the period outside each port of the block
# This is the block's contract with the chip: a path into the block may take a third of the
# period before it, and a path out of it leaves a third to the logic that captures it.
set boundary [expr {$period / 3.0}]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $boundary -clock clk $data_inputs
set_output_delay $boundary -clock clk [all_outputs]

# The reset is asynchronous and its tree is built in layout, so it is not timed here
set_false_path -from [get_ports rst_ni]
