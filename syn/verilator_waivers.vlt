`verilator_config

// The package serves every unit, so a build of one unit leaves parts of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/pgh_pkg.sv"

// The assertion macros use rst_ni in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// The arbiter shares the decoder's file list but not its package
lint_off -rule UNUSEDPARAM -file "*rtl/pgh_bch_pkg.sv"

// Status outputs that the top does not use are left open on purpose
lint_off -rule PINCONNECTEMPTY -file "*rtl/pgh_top.sv"
