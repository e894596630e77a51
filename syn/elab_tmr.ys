# TMR copies must survive synthesis

# Read as the layout flow does, which flattens during elaboration
read_slang -Irtl rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv --top pgh_tmr_check
hierarchy -check -top pgh_tmr_check
synth -noabc -flatten -top pgh_tmr_check
stat

# Expect three flops per bit of each instance
select -assert-count 30 t:$_DFF_*

# Repeat with the hierarchy kept
design -reset
read_slang --keep-hierarchy -Irtl rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv --top pgh_tmr_check
hierarchy -check -top pgh_tmr_check
synth -noabc -top pgh_tmr_check
stat
select -assert-count 15 pgh_tmr_reg*u_first/t:$_DFF_*
select -assert-count 15 pgh_tmr_reg*u_second/t:$_DFF_*
select -assert-count 0 pgh_tmr_check/t:$_DFF_*
