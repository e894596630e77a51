# Reset checks by flow stage

# Find the stage script that is running
set ::pnr_stage ""
for {set level 1} {$level <= [info frame]} {incr level} {
  set frame [info frame $level]
  if {[dict exists $frame cmd] &&
      [regexp {include_file \S*/(\w+)\.tcl} [dict get $frame cmd] -> ::pnr_stage]} {
    break
  }
}

# Time data pins only until the reset tree is buffered
# The reset net drives every flop unbuffered until repair_design runs in the resize stage,
# so recovery and removal are checked from detailed placement on.
set ::pnr_unplaced_stages {synth_odb floorplan macro_place tapcell pdn global_place_skip_io
  io_placement global_place resize}
if {[lsearch -exact $::pnr_unplaced_stages $::pnr_stage] >= 0} {
  set ::sta_recovery_removal_checks_enabled 0
} else {
  set ::sta_recovery_removal_checks_enabled 1
}
puts "pnr: stage $::pnr_stage, recovery and removal checks $::sta_recovery_removal_checks_enabled"
