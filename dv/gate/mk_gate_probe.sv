// Stand-in for the sequencer's scope, read by the testbench's phase counter

module mk_gate_probe;

  logic comp_active;

  assign comp_active = 1'b0;

endmodule
