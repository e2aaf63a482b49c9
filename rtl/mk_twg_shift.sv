// Multiplication by a power of two modulo p

`include "mk_assert.svh"

// Because 2^192 = 1 (mod p), x * 2^s is a rotation of x inside a 192-bit
// field. The field is split into 32-bit limbs a..f and reduced with eq. (4) of
// "Low-Complexity VLSI Design of Large Integer Multipliers for Fully
// Homomorphic Encryption", section II-A, then folded and made canonical. We
// do all of it on 16-bit digits with carries of -2 to 1 between them, so no
// carry chain is longer than 18 bits: the four digit sums of eq. (4), their
// carries passed one digit up, one carry resolution, and the final +-(2^32 - 1).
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

  localparam int unsigned Stages = TwShiftStages;
  localparam int unsigned FieldWidth = ExtendedWidth;
  localparam int unsigned LimbWidth = PointWidth / 2;
  localparam int unsigned DigitWidth = 16;
  localparam int unsigned Digits = PointWidth / DigitWidth;
  localparam int unsigned SumWidth = DigitWidth + 2;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned FieldPeriod = ExtendedWidth;

  typedef logic [FieldWidth-1:0] field_t;
  typedef logic [DigitWidth-1:0] digit_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [CarryWidth-1:0] carry_t;

  // Digit and carry of a sum, the carry sign-extended back to a sum
  // verilator lint_off UNUSEDSIGNAL
  function automatic digit_t low_digit(input sum_t value);
    return value[DigitWidth-1:0];
  endfunction

  function automatic sum_t carry_of(input sum_t value);
    return sum_t'(carry_t'(value[SumWidth-1:DigitWidth]));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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

  // Stage 2: eq. (4) is (f + a - c - d) + 2^32 (e + d - b - a), summed per digit
  digit_t [FieldWidth/LimbWidth-1:0][1:0] limb;
  sum_t [Digits-1:0] sum_q;

  assign limb = field_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int half = 0; half < 2; half++) begin
        // limb[0] is f, limb[5] is a
        sum_q[half] <= sum_t'(limb[0][half]) + sum_t'(limb[5][half]) - sum_t'(limb[3][half]) -
            sum_t'(limb[2][half]);
        sum_q[2+half] <= sum_t'(limb[1][half]) + sum_t'(limb[2][half]) -
            sum_t'(limb[4][half]) - sum_t'(limb[5][half]);
      end
    end
  end

  // Stage 3: every digit takes the carry of the one below, and the top carry
  // comes back as 2^64 = 2^32 - 1, into digits 2 and 0
  sum_t [Digits-1:0] spread_d, spread_q;

  assign spread_d[0] = sum_t'(low_digit(sum_q[0])) - carry_of(sum_q[3]);
  assign spread_d[1] = sum_t'(low_digit(sum_q[1])) + carry_of(sum_q[0]);
  assign spread_d[2] = sum_t'(low_digit(sum_q[2])) + carry_of(sum_q[1]) + carry_of(sum_q[3]);
  assign spread_d[3] = sum_t'(low_digit(sum_q[3])) + carry_of(sum_q[2]);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      spread_q <= spread_d;
    end
  end

  // Stage 4: carry resolution. Each digit's carry out is found for an
  // incoming carry of -1, 0 and 1 from its own bits, and the carries then pick
  // their way up through these tables. The digits are adjusted by their
  // incoming carry. The result lies in (-2^50, 2^64 + 2^49). A choice among
  // digit sums by the carry of the digit below is rebuilt by synthesis as one
  // slow 66-bit adder, which the tables avoid.
  carry_t [Digits-1:0][2:0] carry_table;
  carry_t [Digits:0] carry;
  digit_t [Digits-1:0] resolved;
  logic [CarryWidth+PointWidth-1:0] folded_q;

  for (genvar digit = 0; digit < Digits; digit++) begin : g_carry
    sum_t value;
    logic negative, zero, minus_one, wrapped, low_zero, low_ones;

    assign value = spread_q[digit];
    assign negative = value[SumWidth-1];
    assign zero = value == '0;
    assign minus_one = value == '1;
    assign wrapped = !negative && value[DigitWidth];
    assign low_zero = low_digit(value) == '0;
    assign low_ones = low_digit(value) == '1;

    // Index 0 for a carry in of -1, 1 for none, 2 for +1
    assign carry_table[digit][0] = (negative || zero) ? -carry_t'(1) :
        (wrapped && !low_zero) ? carry_t'(1) : carry_t'(0);
    assign carry_table[digit][1] = negative ? -carry_t'(1) : wrapped ? carry_t'(1) : carry_t'(0);
    assign carry_table[digit][2] = (negative && !minus_one) ? -carry_t'(1) :
        (!negative && (value[DigitWidth] || low_ones)) ? carry_t'(1) : carry_t'(0);

    always_comb begin
      unique case (carry[digit])
        2'b11:   resolved[digit] = low_digit(value) - 1'b1;
        2'b01:   resolved[digit] = low_digit(value) + 1'b1;
        default: resolved[digit] = low_digit(value);
      endcase
    end
  end

  always_comb begin
    carry_t next;
    next = '0;
    carry[0] = next;
    for (int digit = 0; digit < Digits; digit++) begin
      unique case (next)
        2'b11:   next = carry_table[digit][0];
        2'b01:   next = carry_table[digit][2];
        default: next = carry_table[digit][1];
      endcase
      carry[digit+1] = next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      folded_q <= {carry[Digits], resolved};
    end
  end

  // Stage 5: canonical result. Adding or taking off 2^32 - 1 moves the two
  // lower digits by one against the two upper ones, each digit picked by the
  // borrow or carry of the digits below.
  digit_t [Digits-1:0] folded_digit, plus_digit, minus_digit;
  point_t folded_low, plus_epsilon, minus_epsilon, result, value_q;
  logic low_all_zero, low_all_ones;

  assign folded_low = folded_q[PointWidth-1:0];
  assign folded_digit = folded_low;
  assign low_all_zero = folded_low[LimbWidth-1:0] == '0;
  assign low_all_ones = folded_low[LimbWidth-1:0] == '1;

  assign plus_digit[0] = folded_digit[0] - 1'b1;
  assign plus_digit[1] = (folded_digit[0] == '0) ? folded_digit[1] - 1'b1 : folded_digit[1];
  assign plus_digit[2] = low_all_zero ? folded_digit[2] : folded_digit[2] + 1'b1;
  assign plus_digit[3] = (low_all_zero || folded_digit[2] != '1) ? folded_digit[3] :
      folded_digit[3] + 1'b1;

  assign minus_digit[0] = folded_digit[0] + 1'b1;
  assign minus_digit[1] = (folded_digit[0] == '1) ? folded_digit[1] + 1'b1 : folded_digit[1];
  assign minus_digit[2] = low_all_ones ? folded_digit[2] : folded_digit[2] - 1'b1;
  assign minus_digit[3] = (low_all_ones || folded_digit[2] != '0) ? folded_digit[3] :
      folded_digit[3] - 1'b1;

  assign plus_epsilon = plus_digit;
  assign minus_epsilon = minus_digit;

  always_comb begin
    if (folded_q[PointWidth+1]) begin
      result = minus_epsilon;
    end else if (folded_q[PointWidth] || (folded_low[PointWidth-1:LimbWidth] == '1 && !low_all_zero)) begin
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
