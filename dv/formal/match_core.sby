[tasks]
prove_small small prove
cover_small small cover
prove_full full prove
cover_full full cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
small: read_slang -Irtl -G Channels=3 -G Engines=2 -f rtl/pgh_match.f pgh_match_core_formal.sv pgh_match_core_props.sv --top pgh_match_core_formal
full: read_slang -Irtl -G Channels=8 -G Engines=4 -f rtl/pgh_match.f pgh_match_core_formal.sv pgh_match_core_props.sv --top pgh_match_core_formal
prep -top pgh_match_core_formal

[files]
rtl ../../rtl
pgh_match_core_formal.sv
pgh_match_core_props.sv
