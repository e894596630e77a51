# Slow-corner timing of one synthesized unit

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# Read the cells, the slow corner and the netlist
read_lef $::env(TECH_LEF)
read_lef $::env(STDCELL_LEF)
foreach lef [split [string trim $::env(SRAM_LEFS)]] {
  read_lef $lef
}
read_liberty $::env(STDCELL_LIB)
foreach lib [split [string trim $::env(SRAM_LIBS)]] {
  read_liberty $lib
}
if {[file exists $out.blackbox.v]} {
  read_verilog $out.blackbox.v
}
read_verilog $out.v
link_design $top
source syn/pgh.sdc

# Buffer by gain before placement, because ABC cannot see the fanout of a net that leaves
# its module and plain repair_design leaves unplaced nets as they are. Wires count as zero.
repair_design -pre_placement -buffer_gain 4.0

# Time data pins only, because the reset nets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Report the worst paths, the slack summary and every failing endpoint
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 3 > $out.paths.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 3 > $out.endpoints.txt
report_worst_slack -max -digits 3
report_tns -digits 3
