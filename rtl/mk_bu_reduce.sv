`include "mk_assert.svh"

// Additions-only reduction of a 192-bit (Wide) or 96-bit value to a canonical point.
// We add the positive 64-bit terms of the reference's congruence, the complements of the
// negative ones and a constant that cancels the complements' offset, which leaves a
// 67-bit positive sum in carry-save form. Stage 5 folds its bits above 2^64 back with
// 2^64 = 2^32 - 1 and forms the folded sum V less 0, p and 2p, still in carry-save form.
// Their segmented adds resolve in stage 6, which keeps the one that is canonical, so no
// carry runs further than 17 bits in a stage. Stage 7 only registers the result again.
module mk_bu_reduce
  import mk_pkg::*;
#(
    parameter bit Wide = 1'b1,
    localparam int unsigned Width = Wide ? ExtendedWidth : HalfExtendedWidth
) (
    input  logic               clk_i,
    input  logic   [Width-1:0] value_i,
    output point_t             result_o
);

  localparam int unsigned HalfBits = 32;
  localparam int unsigned SumBits = PointWidth + 3;
  localparam int unsigned NumTerms = Wide ? 5 : 4;
  localparam int unsigned Candidates = 3;
  localparam int unsigned CandidateBits = 68;
  localparam int unsigned CandidateSegmentBits = 17;
  localparam int unsigned SignBit = 66;
  localparam logic [CandidateBits-1:0] SignOffset[Candidates] = '{
      '0,
      (CandidateBits'(1) << SignBit) - CandidateBits'(Modulus),
      (CandidateBits'(1) << SignBit) - 2 * CandidateBits'(Modulus)
  };
  localparam logic [PointWidth-1:0] Epsilon = 64'h0000_0000_FFFF_FFFF;
  // p - s * (2^64 - 1 mod p) for s complemented terms
  localparam logic [PointWidth-1:0] OffsetTwo = 64'hFFFF_FFFD_0000_0005;
  localparam logic [PointWidth-1:0] OffsetOne = 64'hFFFF_FFFE_0000_0003;

  logic [HalfBits-1:0] d, e, f;
  logic [SumBits-1:0] term[NumTerms];
  logic [SumBits-1:0] pair[2];
  logic [SumBits-1:0] pair_q[2];
  logic [SumBits-PointWidth-1:0] high_sum, high_less;
  logic [HalfBits+2:0] high_fold;
  logic [CandidateBits-1:0] folded[2];
  logic [CandidateBits-1:0] candidate[Candidates][2];
  // Only the low 64 bits and the sign bit of each difference are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CandidateBits-1:0] difference[Candidates];
  /* verilator lint_on UNUSEDSIGNAL */
  point_t result_d, result_q;
  point_t output_q;

  // Stage 4: terms and their carry-save sum
  assign f = value_i[0+:HalfBits];
  assign e = value_i[HalfBits+:HalfBits];
  assign d = value_i[2*HalfBits+:HalfBits];

  if (Wide) begin : g_eq4
    // z = (2^32 e + f) + (2^32 d + a) - (2^32 b + c) - (2^32 a + d)
    logic [HalfBits-1:0] a, b, c;
    assign c = value_i[3*HalfBits+:HalfBits];
    assign b = value_i[4*HalfBits+:HalfBits];
    assign a = value_i[5*HalfBits+:HalfBits];
    assign term[0] = SumBits'({e, f});
    assign term[1] = SumBits'({d, a});
    logic [PointWidth-1:0] negative_bc, negative_ad;
    assign negative_bc = ~{b, c};
    assign negative_ad = ~{a, d};
    assign term[2] = SumBits'(negative_bc);
    assign term[3] = SumBits'(negative_ad);
    assign term[4] = SumBits'(OffsetTwo);
  end else begin : g_eq12
    // z = (2^32 e + f) + 2^32 d - d
    assign term[0] = SumBits'({e, f});
    assign term[1] = SumBits'({d, HalfBits'(0)});
    logic [PointWidth-1:0] negative_d;
    assign negative_d = ~{HalfBits'(0), d};
    assign term[2] = SumBits'(negative_d);
    assign term[3] = SumBits'(OffsetOne);
  end

  mk_bu_wallace #(
      .Width    (SumBits),
      .NumIn    (NumTerms),
      .NumOut   (2),
      .EndAround(1'b0)
  ) u_terms (
      .operand_i(term),
      .result_o (pair)
  );

  always_ff @(posedge clk_i) begin
    pair_q <= pair;
  end

  // Stage 5: fold the pair's bits above 2^64 back as k * (2^32 - 1), k = h_0 + h_1 <= 4,
  // which for k >= 1 is (k - 1) * 2^32 + ~(k - 1). The folded sum V < 2^65 + 2^34 < 3p.
  assign high_sum  = pair_q[0][SumBits-1:PointWidth] + pair_q[1][SumBits-1:PointWidth];
  assign high_less = high_sum - 1'b1;
  assign high_fold = (high_sum == '0) ? '0 : {high_less, ~HalfBits'(high_less)};

  mk_bu_csa #(
      .Width    (CandidateBits),
      .EndAround(1'b0)
  ) u_fold (
      .a_i    (CandidateBits'(pair_q[0][PointWidth-1:0])),
      .b_i    (CandidateBits'(pair_q[1][PointWidth-1:0])),
      .c_i    (CandidateBits'(high_fold)),
      .sum_o  (folded[0]),
      .carry_o(folded[1])
  );

  // V, V + 2^66 - p and V + 2^66 - 2p side by side, bit 66 of the last two telling V >= p
  // and V >= 2p. Their adds resolve in stage 6.
  assign candidate[0] = folded;

  for (genvar multiple = 1; multiple < Candidates; multiple++) begin : g_offset
    mk_bu_csa #(
        .Width    (CandidateBits),
        .EndAround(1'b0)
    ) u_offset (
        .a_i    (folded[0]),
        .b_i    (folded[1]),
        .c_i    (SignOffset[multiple]),
        .sum_o  (candidate[multiple][0]),
        .carry_o(candidate[multiple][1])
    );
  end

  for (genvar multiple = 0; multiple < Candidates; multiple++) begin : g_candidate
    mk_bu_adder #(
        .Width      (CandidateBits),
        .SegmentBits(CandidateSegmentBits),
        .EndAround  (1'b0)
    ) u_adder (
        .clk_i(clk_i),
        .a_i  (candidate[multiple][0]),
        .b_i  (candidate[multiple][1]),
        .sum_o(difference[multiple])
    );
  end

  // Stage 6: the smallest of V, V - p and V - 2p that is not negative
  always_comb begin
    result_d = difference[0][PointWidth-1:0];
    for (int unsigned multiple = 1; multiple < Candidates; multiple++) begin
      if (difference[multiple][SignBit]) result_d = difference[multiple][PointWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // Stage 7: output register
  always_ff @(posedge clk_i) begin
    output_q <= result_q;
  end

  assign result_o = output_q;

  `MK_ASSERT_INIT(OffsetTwoCheck_A, OffsetTwo == Modulus - 2 * (Epsilon - 1))
  `MK_ASSERT_INIT(OffsetOneCheck_A, OffsetOne == Modulus - (Epsilon - 1))

endmodule
