`include "mk_assert.svh"

// Additions-only reduction of a 192-bit (Wide) or 96-bit value to a canonical point.
// We add the positive 64-bit terms of the reference's congruence, the complements of the
// negative ones and a constant that cancels the complements' offset, which leaves a
// 67-bit positive sum. Two folds of 2^64 = 2^32 - 1 then make it canonical.
module mk_bu_reduce
  import mk_pkg::*;
#(
    parameter bit Wide = 1'b1,
    localparam int unsigned Width = Wide ? 192 : 96
) (
    input  logic               clk_i,
    input  logic   [Width-1:0] value_i,
    output point_t             result_o
);

  localparam int unsigned HalfBits = 32;
  localparam int unsigned SumBits = PointWidth + 3;
  localparam int unsigned NumTerms = Wide ? 5 : 4;
  localparam logic [PointWidth-1:0] Epsilon = 64'h0000_0000_FFFF_FFFF;
  // p - s * (2^64 - 1 mod p) for s complemented terms
  localparam logic [PointWidth-1:0] OffsetTwo = 64'hFFFF_FFFD_0000_0005;
  localparam logic [PointWidth-1:0] OffsetOne = 64'hFFFF_FFFE_0000_0003;

  logic [HalfBits-1:0] d, e, f;
  logic [SumBits-1:0] term[NumTerms];
  logic [SumBits-1:0] pair[2];
  logic [SumBits-1:0] pair_q[2];
  logic [SumBits-1:0] total_q;
  logic [2:0] high;
  logic [HalfBits+2:0] high_fold;
  logic [PointWidth:0] folded_q;
  logic [PointWidth:0] shifted;
  point_t result_q;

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

  // Stage 5: carry-propagate add, below 5 * 2^64
  always_ff @(posedge clk_i) begin
    total_q <= pair_q[0] + pair_q[1];
  end

  // Stage 6: fold the bits above 2^64 back as h * (2^32 - 1)
  assign high = total_q[SumBits-1:PointWidth];
  assign high_fold = {high, HalfBits'(0)} - (HalfBits + 3)'(high);

  always_ff @(posedge clk_i) begin
    folded_q <= {1'b0, total_q[PointWidth-1:0]} + (PointWidth + 1)'(high_fold);
  end

  // Stage 7: W + 2^32 - 1 carries into bit 64 exactly when W >= p, and then its low
  // 64 bits are W - p, or W - 2^64 + 2^32 - 1 when W itself was above 2^64.
  assign shifted = folded_q + (PointWidth + 1)'(Epsilon);

  always_ff @(posedge clk_i) begin
    result_q <= shifted[PointWidth] ? shifted[PointWidth-1:0] : folded_q[PointWidth-1:0];
  end

  assign result_o = result_q;

  `MK_ASSERT_INIT(OffsetTwoCheck_A, OffsetTwo == Modulus - 2 * (Epsilon - 1))
  `MK_ASSERT_INIT(OffsetOneCheck_A, OffsetOne == Modulus - (Epsilon - 1))

endmodule
