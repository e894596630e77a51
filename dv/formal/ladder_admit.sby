[tasks]
ring_prove prove
ring_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

# The retire walks come from pgh_cpl without the rest of its files, so the list is spelled out here
[script]
read_slang -Irtl -G Partitions=2 -G Contexts=7 rtl/pgh_pkg.sv rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv rtl/pgh_ladder_pkg.sv rtl/pgh_ladder_arbiter.sv rtl/pgh_ladder_admit.sv rtl/pgh_cpl_pkg.sv rtl/pgh_cpl_retire.sv pgh_ladder_admit_props.sv pgh_ladder_admit_formal.sv --top pgh_ladder_admit_formal
prep -top pgh_ladder_admit_formal
# Merge the three copies of each triplicated register, equal whenever no upset is injected
setattr -unset keep
setattr -unset keep w:*
opt_merge -share_all
opt_clean

[files]
rtl ../../rtl
pgh_ladder_admit_props.sv
pgh_ladder_admit_formal.sv
