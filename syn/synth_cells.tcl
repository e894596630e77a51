# Cells of one unit by the blocks inside it

set top $::env(SYNTH_TOP)
set list $::env(SYNTH_LIST)
set out $::env(SYNTH_OUT)
set stdcell_lib $::env(STDCELL_LIB)
set sram_libs [split [string trim $::env(SRAM_LIBS)]]

# Read the macros as black boxes and the unit with every module kept
foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}
yosys read_slang --keep-hierarchy -Irtl -D PGH_SRAM_MACROS -f $list --top $top
yosys hierarchy -check -top $top
yosys setattr -mod -set keep_hierarchy 1 *

# Map each module on its own, without a delay target
yosys synth -noabc -top $top
yosys opt_clean -purge
yosys dfflibmap -liberty $stdcell_lib
yosys abc -liberty $stdcell_lib
yosys opt_clean -purge
yosys tee -q -o $out.cells.json stat -json -liberty $stdcell_lib
