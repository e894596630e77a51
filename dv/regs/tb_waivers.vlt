`verilator_config

// The testbench drives inputs with blocking assignments on the falling edge
lint_off -rule BLKSEQ -file "*dv/regs/*"
lint_off -rule PROCASSINIT -file "*dv/regs/*"

// Helpers take int arguments and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/regs/*"
lint_off -rule WIDTHEXPAND -file "*dv/regs/*"
lint_off -rule WIDTHTRUNC -file "*dv/regs/*"
