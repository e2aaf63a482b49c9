// Cycle budget of one test

`include "mk_assert.svh"

// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
module mk_tb_watchdog
  import mk_pkg::*;
(
    input  logic        clk_i,
    input  logic [63:0] budget_i,
    output logic        expired_o
);

  longint unsigned cycles_q = 0;

  always @(posedge clk_i) cycles_q <= cycles_q + 1;

  assign expired_o = 64'(cycles_q) >= budget_i;

endmodule
