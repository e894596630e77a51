# Sign-off figures of one unit

source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(PNR_STAGE)] ? $::env(PNR_STAGE) : "6_final"}]
set sdc $stage.sdc

# Time the layout against another constraint file, given by PNR_SIGNOFF_SDC
# load_design reads the constraint file by its path from the results folder.
if {[info exists ::env(PNR_SIGNOFF_SDC)] && $::env(PNR_SIGNOFF_SDC) ne ""} {
  set up [lrepeat [llength [file split [file normalize $::env(RESULTS_DIR)]]] ..]
  set sdc [file join {*}$up {*}[lrange [file split [file normalize $::env(PNR_SIGNOFF_SDC)]] 1 end]]
}
load_design $stage.odb $sdc
set_propagated_clock [all_clocks]
set ::sta_recovery_removal_checks_enabled 1
if {[file exists $::env(RESULTS_DIR)/$stage.spef]} {
  read_spef $::env(RESULTS_DIR)/$stage.spef
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics estimated
}

set out [open $::env(PNR_REPORT) w]
proc figure {name args} {
  puts $::out "$name [join $args { }]"
}
figure unit $::env(DESIGN_NAME)
figure parameters [expr {[info exists ::env(VERILOG_TOP_PARAMS)] && $::env(VERILOG_TOP_PARAMS) ne "" ?
  [join $::env(VERILOG_TOP_PARAMS) { }] : "default"}]
figure stage $stage
figure parasitics $parasitics

# Count cells and macros and measure the core
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
figure cells $cells
figure macros $macros
figure core_area_um2 [format %.0f $core_area]
figure utilization_percent [format %.1f [expr {100.0 * $cell_area / $core_area}]]

# Count nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figure unrouted_nets $unrouted

# Count the router's violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  figure drc_violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
} else {
  figure drc_violations missing
}

# Count ports and endpoints that no constraint reaches
with_output_to_variable setup_warnings {
  check_setup -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock -loops
}
puts $setup_warnings
set unconstrained 0
foreach {match count} [regexp -all -inline {There (?:is|are) (\d+)} $setup_warnings] {
  incr unconstrained $count
}
figure unconstrained $unconstrained

# Slack at each corner, reset recovery and removal included
foreach corner $::env(CORNERS) {
  figure setup_wns_ns $corner [format %.3f [sta::worst_slack -corner $corner -max]]
  figure setup_tns_ns $corner [format %.3f [sta::total_negative_slack -corner $corner -max]]
  figure hold_wns_ns $corner [format %.3f [sta::worst_slack -corner $corner -min]]
  figure hold_tns_ns $corner [format %.3f [sta::total_negative_slack -corner $corner -min]]
}

# Worst reset recovery and removal slack, or none where no flop has an asynchronous reset
foreach corner $::env(CORNERS) {
  foreach {name delay} {recovery_wns_ns max removal_wns_ns min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      figure $name $corner none
    } else {
      figure $name $corner [format %.3f [sta::time_sta_ui [[lindex $ends 0] slack]]]
    }
  }
}
close $out

# Write the worst paths for the designers
set paths $::env(PNR_REPORT).paths
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 3 >> $paths
  }
}
report_checks -path_group asynchronous -path_delay min_max -digits 3 >> $paths
