# Design read of the timing runs

# Read the cells, the slow corner, the timing models and the netlist, then constrain it
read_lef $::env(TECH_LEF)
read_lef $::env(STDCELL_LEF)
foreach lef [split [string trim $::env(SRAM_LEFS)]] {
  read_lef $lef
}
read_liberty $::env(STDCELL_LIB)
foreach lib [split [string trim $::env(SRAM_LIBS)]] {
  read_liberty $lib
}
foreach lib [split [string trim $::env(SYNTH_MODEL_LIBS)]] {
  read_lef [file rootname $lib].lef
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_TOP)
source syn/pgh.sdc
