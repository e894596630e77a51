rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_scrub_patrol.sv
rtl/pgh_scrub_refresh.sv
rtl/pgh_apb_target.sv
rtl/pgh_scrub.sv
