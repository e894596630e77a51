[tasks]
conserve_prove prove
conserve_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

# The buffer RAMs are replaced by a stand-in, so the list is spelled out here
[script]
read_slang -Irtl -G Lanes=4 rtl/pgh_pkg.sv rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv rtl/pgh_fifo.sv pgh_ram_1p_stub.sv rtl/pgh_llr_quota.sv rtl/pgh_llr_load.sv rtl/pgh_llr.sv pgh_llr_load_props.sv pgh_llr_props.sv --top pgh_llr
prep -top pgh_llr
# Merge the three copies of each triplicated register, equal whenever no upset is injected
setattr -unset keep
setattr -unset keep w:*
opt_merge -share_all
opt_clean
memory_map

[files]
rtl ../../rtl
pgh_ram_1p_stub.sv
pgh_llr_load_props.sv
pgh_llr_props.sv
