`verilator_config

// Testbench helpers take int arguments and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/common/*"
