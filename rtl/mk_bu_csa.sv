`include "mk_assert.svh"

// One row of full adders that turns three vectors into a sum and a carry vector
module mk_bu_csa
  import mk_pkg::*;
#(
    parameter int unsigned Width = ExtendedWidth,
    parameter bit EndAround = 1'b1
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  logic [Width-1:0] majority;

  assign sum_o = a_i ^ b_i ^ c_i;
  assign majority = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);

  if (EndAround) begin : g_wrap
    // 2^Width = 1 modulo 2^192 - 1 and so modulo p, so the top carry wraps to bit 0
    assign carry_o = {majority[Width-2:0], majority[Width-1]};
  end else begin : g_drop
    // Every vector of a tree of non-negative operands stays below their total, which
    // the owner sizes to fit in Width bits, so the top carry is always zero.
    /* verilator lint_off UNUSEDSIGNAL */  // top majority bit is zero by sizing
    logic top_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign top_unused = majority[Width-1];
    assign carry_o = {majority[Width-2:0], 1'b0};
  end

  `MK_ASSERT_INIT(WidthCheck_A, Width >= 2)

endmodule
