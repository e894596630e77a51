`verilator_config

// Models keep their state in variables updated in order within one clock process
lint_off -rule BLKSEQ -file "*dv/top/*"
lint_off -rule PROCASSINIT -file "*dv/top/*"

// Helpers take int arguments and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"

// A codeword is 18,944 bits wide, past the default replication limit
lint_off -rule WIDTHCONCAT -file "*dv/top/*"

// The long checking tasks are compiled once each instead of inlined at every call. The
// scheduler does not see their blocking writes, so keep out of them, and out of every task
// they call, any blocking write to a signal that combinational logic reads.
lint_off -rule IMPURE -file "*dv/top/tb_pgh_top.sv"
