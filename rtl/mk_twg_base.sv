// Psi' power from two tables and one multiplier

`include "mk_assert.svh"

module mk_twg_base
  import mk_pkg::*;
#(
    localparam int unsigned BaseExpWidth = TwBaseExpWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic   [BaseExpWidth-1:0] exp_i,
    output logic                      valid_o,
    output point_t                    value_o
);

  localparam int unsigned TableIdxWidth = 6;

  // Table lookup
  point_t low, high, low_q, high_q;
  logic valid_q;

  mk_twg_rom u_rom (
      .low_i (exp_i[TableIdxWidth-1:0]),
      .high_i(exp_i[BaseExpWidth-1:TableIdxWidth]),
      .low_o (low),
      .high_o(high)
  );

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_q  <= low;
      high_q <= high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // psi'^low * psi'^(64 high)
  mk_mulmod u_mulmod (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q),
      .sel_i    (MmFactor),
      .a_i      (low_q),
      .factor_i (high_q),
      .partner_i('0),
      .delayed_i('0),
      .valid_o  (valid_o),
      .p_o      (value_o)
  );

  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(ExpKnown, valid_i |-> !$isunknown(exp_i), clk_i, rst_ni)

endmodule
