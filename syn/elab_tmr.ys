# TMR copies must survive synthesis

# Read flat, as read_slang does by default
read_slang -Irtl rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv --top pgh_tmr_check
hierarchy -check -top pgh_tmr_check
synth -noabc -flatten -top pgh_tmr_check
stat

# Expect three flops per bit of each instance
select -assert-count 30 t:$_DFF_*

# Repeat with the hierarchy kept
design -reset
read_slang --keep-hierarchy -Irtl rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv --top pgh_tmr_check
hierarchy -check -top pgh_tmr_check
synth -noabc -top pgh_tmr_check
stat
select -assert-count 15 pgh_tmr_copy*u_first.u_copy_*/t:$_DFF_*
select -assert-count 15 pgh_tmr_copy*u_second.u_copy_*/t:$_DFF_*
select -assert-count 3 pgh_tmr_reg*u_first/t:pgh_tmr_copy*
select -assert-count 3 pgh_tmr_reg*u_second/t:pgh_tmr_copy*
select -assert-none pgh_tmr_reg*/t:$_*DFF* pgh_tmr_check/t:$_*DFF*

# Read as the layout flow does, flatten all but the copies and run every pass that merges flops
design -reset
read_slang --keep-hierarchy -Irtl rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv --top pgh_tmr_check
hierarchy -check -top pgh_tmr_check
setattr -mod -unset keep_hierarchy pgh_tmr_reg*
synth -flatten -hieropt -top pgh_tmr_check
opt -full
opt_merge -share_all
opt_dff -sat
abc -dff
opt_merge -share_all
opt_dff -sat
opt_clean -purge
stat
select -assert-count 30 t:$_DFF_*
select -assert-count 15 pgh_tmr_copy*u_first.u_copy_*/t:$_DFF_*
select -assert-count 15 pgh_tmr_copy*u_second.u_copy_*/t:$_DFF_*
select -assert-count 6 pgh_tmr_check/t:pgh_tmr_copy*
select -assert-none pgh_tmr_check/t:pgh_tmr_reg*
select -assert-none pgh_tmr_check/t:$_*DFF*

# Repeat with the Yosys front end, which shares one module among the identical copies
design -reset
read_verilog -sv -Irtl rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_check.sv
hierarchy -check -top pgh_tmr_check
setattr -mod -unset keep_hierarchy *pgh_tmr_reg*
synth -flatten -hieropt -top pgh_tmr_check
opt -full
opt_merge -share_all
opt_dff -sat
abc -dff
opt_merge -share_all
opt_dff -sat
opt_clean -purge
stat
select -assert-count 6 pgh_tmr_check/t:*pgh_tmr_copy*
select -assert-none pgh_tmr_check/t:*pgh_tmr_reg*
select -assert-count 5 *pgh_tmr_copy*/t:$_DFF_*
select -assert-none pgh_tmr_check/t:$_*DFF*

# Count the flops of every instance
setattr -mod -unset keep_hierarchy
flatten
select -assert-count 30 t:$_DFF_*
