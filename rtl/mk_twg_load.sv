// Twist factors of one load channel

`include "mk_assert.svh"

// Every load request is a TwShift request, so all lanes share the base psi'^E.
// One table multiplier forms psi'^E[12:0], and each lane applies
// 2^(39 E[18:13] + shift + step * lane) with its own shifter.
module mk_twg_load
  import mk_pkg::*;
#(
    parameter int unsigned FifoDepth    = 8,
    parameter int unsigned ClaimLatency = 1
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  tw_req_t req_i,
    output logic    avail_o,
    input  logic    claim_i,
    input  logic    pop_i,
    output word_t   factor_o,
    input  logic    flush_i
);

  localparam int unsigned BaseExpWidth = TwBaseExpWidth;
  localparam int unsigned BaseStages = MulModStages + 1;
  localparam int unsigned ShiftStages = TwShiftStages;
  localparam int unsigned Latency = 2 + BaseStages + ShiftStages;

  typedef logic [Lanes-1:0][ShiftWidth-1:0] amounts_t;

  logic accept;
  logic [PsiExpWidth-1:0] exp_q;
  logic [ShiftWidth-1:0] shift_q, step_q;
  logic req_valid_q;

  // Request register
  // Only the cycle after an accept reads it, so it loads in every cycle and
  // the flush behind the accept stays off its inputs.
  always_ff @(posedge clk_i) begin
    exp_q   <= req_i.exp;
    shift_q <= req_i.shift;
    step_q  <= req_i.step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= accept;
    end
  end

  // Lane rotation amounts, ready a cycle after the request register
  amounts_t amount_d;
  logic [BaseExpWidth-1:0] base_exp_q;
  logic base_valid_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_amount
    mk_twg_amount #(
        .Lane(lane)
    ) u_amount (
        .clk_i   (clk_i),
        .turns_i (exp_q[PsiExpWidth-1:BaseExpWidth]),
        .shift_i (shift_q),
        .step_i  (step_q),
        .amount_o(amount_d[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      base_exp_q <= exp_q[BaseExpWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q <= 1'b0;
    end else begin
      base_valid_q <= req_valid_q;
    end
  end

  // Shared base
  logic base_valid;
  point_t base;
  amounts_t amount_delay_q[BaseStages];

  mk_twg_base u_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(base_valid_q),
      .exp_i  (base_exp_q),
      .valid_o(base_valid),
      .value_o(base)
  );

  always_ff @(posedge clk_i) begin
    amount_delay_q[0] <= amount_d;
    for (int stage = 1; stage < BaseStages; stage++) begin
      amount_delay_q[stage] <= amount_delay_q[stage-1];
    end
  end

  // Lane shifters
  word_t gen_word;
  logic [Lanes-1:0] gen_valid;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    mk_twg_shift u_shift (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (base_valid),
        .value_i (base),
        .amount_i(amount_delay_q[BaseStages-1][lane]),
        .valid_o (gen_valid[lane]),
        .value_o (gen_word[lane])
    );
  end

  // Queue
  mk_twg_queue #(
      .Depth       (FifoDepth),
      .Latency     (Latency),
      .ClaimLatency(ClaimLatency)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .accept_o   (accept),
      .gen_valid_i(gen_valid[0]),
      .gen_word_i (gen_word),
      .avail_o    (avail_o),
      .claim_i    (claim_i),
      .pop_i      (pop_i),
      .factor_o   (factor_o),
      .flush_i    (flush_i)
  );

  `MK_ASSERT(ShiftOnly, req_valid_i |-> req_i.op == TwShift, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(Request, req_valid_i, req_ready_o, req_i, clk_i, rst_ni && !flush_i)
  `MK_ASSERT(LanesInStep, gen_valid == '0 || gen_valid == '1, clk_i, rst_ni)

endmodule
