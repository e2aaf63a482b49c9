`include "mk_assert.svh"

// Carry-propagate add of a carry-save pair over two stages. The first stage adds short
// segments with carry-in zero and registers each segment sum with a generate and a
// propagate flag. The second resolves the segment carries and picks each segment or
// its increment, so no carry runs further than one segment in either stage. With
// EndAround the carry out of the top wraps to bit 0, which adds modulo 2^Width - 1.
// sum_o is left unregistered so that the owner can start its next step in that stage.
module mk_bu_adder
  import mk_pkg::*;
#(
    parameter int unsigned Width = ExtendedWidth,
    parameter int unsigned SegmentBits = 24,
    parameter bit EndAround = 1'b1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Segments = Width / SegmentBits;

  logic [SegmentBits-1:0] segment_d[Segments];
  logic [SegmentBits-1:0] segment_q[Segments];
  logic [SegmentBits-1:0] segment_next[Segments];
  logic [Segments-1:0] generate_d, generate_q;
  logic [Segments-1:0] propagate_d, propagate_q;
  logic [Segments-1:0] carry_in;
  logic [Segments:0] generate_chain;
  logic [Segments-1:0] propagate_chain;
  logic wrap_carry;

  // First stage: segment sums with carry-in zero
  always_comb begin
    logic [SegmentBits:0] total;
    for (int unsigned seg = 0; seg < Segments; seg++) begin
      total = {1'b0, a_i[seg*SegmentBits+:SegmentBits]} + {1'b0, b_i[seg*SegmentBits+:SegmentBits]};
      segment_d[seg] = total[SegmentBits-1:0];
      generate_d[seg] = total[SegmentBits];
      // x + y is all ones exactly when y = ~x, so the flag skips the adder
      propagate_d[seg] = &(a_i[seg*SegmentBits+:SegmentBits] ^ b_i[seg*SegmentBits+:SegmentBits]);
    end
  end

  always_ff @(posedge clk_i) begin
    segment_q   <= segment_d;
    generate_q  <= generate_d;
    propagate_q <= propagate_d;
  end

  // Second stage: segment carries
  assign generate_chain[0]  = 1'b0;
  assign propagate_chain[0] = 1'b1;
  for (genvar seg = 0; seg < Segments; seg++) begin : g_chain
    assign generate_chain[seg+1] = generate_q[seg] | (propagate_q[seg] & generate_chain[seg]);
    if (seg > 0) begin : g_propagate
      assign propagate_chain[seg] = propagate_q[seg-1] & propagate_chain[seg-1];
    end
  end

  // The wrapped carry cannot ripple around twice, because a carry out means the
  // segments hold at most 2^Width - 2 and adding one does not overflow again.
  assign wrap_carry = EndAround ? generate_chain[Segments] : 1'b0;

  // Increments beside the carry chain, then a select per segment
  for (genvar seg = 0; seg < Segments; seg++) begin : g_segment
    assign carry_in[seg] = generate_chain[seg] | (propagate_chain[seg] & wrap_carry);
    assign segment_next[seg] = segment_q[seg] + SegmentBits'(1);
    assign sum_o[seg*SegmentBits+:SegmentBits] = carry_in[seg] ? segment_next[seg] : segment_q[seg];
  end

  `MK_ASSERT_INIT(SegmentCheck_A, (Segments >= 2) && (Segments * SegmentBits == Width))

endmodule
