`verilator_config

// Testbench processes share counters and queues, and helpers keep only the low bits of int fields
lint_off -rule BLKSEQ -file "*dv/bch/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/bch/*"
lint_off -rule PROCASSINIT -file "*dv/bch/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/bch/*"
