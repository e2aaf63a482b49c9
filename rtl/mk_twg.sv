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
  localparam int unsigned Latency = 2 + BaseStages + ShiftStages;

  typedef logic [Lanes-1:0][ShiftWidth-1:0] amounts_t;
  typedef logic [RootExpWidth-1:0] root_exp_t;

  // Lane forms of the large-job ops, indexed by {split, negacyclic}
  localparam int unsigned LargeModes = 2 ** (SplitLogWidth + 1);
  localparam int unsigned PowerIdxWidth = 3;
  localparam int unsigned FieldPeriod = ExtendedWidth;
  // omega_16 = 2^156 and psi_16 = 2^78
  localparam int unsigned Omega16Shift = 156;
  localparam int unsigned Psi16Shift = 78;
  // psi_(16 N2) = psi'^(2^(FinalRampLsb - split))
  localparam int unsigned FinalRampLsb = PsiExpWidth - 5;

  typedef logic [LargeModes-1:0][PowerIdxWidth-1:0] cross_powers_t;
  typedef logic [LargeModes-1:0][ShiftWidth-1:0] large_shifts_t;

  // Base power of TwCross lane l = N2 g + k2: k2, or 2 k2 + 1 when negacyclic
  function automatic cross_powers_t cross_powers(input int unsigned lane);
    cross_powers_t powers;
    int unsigned   k2;
    powers = '0;
    for (int unsigned split = 0; split <= MaxSplitLog; split++) begin
      k2 = lane % (1 << split);
      powers[2*split] = PowerIdxWidth'(k2);
      powers[2*split+1] = PowerIdxWidth'(2 * k2 + 1);
    end
    return powers;
  endfunction

  // Shift of TwCross lane l: 156 g k2, or 78 g (2 k2 + 1) when negacyclic
  function automatic large_shifts_t cross_shifts(input int unsigned lane);
    large_shifts_t shifts;
    int unsigned   k2;
    int unsigned   group;
    shifts = '0;
    for (int unsigned split = 0; split <= MaxSplitLog; split++) begin
      k2 = lane % (1 << split);
      group = lane / (1 << split);
      shifts[2*split] = ShiftWidth'((Omega16Shift * group * k2) % FieldPeriod);
      shifts[2*split+1] = ShiftWidth'((Psi16Shift * group * (2 * k2 + 1)) % FieldPeriod);
    end
    return shifts;
  endfunction

  // Shift of TwSegment lane l, psi_N2^(-k2) with psi_1 = 2^96, psi_2 = 2^48
  // and psi_4 = 2^120, at both entries of a split
  function automatic large_shifts_t segment_shifts(input int unsigned lane);
    large_shifts_t shifts;
    int unsigned   root_shift[3] = '{96, 48, 120};
    int unsigned   k2;
    shifts = '0;
    for (int unsigned split = 0; split <= MaxSplitLog; split++) begin
      k2 = lane % (1 << split);
      shifts[2*split] = ShiftWidth'((FieldPeriod - (root_shift[split] * k2) % FieldPeriod) %
                                    FieldPeriod);
      shifts[2*split+1] = shifts[2*split];
    end
    return shifts;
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
  logic accept;
  tw_req_t req_q;
  logic req_valid_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= accept;
    end
  end

  // Lane exponents and shifts
  logic [ShiftWidth-1:0] step, step_q;
  logic [$clog2(LargeModes)-1:0] large_mode;
  logic [PowerIdxWidth-1:0] ramp_factor;
  logic [Lanes-1:0][PsiExpWidth-1:0] power, lane_exp, lane_exp_q;
  amounts_t lane_shift, lane_shift_q;
  logic base_valid_q;

  assign step = (req_q.op == TwShift) ? req_q.step : '0;
  assign large_mode = {req_q.large_job.split, req_q.large_job.negacyclic};
  assign ramp_factor = {req_q.large_job.segment, req_q.large_job.negacyclic};

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_power
    assign power[lane] = PsiExpWidth'(req_q.exp * PsiExpWidth'(lane));
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_exp
    localparam cross_powers_t CrossPowers = cross_powers(lane);
    localparam large_shifts_t CrossShifts = cross_shifts(lane);
    localparam large_shifts_t SegmentShifts = segment_shifts(lane);

    logic [PsiExpWidth-1:0] ramp;

    // TwFinal lane l steps by psi_(16 N2)^(-m) from the base, m = 2 k2 + negacyclic
    assign ramp = PsiExpWidth'(PsiExpWidth'(ramp_factor) * PsiExpWidth'(lane)) <<
        (FinalRampLsb - 32'(req_q.large_job.split));

    always_comb begin
      lane_shift[lane] = '0;
      unique case (req_q.op)
        TwPower: lane_exp[lane] = power[lane];
        TwRho: begin
          lane_exp[lane] = req_q.exp;
          lane_exp[lane][PsiExpWidth-1:RootExpLsb] = req_q.exp[PsiExpWidth-1:RootExpLsb] +
              rho_offset(req_q.k, req_q.radix, LaneIdxWidth'(lane));
        end
        TwCross: begin
          lane_exp[lane]   = power[CrossPowers[large_mode]];
          lane_shift[lane] = CrossShifts[large_mode];
        end
        TwFinal: begin
          lane_exp[lane]   = req_q.exp - ramp;
          lane_shift[lane] = req_q.shift;
        end
        TwSegment: begin
          lane_exp[lane]   = '0;
          lane_shift[lane] = SegmentShifts[large_mode];
        end
        default: begin
          lane_exp[lane]   = req_q.exp;
          lane_shift[lane] = req_q.shift;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      lane_exp_q <= lane_exp;
      lane_shift_q <= lane_shift;
      step_q <= step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q <= 1'b0;
    end else begin
      base_valid_q <= req_valid_q;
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
      .Depth  (FifoDepth),
      .Latency(Latency)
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
        .FifoDepth(LoadFifoDepth)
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

  `MK_ASSERT(OpKnown,
             req_valid_i |-> req_i.op inside {TwPower, TwRho, TwShift, TwCross, TwFinal, TwSegment},
             clk_i, rst_ni)
  `MK_ASSERT(ShiftAmountsInRange,
             req_valid_i && req_i.op inside {TwShift, TwFinal} |-> 32'(req_i.shift) < ExtendedWidth,
             clk_i, rst_ni)
  `MK_ASSERT(LanesInStep, gen_valid == '0 || gen_valid == '1, clk_i, rst_ni)

`ifdef MK_ASSERT_ON
  // Fields of the large-job ops
  logic large_op;
  logic segment_in_range;

  assign large_op = req_i.op inside {TwCross, TwFinal, TwSegment};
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
