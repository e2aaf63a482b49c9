`include "mk_assert.svh"

// Wallace tree of carry-save rows that takes NumIn vectors down to NumOut
module mk_bu_wallace
  import mk_pkg::*;
#(
    parameter int unsigned Width = ExtendedWidth,
    parameter int unsigned NumIn = 6,
    parameter int unsigned NumOut = 2,
    parameter bit EndAround = 1'b1
) (
    input  logic [Width-1:0] operand_i[ NumIn],
    output logic [Width-1:0] result_o [NumOut]
);

  // Vectors left after some rows of 3:2 counters
  function automatic int unsigned count_after(int unsigned count, int unsigned rows);
    int unsigned remaining = count;
    for (int unsigned row = 0; row < rows; row++) begin
      remaining = remaining - remaining / 3;
    end
    return remaining;
  endfunction

  function automatic int unsigned rows_needed(int unsigned count, int unsigned target);
    int unsigned rows = 0;
    while (count_after(
        count, rows
    ) > target) begin
      rows++;
    end
    return rows;
  endfunction

  localparam int unsigned Rows = rows_needed(NumIn, NumOut);

  for (genvar level = 0; level <= Rows; level++) begin : g_level
    localparam int unsigned Count = count_after(NumIn, level);
    logic [Width-1:0] vector[Count];

    if (level == 0) begin : g_first
      assign vector = operand_i;
    end else begin : g_row
      localparam int unsigned PrevCount = count_after(NumIn, level - 1);
      localparam int unsigned Groups = PrevCount / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        mk_bu_csa #(
            .Width    (Width),
            .EndAround(EndAround)
        ) u_csa (
            .a_i    (g_level[level-1].vector[3*group]),
            .b_i    (g_level[level-1].vector[3*group+1]),
            .c_i    (g_level[level-1].vector[3*group+2]),
            .sum_o  (vector[2*group]),
            .carry_o(vector[2*group+1])
        );
      end

      for (genvar rest = 3 * Groups; rest < PrevCount; rest++) begin : g_pass
        assign vector[rest-Groups] = g_level[level-1].vector[rest];
      end
    end
  end

  assign result_o = g_level[Rows].vector;

  `MK_ASSERT_INIT(CountCheck_A, count_after(NumIn, Rows) == NumOut)

endmodule
