`verilator_config
// A reduced build leaves the second datapath's or carry resolution's nets at the top level without a reader
lint_off -rule UNUSEDSIGNAL -file "*/mk_engine.sv"
