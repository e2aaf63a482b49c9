`include "mk_assert.svh"

// One output of the radix-16 shift butterfly, sum_n slot_n * 2^(12*n*Key mod 192),
// in binary before reduction. The sixteen 64-bit slots are cut into words and merged
// into few operands as in "Low-Complexity VLSI Design of Large Integer Multipliers for
// Fully Homomorphic Encryption", section III-A: Key = 0 sums sixteen 96-bit operands,
// every other Key six or eight 192-bit operands with end-around carries. The carry-save
// result is resolved by a segmented adder over stages 3 and 4, and sum_o is left
// unregistered so that the reduction can start in stage 4.
module mk_bu_tree
  import mk_pkg::*;
#(
    parameter  int unsigned Key   = 1,
    localparam int unsigned Width = (Key == 0) ? HalfExtendedWidth : ExtendedWidth
) (
    input  logic               clk_i,
    input  point_t             slot_i[Lanes],
    output logic   [Width-1:0] sum_o
);

  localparam int unsigned WordBits = 12;
  localparam int unsigned SegmentBits = 24;
  localparam bit EndAround = (Key != 0);

  // Largest power of two dividing Key, 4 for Key = 0
  function automatic int unsigned valuation(int unsigned value);
    int unsigned result = 0;
    if (value == 0) return 4;
    while (((value >> result) & 1) == 0) begin
      result++;
    end
    return result;
  endfunction

  // Merged operand shape: inputs sharing a shift are grouped, words of 2^v are chunked
  localparam int unsigned Val = valuation(Key);
  localparam int unsigned ChunkBits = WordBits << Val;
  localparam int unsigned NumChunks = (PointWidth + ChunkBits - 1) / ChunkBits;
  localparam int unsigned ExtBits = NumChunks * ChunkBits;
  localparam int unsigned NumGroups = 1 << Val;
  localparam int unsigned GroupSize = Lanes >> Val;
  localparam int unsigned NumOps = (Key == 0) ? Lanes : NumGroups * NumChunks;
  localparam int unsigned NumFirst = (Key == 0) ? 4 : 2;

  logic [Width-1:0] operand[NumOps];
  logic [Width-1:0] first[NumFirst];
  logic [Width-1:0] first_q[NumFirst];
  logic [Width-1:0] pair[2];

  // Operand merge
  if (Key == 0) begin : g_zero_ops
    for (genvar n = 0; n < Lanes; n++) begin : g_op
      assign operand[n] = Width'(slot_i[n]);
    end
  end else begin : g_merged_ops
    always_comb begin
      logic [ExtBits-1:0] extended;
      int unsigned n;
      logic [7:0] position;
      for (int unsigned op = 0; op < NumOps; op++) begin
        operand[op] = '0;
      end
      for (int unsigned group = 0; group < NumGroups; group++) begin
        for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
          for (int unsigned member = 0; member < GroupSize; member++) begin
            n = group * GroupSize + member;
            extended = ExtBits'(slot_i[n]);
            position = 8'(((n * Key + (chunk << Val)) & (Lanes - 1)) * WordBits);
            operand[group*NumChunks+chunk][position+:ChunkBits] =
                extended[chunk*ChunkBits+:ChunkBits];
          end
        end
      end
    end
  end

  // Stage 2: carry-save tree
  mk_bu_wallace #(
      .Width    (Width),
      .NumIn    (NumOps),
      .NumOut   (NumFirst),
      .EndAround(EndAround)
  ) u_first (
      .operand_i(operand),
      .result_o (first)
  );

  always_ff @(posedge clk_i) begin
    first_q <= first;
  end

  // Stage 3: rest of the tree
  if (NumFirst > 2) begin : g_second
    mk_bu_wallace #(
        .Width    (Width),
        .NumIn    (NumFirst),
        .NumOut   (2),
        .EndAround(EndAround)
    ) u_second (
        .operand_i(first_q),
        .result_o (pair)
    );
  end else begin : g_direct
    assign pair = first_q;
  end

  // Stages 3 and 4: segmented carry-propagate add
  mk_bu_adder #(
      .Width      (Width),
      .SegmentBits(SegmentBits),
      .EndAround  (EndAround)
  ) u_adder (
      .clk_i(clk_i),
      .a_i  (pair[0]),
      .b_i  (pair[1]),
      .sum_o(sum_o)
  );

  `MK_ASSERT_INIT(KeyCheck_A, Key < Lanes)
  `MK_ASSERT_INIT(OpsCheck_A, (Key == 0) || (NumOps == 6) || (NumOps == 8))

endmodule
