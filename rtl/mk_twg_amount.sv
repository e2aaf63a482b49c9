// Rotation amount of one lane: 39 * turns + shift + step * Lane, mod 192

`include "mk_assert.svh"

// The amount takes two cycles, so it is ready one cycle after its inputs.
// The first sums the lane's offset, shift + step * Lane mod 192, and looks up
// the turns' rotation, 39 turns mod 192 because psi'^8192 = 2^39. The second
// adds the two, and it is kept short because the adder chains of one cycle
// would not meet the clock.
module mk_twg_amount
  import mk_pkg::*;
#(
    parameter int unsigned Lane = 0,
    localparam int unsigned TurnWidth = PsiExpWidth - TwBaseExpWidth
) (
    input  logic                  clk_i,
    input  logic [ TurnWidth-1:0] turns_i,
    input  logic [ShiftWidth-1:0] shift_i,
    input  logic [ShiftWidth-1:0] step_i,
    output logic [ShiftWidth-1:0] amount_o
);

  localparam int unsigned SumWidth = 13;
  localparam int unsigned LowWidth = 6;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned TurnShift = 39;
  localparam int unsigned FieldPeriod = ExtendedWidth;

  typedef logic [2**TurnWidth-1:0][ShiftWidth-1:0] turn_shifts_t;

  function automatic turn_shifts_t turn_shifts();
    turn_shifts_t shifts;
    for (int unsigned turn = 0; turn < 2 ** TurnWidth; turn++) begin
      shifts[turn] = ShiftWidth'((TurnShift * turn) % FieldPeriod);
    end
    return shifts;
  endfunction

  localparam turn_shifts_t TurnShifts = turn_shifts();

  // Residue of a 7-bit value modulo 3, from its base-4 digit sum
  function automatic logic [1:0] mod3(input logic [HighWidth-1:0] value);
    logic [3:0] digits;
    digits = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]) + 4'(value[6]);
    unique case (digits)
      4'd0, 4'd3, 4'd6, 4'd9: return 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Lane offset and turn rotation
  logic [SumWidth-1:0] sum;
  logic [ShiftWidth-1:0] offset_q, turn_shift_q;

  assign sum = SumWidth'(shift_i) + SumWidth'(step_i) * SumWidth'(Lane);

  // 64 h + l mod 192 = 64 (h mod 3) + l, and that is below 192
  always_ff @(posedge clk_i) begin
    offset_q     <= {mod3(sum[SumWidth-1:LowWidth]), sum[LowWidth-1:0]};
    turn_shift_q <= TurnShifts[turns_i];
  end

  // Sum of two values below 192
  logic [ShiftWidth:0] total;

  assign total = (ShiftWidth + 1)'(offset_q) + (ShiftWidth + 1)'(turn_shift_q);
  assign amount_o = (32'(total) >= FieldPeriod) ? ShiftWidth'(32'(total) - FieldPeriod) :
      ShiftWidth'(total);

  `MK_ASSERT_INIT(LaneInRange, Lane < Lanes)

endmodule
