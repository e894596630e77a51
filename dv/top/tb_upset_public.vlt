`verilator_config

// Open the TMR copies and RAM arrays to the upset DPI helper
public_flat_rw -module "pgh_tmr_copy" -var "copy_q"
public_flat_rw -module "pgh_ram_array_1p" -var "words_q"
public_flat_rw -module "pgh_ram_array_1r1w" -var "words_q"
