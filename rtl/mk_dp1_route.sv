// Feed of datapath 1 from address generator 1 and scratchpad 1

`include "mk_assert.svh"

// Datapath 1 stays on address generator 1 and scratchpad 1. While the route
// of datapath 0 is RouteSpm1, generator 1 drives chunk load words into
// datapath 0, so datapath 1's read, load, switcher read and tag valids are
// held off. The multiplier operands and the switcher's mode, valid, tag and
// flush leave registers, the same stage as datapath 0's in mk_dp_route, which
// keeps the two datapaths in lockstep.
module mk_dp1_route
  import mk_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  dp_route_e             route_i,
    // Address generator 1
    input  logic                  rd_valid_i,
    input  logic                  tl_valid_i,
    input  mm_sel_e               mm_sel_i,
    input  swr_mode_t             swr_mode_i,
    input  logic                  swr_valid_i,
    input  word_tag_t             swr_tag_i,
    input  logic                  abort_i,
    // Lane factors
    input  word_t                 tw_factor_i,
    input  logic                  tw_ld_pop_i,
    input  word_t                 tw_ld_factor_i,
    // Scratchpad 1
    input  logic                  spm_rd_valid_i,
    // Butterfly of datapath 1
    output logic                  bu_rd_valid_o,
    output logic                  bu_ld_valid_o,
    input  logic                  bu_valid_i,
    input  word_t                 bu_y_i,
    // Lane multipliers of datapath 1
    output logic      [Lanes-1:0] mm_valid_o,
    output word_t                 mm_a_o,
    output mm_sel_e   [Lanes-1:0] mm_sel_o,
    output word_t                 mm_factor_o,
    // Switcher of datapath 1
    output swr_mode_t             swr_mode_o,
    output logic                  swr_valid_o,
    output word_tag_t             swr_tag_o,
    output logic                  swr_rd_valid_o,
    output logic                  swr_flush_o
);

  logic dp1_on;

  assign dp1_on = (route_i != RouteSpm1);

  // Valids of the same cycle
  assign bu_rd_valid_o = spm_rd_valid_i && dp1_on;
  assign bu_ld_valid_o = tl_valid_i && dp1_on;
  assign swr_rd_valid_o = rd_valid_i && dp1_on;

  // Multiplier operands and switcher inputs
  // One valid and one select flop per lane, so no flop drives all sixteen
  (* keep *) logic [Lanes-1:0] mm_valid_q;
  (* keep *) mm_sel_e [Lanes-1:0] mm_sel_q;
  word_t mm_a_q;
  word_t mm_factor_q;
  swr_mode_t swr_mode_q;
  logic swr_valid_q;
  word_tag_t swr_tag_q;
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mm_valid_q <= '0;
      for (int l = 0; l < Lanes; l++) begin
        mm_sel_q[l] <= MmOne;
      end
      swr_mode_q  <= '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
      swr_valid_q <= 1'b0;
      swr_tag_q   <= '0;
      flush_q     <= 1'b0;
    end else begin
      mm_valid_q <= {Lanes{bu_valid_i}};
      for (int l = 0; l < Lanes; l++) begin
        mm_sel_q[l] <= mm_sel_i;
      end
      swr_mode_q  <= swr_mode_i;
      swr_valid_q <= swr_valid_i && dp1_on;
      swr_tag_q   <= swr_tag_i;
      flush_q     <= abort_i;
    end
  end

  // The load-twist channel is popped exactly when its factor is taken
  always_ff @(posedge clk_i) begin
    mm_a_q      <= bu_y_i;
    mm_factor_q <= tw_ld_pop_i ? tw_ld_factor_i : tw_factor_i;
  end

  assign mm_valid_o  = mm_valid_q;
  assign mm_a_o      = mm_a_q;
  assign mm_sel_o    = mm_sel_q;
  assign mm_factor_o = mm_factor_q;
  assign swr_mode_o  = swr_mode_q;
  assign swr_valid_o = swr_valid_q;
  assign swr_tag_o   = swr_tag_q;
  assign swr_flush_o = flush_q;

  `MK_ASSERT(LaneCopiesAgree, mm_valid_q == '0 || mm_valid_q == '1, clk_i, rst_ni)

endmodule
