# Slow-corner timing of one synthesized unit

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set netlist $::env(SYNTH_NETLIST)
set model_libs [split [string trim $::env(SYNTH_MODEL_LIBS)]]
set model_cell [string trim $::env(SYNTH_MODEL_CELL)]
set model_out [string trim $::env(SYNTH_MODEL_OUT)]

proc fail {message} {
  puts "sta FAILED: $message"
  exit 1
}

# Read and constrain the design as every timing run does
source syn/read_design.tcl

# Check that every instance of a modelled unit links to its model
if {$model_cell ne ""} {
  set model [get_lib_cells -quiet $model_cell/$model_cell]
  if {[llength $model] == 0} {
    fail "no model cell $model_cell in [join $model_libs]"
  }
  set linked [get_cells -quiet -hierarchical -filter "ref_name == $model_cell"]
  if {[llength $linked] == 0} {
    fail "no instance of $model_cell in $netlist"
  }
  foreach instance $linked {
    set library [get_name [get_property [get_property $instance liberty_cell] library]]
    if {$library ne $model_cell} {
      fail "[get_full_name $instance] links to library $library, not to the model"
    }
    puts "sta: [get_full_name $instance] linked to $library/$model_cell,\
      [llength [get_pins -of_objects $instance]] pins"
  }
}

# Buffer by gain before placement, because ABC cannot see the fanout of a net that leaves
# its module and plain repair_design leaves unplaced nets as they are. Wires count as zero.
repair_design -pre_placement -buffer_gain 4.0

# Time data pins only, because the reset nets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Report the worst paths, every endpoint and the paths of the failing ones
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 3 > $out.paths.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 3 > $out.endpoints.txt
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
  -format summary -digits 3 > $out.failing.txt
report_worst_slack -max -digits 3
report_tns -digits 3

# Report the paths into and out of the modelled units
if {$model_cell ne ""} {
  set model_inputs [get_pins -of_objects $linked -filter "direction == input"]
  set model_outputs [get_pins -of_objects $linked -filter "direction == output"]
  report_checks -path_delay max -to $model_inputs -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -fields {fanout cap slew} -digits 3 > $out.model_in.txt
  report_checks -path_delay max -to $model_inputs -group_path_count 1000000 -endpoint_path_count 1 \
    -format summary -digits 3 >> $out.model_in.txt
  report_checks -path_delay max -through $model_outputs -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -fields {fanout cap slew} -digits 3 > $out.model_out.txt
  report_checks -path_delay max -through $model_outputs -group_path_count 1000000 \
    -endpoint_path_count 1 -format summary -digits 3 >> $out.model_out.txt
}

# Write the timing model of the unit for the run that instantiates it
# The port delays of the unit are set aside while the model is made, so its arcs hold the
# delays inside the unit only and the instantiating run adds its own paths to them.
if {$model_out ne ""} {
  write_timing_model -library_name $top -cell_name $top $model_out
  if {![file exists $model_out]} {
    fail "no timing model written to $model_out"
  }
  puts "sta: timing model $model_out"

  # Write a LEF block of the unit's area with its pins, since OpenROAD links only cells
  # with a LEF master. Every pin sits at the origin, because nothing is placed.
  set side [format %.3f [expr {sqrt([rsz::design_area]) * 1e6}]]
  set handle [open [file rootname $model_out].lef w]
  puts $handle "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $handle "MACRO $top\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE $side BY $side ;"
  foreach port [get_ports *] {
    set name [get_full_name $port]
    set direction [string toupper [get_property $port direction]]
    set use [expr {$name eq "clk_i" ? "CLOCK" : "SIGNAL"}]
    puts $handle "  PIN $name\n    DIRECTION $direction ;\n    USE $use ;"
    puts $handle "    PORT\n      LAYER Metal2 ;\n        RECT 0 0 0.1 0.1 ;\n    END\n  END $name"
  }
  puts $handle "END $top\n\nEND LIBRARY"
  close $handle
}

# Check for unconstrained endpoints and ports
# check_setup returns 1 when it finds nothing, and lists each finding with its pins.
if {[catch {check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
  > $out.checks.txt} clean]} {
  fail "check_setup failed: $clean"
}
set handle [open $out.checks.txt r]
set findings 0
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Warning: There (?:is|are) (\d+) } $line -> count]} {
    incr findings $count
  } elseif {$line ne "" && ![string match "  *" $line]} {
    close $handle
    fail "unparsed line in $out.checks.txt: $line"
  }
}
close $handle
if {$clean ne "1" && $clean ne "0" || ($clean eq "1") != ($findings == 0)} {
  fail "check_setup returned $clean with $findings findings in $out.checks.txt"
}
puts "unconstrained $findings"

# Fail on a negative slack or an untimed design
set worst [sta::worst_slack -max]
if {![string is double -strict $worst] || $worst > 1e20} {
  fail "no constrained path"
}
if {$findings > 0} {
  fail "$findings findings of unconstrained endpoints or ports in $out.checks.txt"
}
if {$worst < 0} {
  fail "worst slack [format %.3f $worst] ns is negative"
}
