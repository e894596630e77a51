rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_fifo.sv
rtl/pgh_regs_pkg.sv
rtl/pgh_regs_apply.sv
rtl/pgh_regs_fetch.sv
rtl/pgh_regs_partition.sv
rtl/pgh_regs.sv
