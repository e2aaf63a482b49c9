`verilator_config
// Each waiver names its reason.

// The package is shared by every unit and each unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*/mk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/mk_pkg.sv"

// Verilator models the disable iff of a concurrent assertion as a synchronous
// use of the reset, which the asynchronous flops then contradict
lint_off -rule SYNCASYNCNET

// The field name queue of the job structs is legal SystemVerilog; the warning
// is about C++ identifiers in Verilator's own output
lint_off -rule SYMRSVDWORD
