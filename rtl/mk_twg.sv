// Twiddle, twist and scale factor generator

`include "mk_assert.svh"

// Each request becomes one word of sixteen lane factors, and every lane factor
// is a psi' power times a power of two. The request stage works out each
// lane's psi' exponent x and shift. A lane then looks up psi'^x[12:0] in a
// 64-entry and a 128-entry table and multiplies the two entries, while its
// rotation amount, 39 x[18:13] plus the lane's shift, is summed beside the
// lookup and applied by its shifter. All ops take the same path, so words
// leave in request order, one per cycle, into the stage FIFO.
module mk_twg
  import mk_pkg::*;
#(
    parameter int unsigned FifoDepth = 64,
    // Cycles from an address generator's claim decision to claim_i and
    // ld_claim_i, which is one for the generator's claim register
    parameter int unsigned ClaimLatency = 1,
    parameter int unsigned LoadClaimLatency = 1,
    localparam int unsigned LoadChannels = 2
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
    input  logic    flush_i,
    input  logic    ld_req_valid_i[LoadChannels],
    output logic    ld_req_ready_o[LoadChannels],
    input  tw_req_t ld_req_i      [LoadChannels],
    output logic    ld_avail_o    [LoadChannels],
    input  logic    ld_claim_i    [LoadChannels],
    input  logic    ld_pop_i      [LoadChannels],
    output word_t   ld_factor_o   [LoadChannels],
    input  logic    ld_flush_i    [LoadChannels]
);

  localparam int unsigned LoadFifoDepth = 8;
  localparam int unsigned BaseExpWidth = TwBaseExpWidth;
  localparam int unsigned RootExpWidth = 8;
  localparam int unsigned RootExpLsb = PsiExpWidth - RootExpWidth;
  localparam int unsigned BaseStages = MulModStages + 1;
  localparam int unsigned AmountDelay = BaseStages - 1;
  localparam int unsigned ShiftStages = TwShiftStages;
  localparam int unsigned Latency = 3 + BaseStages + ShiftStages;

  typedef logic [Lanes-1:0][ShiftWidth-1:0] amounts_t;
  typedef logic [RootExpWidth-1:0] root_exp_t;

  // Lane forms of the large-job ops, indexed by {split, negacyclic}
  localparam int unsigned LargeModes = 2 ** (SplitLogWidth + 1);
  localparam int unsigned PowerIdxWidth = 3;
  localparam int unsigned GroupTermWidth = 4;
  // psi_(16 N2) = psi'^(2^(FinalRampLsb - split)), so a TwFinal ramp has no
  // bit below RampLsb
  localparam int unsigned FinalRampLsb = PsiExpWidth - 5;
  localparam int unsigned RampLsb = FinalRampLsb - MaxSplitLog;
  localparam int unsigned RampWidth = PsiExpWidth - RampLsb;

  typedef logic [LargeModes-1:0][PowerIdxWidth-1:0] cross_powers_t;
  typedef logic [LargeModes-1:0][GroupTermWidth-1:0] cross_terms_t;

  // TwCross lane l = N2 g + k takes m = k. A negacyclic lane l = 2 N2 g + i
  // takes m = i when i is odd and m = 0 when it is even, because the even
  // outputs of its radix-2 N2 butterfly are dropped.
  function automatic cross_powers_t cross_powers(input int unsigned lane);
    cross_powers_t powers;
    int unsigned   index;
    powers = '0;
    for (int unsigned split = 0; split <= MaxSplitLog; split++) begin
      powers[2*split] = PowerIdxWidth'(lane % (1 << split));
      index = lane % (2 << split);
      powers[2*split+1] = (index % 2 == 1) ? PowerIdxWidth'(index) : '0;
    end
    return powers;
  endfunction

  // TwCross group term m g of lane l, in units of D
  function automatic cross_terms_t cross_terms(input int unsigned lane);
    cross_terms_t  terms;
    cross_powers_t powers;
    powers = cross_powers(lane);
    terms  = '0;
    for (int unsigned split = 0; split <= MaxSplitLog; split++) begin
      terms[2*split]   = GroupTermWidth'(powers[2*split] * (lane >> split));
      terms[2*split+1] = GroupTermWidth'(powers[2*split+1] * (lane >> (split + 1)));
    end
    return terms;
  endfunction

  // Exponent offset of TwRho lane l in units of psi'^2048 = omega_256:
  // -(16 / r) * (k * (16 / r) + l / r) * (l mod r), mod 256
  function automatic root_exp_t rho_offset(input logic [3:0] k, input radix_e radix,
                                           input logic [LaneIdxWidth-1:0] lane);
    root_exp_t index;
    root_exp_t digit;
    root_exp_t product;
    unique case (radix)
      Radix2: begin
        index   = {k, 3'b000} + root_exp_t'(lane[3:1]);
        digit   = root_exp_t'(lane[0]);
        product = (index * digit) << 3;
      end
      Radix4: begin
        index   = {2'b00, k, 2'b00} + root_exp_t'(lane[3:2]);
        digit   = root_exp_t'(lane[1:0]);
        product = (index * digit) << 2;
      end
      Radix8: begin
        index   = {3'b000, k, 1'b0} + root_exp_t'(lane[3]);
        digit   = root_exp_t'(lane[2:0]);
        product = (index * digit) << 1;
      end
      Radix16: begin
        index   = root_exp_t'(k);
        digit   = root_exp_t'(lane);
        product = index * digit;
      end
    endcase
    return -product;
  endfunction

  // Request register
  // The route's request comes late, and the unit's long clock tree puts
  // hold buffers on every input path ahead of it, so the request is taken
  // into a register as it arrives and decoded in the next cycle. The
  // register loads in every cycle, which keeps the accept off its inputs,
  // because only the cycle after an accept reads it.
  logic accept;
  tw_req_t req_q;
  logic req_valid_q;

  always_ff @(posedge clk_i) begin
    req_q <= req_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= accept;
    end
  end

  // Lane powers and offsets
  // Every lane exponent is exp i + b, with the lane's power index i (one-hot)
  // and offset b decoded before the exponent adders. Decoded after their own
  // register instead, the op reached the adders too late for the clock. The
  // one-hot index lets synthesis drop the powers that a lane never picks.
  tw_op_e req_op_q;
  logic [PsiExpWidth-1:0] req_exp_q;
  logic [ShiftWidth-1:0] req_shift_q, req_step_q;
  logic decode_valid_q;
  logic [$clog2(LargeModes)-1:0] large_mode;
  logic [PowerIdxWidth-1:0] ramp_factor;
  logic [Lanes-1:0][Lanes-1:0] power_pick, power_pick_q;
  logic [Lanes-1:0][PsiExpWidth-1:0] offset, offset_q;

  assign large_mode  = {req_q.large_job.split, req_q.large_job.negacyclic};
  assign ramp_factor = {req_q.large_job.segment, req_q.large_job.negacyclic};

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_offset
    localparam cross_powers_t CrossPowers = cross_powers(lane);
    localparam cross_terms_t CrossTerms = cross_terms(lane);

    logic [LaneIdxWidth-1:0] power_idx;
    logic [RampWidth-1:0] ramp;

    // TwFinal lane l steps by psi_(16 N2)^(-m) from the base, m = 2 k2 + negacyclic
    assign ramp = RampWidth'(RampWidth'(ramp_factor) * RampWidth'(lane)) <<
        (MaxSplitLog - 32'(req_q.large_job.split));

    // TwCross group term m g D with D = 2^step, zero once step reaches the exponent width
    always_comb begin
      power_idx = LaneIdxWidth'(1);
      offset[lane] = '0;
      unique case (req_q.op)
        TwPower: power_idx = LaneIdxWidth'(lane);
        TwRho: begin
          offset[lane][PsiExpWidth-1:RootExpLsb] =
              rho_offset(req_q.k, req_q.radix, LaneIdxWidth'(lane));
        end
        TwCross: begin
          power_idx = LaneIdxWidth'(CrossPowers[large_mode]);
          offset[lane] = PsiExpWidth'(CrossTerms[large_mode]) << req_q.step;
        end
        TwFinal: offset[lane][PsiExpWidth-1:RampLsb] = -ramp;
        default: ;
      endcase
    end

    assign power_pick[lane] = Lanes'(1) << power_idx;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      req_op_q <= req_q.op;
      req_exp_q <= req_q.exp;
      req_shift_q <= req_q.shift;
      req_step_q <= req_q.step;
    end
  end

  always_ff @(posedge clk_i) begin
    power_pick_q <= power_pick;
    offset_q <= offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= req_valid_q;
    end
  end

  // Lane exponents and shifts
  logic [ShiftWidth-1:0] step, step_q;
  logic [Lanes-1:0][PsiExpWidth-1:0] power, lane_exp, lane_exp_q;
  amounts_t lane_shift, lane_shift_q;
  logic base_valid_q;

  assign step = (req_op_q == TwShift) ? req_step_q : '0;

  for (genvar index = 0; index < Lanes; index++) begin : g_power
    assign power[index] = PsiExpWidth'(req_exp_q * PsiExpWidth'(index));
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_exp
    logic [PsiExpWidth-1:0] lane_power;

    always_comb begin
      lane_power = '0;
      for (int unsigned index = 0; index < Lanes; index++) begin
        lane_power |= power_pick_q[lane][index] ? power[index] : '0;
      end
    end

    assign lane_exp[lane]   = lane_power + offset_q[lane];
    assign lane_shift[lane] = (req_op_q inside {TwShift, TwFinal}) ? req_shift_q : '0;
  end

  always_ff @(posedge clk_i) begin
    if (decode_valid_q) begin
      lane_exp_q <= lane_exp;
      lane_shift_q <= lane_shift;
      step_q <= step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q <= 1'b0;
    end else begin
      base_valid_q <= decode_valid_q;
    end
  end

  // Rotation amounts, two cycles behind the exponents, then waiting for the table multipliers
  amounts_t amount_d;
  amounts_t amount_delay_q[AmountDelay];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_amount
    mk_twg_amount #(
        .Lane(lane)
    ) u_amount (
        .clk_i   (clk_i),
        .turns_i (lane_exp_q[lane][PsiExpWidth-1:BaseExpWidth]),
        .shift_i (lane_shift_q[lane]),
        .step_i  (step_q),
        .amount_o(amount_d[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    amount_delay_q[0] <= amount_d;
    for (int stage = 1; stage < AmountDelay; stage++) begin
      amount_delay_q[stage] <= amount_delay_q[stage-1];
    end
  end

  // Lane multipliers and shifters
  word_t gen_word;
  logic [Lanes-1:0] gen_valid;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic   base_valid;
    point_t base;

    mk_twg_base u_base (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(base_valid_q),
        .exp_i  (lane_exp_q[lane][BaseExpWidth-1:0]),
        .valid_o(base_valid),
        .value_o(base)
    );

    mk_twg_shift u_shift (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (base_valid),
        .value_i (base),
        .amount_i(amount_delay_q[AmountDelay-1][lane]),
        .valid_o (gen_valid[lane]),
        .value_o (gen_word[lane])
    );
  end

  // Stage FIFO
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

  // Load channels
  for (genvar channel = 0; channel < LoadChannels; channel++) begin : g_load
    mk_twg_load #(
        .FifoDepth   (LoadFifoDepth),
        .ClaimLatency(LoadClaimLatency)
    ) u_load (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(ld_req_valid_i[channel]),
        .req_ready_o(ld_req_ready_o[channel]),
        .req_i      (ld_req_i[channel]),
        .avail_o    (ld_avail_o[channel]),
        .claim_i    (ld_claim_i[channel]),
        .pop_i      (ld_pop_i[channel]),
        .factor_o   (ld_factor_o[channel]),
        .flush_i    (ld_flush_i[channel])
    );
  end

  `MK_ASSERT(OpKnown, req_valid_i |-> req_i.op inside {TwPower, TwRho, TwShift, TwCross, TwFinal},
             clk_i, rst_ni)
  `MK_ASSERT(ShiftAmountsInRange,
             req_valid_i && req_i.op inside {TwShift, TwFinal} |-> 32'(req_i.shift) < ExtendedWidth,
             clk_i, rst_ni)
  `MK_ASSERT(LanesInStep, gen_valid == '0 || gen_valid == '1, clk_i, rst_ni)

`ifdef MK_ASSERT_ON
  // Fields of the large-job ops
  logic large_op;
  logic segment_in_range;

  assign large_op = req_i.op inside {TwCross, TwFinal};
  assign segment_in_range = 32'(req_i.large_job.segment) < (32'd1 << req_i.large_job.split);

  `MK_ASSERT(SplitInRange, req_valid_i && large_op |-> 32'(req_i.large_job.split) <= MaxSplitLog,
             clk_i, rst_ni)
  `MK_ASSERT(SegmentInRange, req_valid_i && req_i.op == TwFinal |-> segment_in_range, clk_i, rst_ni)

  // Withdrawn requests
  // An aborted pass drops a request even while it waits here. The sequencer
  // flushes the generator once the pass has drained, and no request may come
  // before that flush, so the dropped request's words never reach a later pass.
  logic waiting_q;
  logic withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= 1'b0;
      withdrawn_q <= 1'b0;
    end else begin
      waiting_q <= req_valid_i && !req_ready_o && !flush_i;
      if (flush_i) begin
        withdrawn_q <= 1'b0;
      end else if (waiting_q && !req_valid_i) begin
        withdrawn_q <= 1'b1;
      end
    end
  end

  `MK_ASSERT(RequestHold, waiting_q && req_valid_i && !flush_i |-> $stable(req_i), clk_i, rst_ni)
  `MK_ASSERT(NoRequestBeforeFlush, withdrawn_q && !flush_i |-> !req_valid_i, clk_i, rst_ni)
`endif

endmodule
