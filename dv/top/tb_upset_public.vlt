`verilator_config

// Open the TMR copies, their input and the RAM arrays to the upset DPI helper
public_flat_rw -module "pgh_tmr_copy" -var "copy_q"
public_flat_rd -module "pgh_tmr_reg" -var "d_i"
public_flat_rw -module "pgh_ram_array_1p" -var "words_q"
public_flat_rw -module "pgh_ram_array_1r1w" -var "words_q"
