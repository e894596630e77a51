[tasks]
load_prove prove
load_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -Irtl -G Lanes=4 -f rtl/pgh_llr.f pgh_llr_load_props.sv --top pgh_llr_load
prep -top pgh_llr_load
memory_map

[files]
rtl ../../rtl
pgh_llr_load_props.sv
