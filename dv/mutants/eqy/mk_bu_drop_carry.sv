// Every user of the carry-save row without end-around carry, side by side

`include "mk_assert.svh"

module mk_bu_drop_carry
  import mk_pkg::*;
(
    input  logic           clk_i,
    input  point_t         slot_i         [Lanes],
    input  logic   [ 95:0] narrow_value_i,
    input  logic   [191:0] wide_value_i,
    output logic   [ 95:0] sum_o,
    output point_t         narrow_result_o,
    output point_t         wide_result_o
);

  mk_bu_tree #(
      .Key(0)
  ) u_tree (
      .clk_i (clk_i),
      .slot_i(slot_i),
      .sum_o (sum_o)
  );

  mk_bu_reduce #(
      .Wide(1'b0)
  ) u_narrow (
      .clk_i   (clk_i),
      .value_i (narrow_value_i),
      .result_o(narrow_result_o)
  );

  mk_bu_reduce #(
      .Wide(1'b1)
  ) u_wide (
      .clk_i   (clk_i),
      .value_i (wide_value_i),
      .result_o(wide_result_o)
  );

endmodule
