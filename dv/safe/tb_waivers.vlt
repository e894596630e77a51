`verilator_config

// The testbench drives inputs with blocking assignments on the falling edge
lint_off -rule BLKSEQ -file "*dv/safe/*"
lint_off -rule PROCASSINIT -file "*dv/safe/*"

// The model counts in int and uses only the low bits of its arguments
lint_off -rule UNUSEDSIGNAL -file "*dv/safe/*"
lint_off -rule WIDTHEXPAND -file "*dv/safe/*"
lint_off -rule WIDTHTRUNC -file "*dv/safe/*"
