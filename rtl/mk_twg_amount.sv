// Rotation amount of one lane: 78 * turns + shift + step * Lane, mod 192

`include "mk_assert.svh"

module mk_twg_amount
  import mk_pkg::*;
#(
    parameter int unsigned Lane = 0,
    localparam int unsigned TurnWidth = 5
) (
    input  logic [ TurnWidth-1:0] turns_i,
    input  logic [ShiftWidth-1:0] shift_i,
    input  logic [ShiftWidth-1:0] step_i,
    output logic [ShiftWidth-1:0] amount_o
);

  localparam int unsigned SumWidth = 13;
  localparam int unsigned LowWidth = 6;
  localparam int unsigned HighWidth = SumWidth - LowWidth;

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

  logic [TurnWidth-1:0] turn_residue;
  logic [ SumWidth-1:0] sum;

  // 78 q mod 192 = 6 * (13 q mod 32)
  assign turn_residue = TurnWidth'(turns_i * 4'd13);
  assign sum = SumWidth'(turn_residue) * SumWidth'(6) + SumWidth'(shift_i) +
      SumWidth'(step_i) * SumWidth'(Lane);

  // 64 h + l mod 192 = 64 (h mod 3) + l, and that is below 192
  assign amount_o = {mod3(sum[SumWidth-1:LowWidth]), sum[LowWidth-1:0]};

  `MK_ASSERT_INIT(LaneInRange, Lane < Lanes)

endmodule
