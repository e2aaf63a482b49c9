// Stage-channel twiddle requests, one per word in read order or chunk load order

`include "mk_assert.svh"

// A second copy of the read counter runs ahead of the reads and turns each
// location into a twiddle request. The three stages (location, exponent
// operands, exponent) move together and stop only while the output waits
// for the generator, so a started pass delivers one request per cycle. A
// chunk load counts its words in load order instead.
module mk_agu_twreq
  import mk_pkg::*;
  import mk_agu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     start_i,
    input  logic     kill_i,
    input  loc_t     last_word_i,
    input  bit_map_t bit_map_i,
    input  tw_rule_t tw_i,
    output logic     tw_req_valid_o,
    input  logic     tw_req_ready_i,
    output tw_req_t  tw_req_o
);

  logic advance;

  assign advance = !tw_req_valid_o || tw_req_ready_i;

  // Counter
  logic active_q;
  loc_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      count_q  <= '0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      count_q  <= '0;
    end else if (active_q && advance) begin
      active_q <= (count_q != last_word_i);
      count_q  <= count_q + 1'b1;
    end
  end

  // Location
  logic loc_valid_q;
  loc_t loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_valid_q <= 1'b0;
      loc_q       <= '0;
    end else if (kill_i) begin
      loc_valid_q <= 1'b0;
    end else if (advance) begin
      loc_valid_q <= active_q && !start_i;
      loc_q <= tw_i.large_rule.linear ? count_q : apply_map(gray(count_q), bit_map_i, last_word_i);
    end
  end

  // Exponent operands
  logic                    operand_valid_q;
  loc_t                    j_q;
  logic [TwDigitWidth-1:0] k_q;
  logic [ PsiExpWidth-1:0] base_q;
  loc_t                    reversed;
  loc_t                    large_loc;

  assign reversed  = digit_reverse(loc_q) >> tw_i.large_rule.reverse_shift;
  assign large_loc = tw_i.large_rule.reverse ? reversed : loc_q & tw_i.j_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      j_q             <= '0;
      k_q             <= '0;
    end else if (kill_i) begin
      operand_valid_q <= 1'b0;
    end else if (advance) begin
      operand_valid_q <= loc_valid_q;
      j_q             <= loc_q & tw_i.j_mask;
      k_q             <= TwDigitWidth'(loc_q >> tw_i.k_pos) & tw_i.k_mask;
      base_q          <= tw_i.large_rule.fixed | PsiExpWidth'(large_loc);
    end
  end

  // Exponent and request
  // Rule exponents are psi powers mod 2^17 and the request takes psi' = psi^(1/4)
  logic    [TwRuleExpWidth-1:0] product;
  logic    [   PsiExpWidth-1:0] exponent;
  logic                         req_valid_q;
  tw_req_t                      req_q;

  assign product  = (TwRuleExpWidth'(tw_i.rho ? k_q : TwDigitWidth'(1)) * TwRuleExpWidth'(j_q)) << tw_i.amount;
  assign exponent = PsiExpWidth'(tw_i.negate ? TwRuleExpWidth'(-product) : product) << TwRuleExpScale;

  // Large jobs count in psi' directly
  logic [PsiExpWidth-1:0] large_product;
  logic [PsiExpWidth-1:0] large_exponent;

  assign large_product = PsiExpWidth'(PsiExpWidth'(tw_i.large_rule.multiple) * base_q)
      << tw_i.large_rule.amount;
  assign large_exponent = tw_i.negate ? -large_product : large_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (kill_i) begin
      req_valid_q <= 1'b0;
    end else if (advance) begin
      req_valid_q     <= operand_valid_q;
      req_q.op        <= tw_i.op;
      req_q.exp       <= tw_i.large_rule.on ? large_exponent : exponent;
      req_q.k         <= tw_i.rho ? k_q : '0;
      req_q.radix     <= tw_i.radix;
      req_q.shift     <= tw_i.shift;
      req_q.step      <= tw_i.step;
      req_q.large_job <= tw_i.large_rule.job;
    end
  end

  assign tw_req_valid_o = req_valid_q;
  assign tw_req_o       = req_q;

  // An abort may withdraw a waiting request, because the generator is flushed
  // before the next pass takes a twiddle from it
  `MK_ASSERT(TwReqHold, tw_req_valid_o && !tw_req_ready_i && !kill_i |=> tw_req_valid_o && $stable
                        (tw_req_o), clk_i, rst_ni)
  `MK_ASSERT(StartWhenIdle, start_i |-> !active_q && !loc_valid_q && !operand_valid_q, clk_i,
             rst_ni)
  `MK_ASSERT_KNOWN(ReqValidKnown, tw_req_valid_o, clk_i, rst_ni)

endmodule
