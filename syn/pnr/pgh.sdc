# Pronghorn-LDPC layout constraints

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.1 [get_clocks clk]

# Budget each port from the timing of the whole design
# syn/pnr/budgets.tsv gives the maximum delay of every port that a timed path crosses in the
# top-level run. Each side of a boundary gets a wiring reserve for its pin and half of the
# slack that is left, and a unit's output budget and its neighbour's input budget add up to at
# least one period, so a path that crosses a boundary meets the clock when both units meet
# their budgets. A data port without a row has no timed path in the top, so it gets the whole
# period inside the unit. The top does not time the reset, and a reset input without a row keeps
# half the period. The minimum input delay stands for the clock-to-output time of a neighbour's
# flop, and the minimum output delay for the hold time of the flop that captures the output.
set untimed_max 0.0
set reset_max [expr {$clk_period / 2.0}]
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

# Read the rows of this unit
# The flow runs a copy of this file from its results folder, so it names the table in
# PNR_BUDGETS, and a timing run outside the flow finds the table beside this file
if {[info exists ::env(PNR_BUDGETS)]} {
  set budget_table $::env(PNR_BUDGETS)
} else {
  set budget_table [file join [file dirname [file normalize [info script]]] budgets.tsv]
}
if {![file readable $budget_table]} {
  error "pgh.sdc: no port budgets $budget_table"
}

# Name the bus of a port bit, as the layout flow (name[3]) or the synthesis (name_3_) writes it
proc bus_name {port} {
  regsub {(\[\d+\]|_\d+_)$} [get_full_name $port] {} name
  return $name
}

set port_names {}
foreach port [concat [all_inputs] [all_outputs]] {
  lappend port_names [bus_name $port]
}
set budgets [dict create]
set bit_rows [dict create]
set handle [open $budget_table r]
set number 0
foreach line [split [read $handle] "\n"] {
  incr number
  if {$line eq "" || [string index $line 0] eq "#" || $line eq "module\tport\tdirection\tmax_delay_ns"} {
    continue
  }
  set fields [split $line "\t"]
  lassign $fields module port direction delay
  if {[llength $fields] != 4 || $direction ni {input output} || ![string is double -strict $delay]} {
    close $handle
    error "pgh.sdc: $budget_table:$number: unparsed line: $line"
  }
  if {$module eq [current_design]} {
    set bus $port
    regexp {^(.*)\[\d+\]$} $port -> bus
    if {$bus ni $port_names} {
      close $handle
      error "pgh.sdc: $budget_table:$number: no port $bus in [current_design]"
    }
    if {$bus ne $port} {
      dict incr bit_rows "$bus $direction"
    }
    dict set budgets "$port $direction" $delay
  }
}
close $handle

# Count the bits of each bus, so that the rows per bit serve only a bus of their width
set widths [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  dict incr widths [bus_name $port]
}

# Group the ports by their maximum delay
# A bit takes its own row where the table has one for every bit of a bus of the same width,
# and the row of its bus otherwise.
proc budget_groups {ports direction default} {
  upvar budgets budgets bit_rows bit_rows widths widths
  set groups [dict create]
  foreach port $ports {
    set name [bus_name $port]
    set delay $default
    if {[dict exists $budgets "$name $direction"]} {
      set delay [dict get $budgets "$name $direction"]
    }
    if {[dict exists $bit_rows "$name $direction"] &&
        [dict get $bit_rows "$name $direction"] == [dict get $widths $name] &&
        [regexp {(?:_(\d+)_|\[(\d+)\])$} [get_full_name $port] -> index other]} {
      set bit "$name\[$index$other\] $direction"
      if {[dict exists $budgets $bit]} {
        set delay [dict get $budgets $bit]
      }
    }
    dict lappend groups $delay $port
  }
  return $groups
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
dict for {delay ports} [budget_groups $data_inputs input $untimed_max] {
  set_input_delay -max $delay -clock clk {*}$input_reference $ports
}
set_input_delay -min $input_min -clock clk {*}$input_reference $data_inputs
if {$reset_launched} {
  dict for {delay ports} [budget_groups $reset input $reset_max] {
    set_input_delay -max $delay -clock clk {*}$input_reference $ports
  }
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
dict for {delay ports} [budget_groups [all_outputs] output $untimed_max] {
  set_output_delay -max $delay -clock clk {*}$output_reference $ports
}
set_output_delay -min $output_min -clock clk {*}$output_reference [all_outputs]

# Leave the raw reset of the reset synchronizer untimed
# Its input is the asynchronous reset from outside the block, and the two flops release it in
# step with the clock. Every other unit takes the synchronized reset and times it.
if {[current_design] eq "pgh_rst_sync"} {
  set_false_path -from [get_ports rst_ni]
}
