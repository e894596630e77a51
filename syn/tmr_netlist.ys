# TMR netlist for the upset test

# Read flat, as read_slang does by default, so that only the keep attributes guard the copies
read_slang -Irtl -D SYNTHESIS rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_netlist.sv --top pgh_tmr_netlist
hierarchy -check -top pgh_tmr_netlist

# Map to generic gates with the usual optimization set
synth -flatten -top pgh_tmr_netlist
opt -full
opt_merge -share_all
opt_dff
abc
opt_clean -purge
stat

# Expect three flops per bit (7, 5, 12 and 1 bits)
select -assert-count 75 t:$_*DFF*
select -assert-count 75 t:$_DFF_*
select -assert-none t:$_*LATCH*

# Read again with the hierarchy kept, as the layout flow reads
design -reset
read_slang --keep-hierarchy -Irtl -D SYNTHESIS rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv syn/pgh_tmr_netlist.sv --top pgh_tmr_netlist
hierarchy -check -top pgh_tmr_netlist

# Flatten everything but the copies, then run every pass that merges equal flops
setattr -mod -unset keep_hierarchy pgh_tmr_reg*
synth -flatten -hieropt -top pgh_tmr_netlist
opt -full
opt_merge -share_all
opt_dff -sat
abc -dff
opt -full
opt_merge -share_all
opt_dff -sat
opt_clean -purge

# Expect three kept copies of each register with one plain flop per bit (7, 5, 12 and 1 bits)
select -assert-count 75 t:$_DFF_*
select -assert-count 21 pgh_tmr_copy*.u_control.u_copy_*/t:$_DFF_*
select -assert-count 15 pgh_tmr_copy*.u_pointer.u_copy_*/t:$_DFF_*
select -assert-count 36 pgh_tmr_copy*.u_settings.u_copy_*/t:$_DFF_*
select -assert-count 3 pgh_tmr_copy*.u_flag.u_copy_*/t:$_DFF_*
select -assert-count 12 pgh_tmr_netlist/t:pgh_tmr_copy*
select -assert-none pgh_tmr_netlist/t:pgh_tmr_reg*
select -assert-none pgh_tmr_netlist/t:$_*DFF*

# Dissolve the copies for the upset test; no optimization runs after this
setattr -mod -unset keep_hierarchy
flatten
opt_clean -purge
hierarchy -check -top pgh_tmr_netlist

# Name each flop after the copy bit it drives, or through an inverter where abc stored it inverted
rename -wire -suffix _reg t:$_DFF_*
autoname t:$_DFF_*
stat

# Expect no other storage
select -assert-none pgh_tmr_netlist/t:pgh_tmr_*
select -assert-count 75 t:$_*DFF*
select -assert-count 75 t:$_DFF_*
select -assert-none t:$_*LATCH*
