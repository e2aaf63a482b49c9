`verilator_config
// The package is shared by every unit and each unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*/mk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/mk_pkg.sv"
// The struct field name queue is legal SystemVerilog; the warning concerns C++ names in Verilator's own output
lint_off -rule SYMRSVDWORD
