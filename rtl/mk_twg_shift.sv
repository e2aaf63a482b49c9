// Multiplication by a power of two modulo p

`include "mk_assert.svh"

// Because 2^192 = 1 (mod p), x * 2^s is a rotation of x inside a 192-bit
// field. The field is split into 32-bit limbs a..f and reduced with eq. (4) of
// "Low-Complexity VLSI Design of Large Integer Multipliers for Fully
// Homomorphic Encryption", section II-A, then folded and made canonical.
module mk_twg_shift
  import mk_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  point_t                  value_i,
    input  logic   [ShiftWidth-1:0] amount_i,
    output logic                    valid_o,
    output point_t                  value_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned FieldWidth = 3 * PointWidth;
  localparam int unsigned LimbWidth = PointWidth / 2;
  localparam int unsigned SumWidth = PointWidth + 1;
  localparam int unsigned DiffWidth = PointWidth + 2;
  localparam int unsigned WideWidth = PointWidth + 3;
  localparam int unsigned FieldPeriod = 192;
  localparam point_t Epsilon = 64'h0000_0000_FFFF_FFFF;

  typedef logic [FieldWidth-1:0] field_t;
  typedef logic [LimbWidth-1:0] limb_t;
  typedef logic [WideWidth-1:0] wide_t;

  logic [Stages-1:0] valid_q;

  // Stage 1: rotation
  field_t field_d, field_q;

  always_comb begin
    field_d = field_t'(value_i);
    for (int bit_idx = 0; bit_idx < ShiftWidth; bit_idx++) begin
      if (amount_i[bit_idx]) begin
        field_d = (field_d << (1 << bit_idx)) | (field_d >> (FieldWidth - (1 << bit_idx)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      field_q <= field_d;
    end
  end

  // Stage 2: eq. (4) partial sums
  limb_t limb_a, limb_b, limb_c, limb_d, limb_e, limb_f;
  logic [SumWidth-1:0] positive_q, negative_q;

  assign {limb_a, limb_b, limb_c, limb_d, limb_e, limb_f} = field_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      positive_q <= SumWidth'({limb_e, limb_f}) + SumWidth'({limb_d, limb_a});
      negative_q <= SumWidth'({limb_b, limb_c}) + SumWidth'({limb_a, limb_d});
    end
  end

  // Stage 3: signed difference in (-2^65, 2^65)
  logic [DiffWidth-1:0] difference_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      difference_q <= DiffWidth'(positive_q) - DiffWidth'(negative_q);
    end
  end

  // Stage 4: fold the top two bits with 2^64 = 2^32 - 1
  wide_t carry_fold;
  wide_t folded_q;

  always_comb begin
    case (difference_q[DiffWidth-1:PointWidth])
      2'b00:   carry_fold = '0;
      2'b01:   carry_fold = wide_t'(Epsilon);
      2'b10:   carry_fold = -(wide_t'(Epsilon) << 1);
      default: carry_fold = -wide_t'(Epsilon);
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      folded_q <= wide_t'(difference_q[PointWidth-1:0]) + carry_fold;
    end
  end

  // Stage 5: canonical result
  point_t folded_low, plus_epsilon, minus_epsilon, result, value_q;

  assign folded_low    = folded_q[PointWidth-1:0];
  assign plus_epsilon  = folded_low + Epsilon;
  assign minus_epsilon = folded_low - Epsilon;

  always_comb begin
    if (folded_q[WideWidth-1]) begin
      result = minus_epsilon;
    end else if (folded_q[WideWidth-2:PointWidth] != '0 || folded_low >= Modulus) begin
      result = plus_epsilon;
    end else begin
      result = folded_low;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      value_q <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign value_o = value_q;

  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(InputCanonical, valid_i |-> canonical(value_i), clk_i, rst_ni)
  `MK_ASSERT(AmountInRange, valid_i |-> 32'(amount_i) < FieldPeriod, clk_i, rst_ni)
  `MK_ASSERT(OutputCanonical, valid_o |-> canonical(value_o), clk_i, rst_ni)

endmodule
