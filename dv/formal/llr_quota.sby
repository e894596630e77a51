[tasks]
quota_p0 quota prove
quota_p1 quota prove
quota_p2 quota prove
quota_p3 quota prove
quota_p4 quota prove
quota_p5 quota prove
quota_p6 quota prove
quota_p7 quota prove
quota_cover cover
reserve_step_1 reserve prove
reserve_step_2 reserve prove
reserve_step_3 reserve prove
reserve_step_4 reserve prove
reserve_step_5 reserve prove
reserve_step_6 reserve prove
reserve_step_7 reserve prove
reserve_step_8 reserve prove
reserve_honoured reserve prove
reserve_prove reserve prove
reserve_quiescent_prove reserve prove
reserve_cover reserve cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
# Bitwuzla proves these tasks several times faster than Yices
smtbmc bitwuzla

[script]
quota_p0: read_slang -Irtl -D WATCHED=0 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p1: read_slang -Irtl -D WATCHED=1 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p2: read_slang -Irtl -D WATCHED=2 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p3: read_slang -Irtl -D WATCHED=3 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p4: read_slang -Irtl -D WATCHED=4 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p5: read_slang -Irtl -D WATCHED=5 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p6: read_slang -Irtl -D WATCHED=6 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_p7: read_slang -Irtl -D WATCHED=7 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
quota_cover: read_slang -Irtl -D WATCHED=0 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_1: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=1 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_2: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=2 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_3: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=3 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_4: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=4 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_5: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=5 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_6: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=6 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_7: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=7 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_step_8: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_STEP=8 -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_honoured: read_slang -Irtl -D CHECK_RESERVE -D STATE_LEMMA -D RESERVE_HONOURED -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_prove: read_slang -Irtl -D CHECK_RESERVE -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_quiescent_prove: read_slang -Irtl -D CHECK_RESERVE -D QUIESCENT_APPLY -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
reserve_cover: read_slang -Irtl -D CHECK_RESERVE -f rtl/pgh_llr.f pgh_llr_quota_props.sv --top pgh_llr_quota
prep -top pgh_llr_quota
# Merge the three copies of each triplicated register, equal whenever no upset is injected
setattr -unset keep
setattr -unset keep w:*
opt_merge -share_all
opt_clean
# Take the release counts as free values in the reserve sets, bounded by the facts proven in quota
reserve: cutpoint pgh_llr_quota/w:released pgh_llr_quota/w:released_total
reserve: opt_clean

[files]
rtl ../../rtl
pgh_llr_quota_props.sv
