# Gate-level synthesis of one unit

set top $::env(SYNTH_TOP)
set list $::env(SYNTH_LIST)
set out $::env(SYNTH_OUT)
set stdcell_lib $::env(STDCELL_LIB)
set sram_libs [split [string trim $::env(SRAM_LIBS)]]
set blackbox [string trim $::env(SYNTH_BLACKBOX)]
set delay_ps [expr {int($::env(CLOCK_PERIOD_NS) * 1000)}]

# Read the macros as black boxes
foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}

# Read the design with the hierarchy kept, so that the TMR copies stay apart
set slang_args [list --keep-hierarchy -Irtl -D PGH_SRAM_MACROS -f $list --top $top]
if {$blackbox ne ""} {
  lappend slang_args --blackboxed-module $blackbox
}
yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top

# Write the triplicated registers as elaborated, for the count of their copies in the netlist
yosys select pgh_tmr_reg*
yosys write_rtlil -selected $out.tmr.rtlil
yosys select -clear

# Keep the units below the top apart for the per-unit report
yosys setattr -mod -unset keep_hierarchy pgh_tmr_reg*
foreach unit $::env(SYNTH_UNITS) {
  yosys setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}

# Map to generic gates, then to the standard cells
yosys synth -flatten -noabc -top $top
yosys opt_clean -purge
yosys dfflibmap -liberty $stdcell_lib
yosys opt_clean
# Buffer high fanout nets in ABC, since the netlist is timed before any layout repair
set abc_script [join [list "+strash" "&get,-n" "&fraig,-x" "&put" "dc2" "strash" \
  "&get,-n" "&dch,-f" "&nf,-D,$delay_ps" "&put" "buffer,-p,-N,16" "topo" \
  "upsize,-D,$delay_ps,-T,120" "dnsize,-D,$delay_ps,-T,60" "stime,-p"] ";"]
yosys abc -liberty $stdcell_lib -D $delay_ps -script $abc_script
yosys setundef -zero
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys splitnets -ports -format __
yosys opt_clean -purge

# Report and write the netlist
yosys tee -q -o $out.stat.json stat -json -liberty $stdcell_lib {*}[concat {*}[lmap lib $sram_libs {list -liberty $lib}]]
yosys tee -o $out.stat.txt stat -liberty $stdcell_lib {*}[concat {*}[lmap lib $sram_libs {list -liberty $lib}]]
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v

# Drop the parameters of black-box instances, which the timing reader cannot parse
if {$blackbox ne ""} {
  set handle [open $out.v r]
  set netlist [read $handle]
  close $handle
  regsub -all "\n  $blackbox #\\(\[^;\]*?\n  \\) " $netlist "\n  $blackbox " netlist
  set handle [open $out.v w]
  puts -nonewline $handle $netlist
  close $handle
}
