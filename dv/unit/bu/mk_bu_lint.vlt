`verilator_config
// The shared package holds constants for every unit, and a unit linted alone uses few of them
lint_off -rule UNUSEDPARAM -file "*/mk_pkg.sv"
// last_radix looks at two bits of log_n only, and the struct field name queue is not C++ here
lint_off -rule UNUSEDSIGNAL -file "*/mk_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/mk_pkg.sv"
// The assertion macros sample rst_ni in disable iff, which is not a synchronous flop of it
lint_off -rule SYNCASYNCNET -file "*/mk_bu.sv"
