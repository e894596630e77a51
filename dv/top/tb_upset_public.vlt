`verilator_config

// Open the TMR copies, their input and the RAM arrays to the upset DPI helper for reading
public_flat_rd -module "pgh_tmr_copy" -var "copy_q"
public_flat_rd -module "pgh_tmr_reg" -var "d_i"
public_flat_rd -module "pgh_ram_array_1p" -var "words_q"
public_flat_rd -module "pgh_ram_array_1r1w" -var "words_q"

// The upset writers flip these with blocking writes beside the clocked ones. A flip lasts
// until the next clocked write, as an upset does.
lint_off -rule BLKANDNBLK -file "*rtl/pgh_tmr_copy.sv" -match "*copy_q*"
lint_off -rule BLKANDNBLK -file "*rtl/pgh_ram_array_1p.sv" -match "*words_q*"
lint_off -rule BLKANDNBLK -file "*rtl/pgh_ram_array_1r1w.sv" -match "*words_q*"
