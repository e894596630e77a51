rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_match_argmax.sv
rtl/pgh_apb_target.sv
rtl/pgh_safe.sv
