// Step plan of a large job: walks its steps in order and forms each one.
// A job starts at its first pass, moves to the second operand's pass for
// two-operand jobs, then to one sub-job per segment and the final passes.
// Every scratch address is the scratch base plus a multiple of one segment
// (8 N1 bytes), so the step's addresses each take one short add above the
// segment's bit and none below it.

`include "mk_assert.svh"

module mk_fstep_plan
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // verilator lint_off UNUSEDSIGNAL  // the reserved bytes and the error flags
    input  job_t      job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      start_i,
    input  logic      advance_i,
    output step_job_t step_o,
    output logic      last_o
);

  localparam int unsigned PointBytesLog2 = 3;
  localparam int unsigned SegmentLsb = MaxLogN + PointBytesLog2;
  localparam int unsigned SegmentIdxWidth = MaxSplitLog + 1;
  localparam int unsigned SegmentAddWidth = AxiAddrWidth - SegmentLsb;
  localparam logic [OperandLenWidth-1:0] SegmentBytes = OperandLenWidth'(1) << SegmentLsb;

  typedef logic [SegmentIdxWidth-1:0] segment_idx_t;

  typedef enum logic [2:0] {
    PlanFirst,
    PlanOperandB,
    PlanSub,
    PlanFinal,
    PlanCarry
  } plan_e;

  plan_e phase_q;
  logic [SegmentWidth-1:0] k2_q;

  // Job shape
  opcode_e opcode;
  log_n_t log_n;
  logic [SplitLogWidth-1:0] split_log;
  logic [SegmentWidth-1:0] k2_last;
  logic is_int, two_operands, negacyclic;
  segment_idx_t segments;
  logic [OperandLenWidth-1:0] job_bytes;

  assign opcode = opcode_e'(job_i.desc.opcode);
  assign log_n = log_n_t'(job_i.desc.log_n);
  assign split_log = SplitLogWidth'(log_n - log_n_t'(MaxLogN));
  assign k2_last = SegmentWidth'((1 << split_log) - 1);
  assign segments = segment_idx_t'(1) << split_log;
  assign is_int = opcode == OpIntMul;
  assign two_operands = is_int || (opcode == OpPolyCyclic) || (opcode == OpPolyNegacyclic);
  assign negacyclic = opcode == OpPolyNegacyclic;
  assign job_bytes = OperandLenWidth'(1) << (log_n + log_n_t'(PointBytesLog2));

  // Walk
  plan_e phase_next;

  always_comb begin
    phase_next = phase_q;
    unique case (phase_q)
      PlanFirst: phase_next = two_operands ? PlanOperandB : PlanSub;
      PlanOperandB: phase_next = PlanSub;
      PlanSub: phase_next = (k2_q == k2_last) ? PlanFinal : PlanSub;
      PlanFinal: phase_next = PlanCarry;
      default: phase_next = phase_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PlanFirst;
      k2_q <= '0;
    end else if (start_i) begin
      phase_q <= PlanFirst;
      k2_q <= '0;
    end else if (advance_i) begin
      phase_q <= phase_next;
      if (phase_q == PlanSub) begin
        k2_q <= k2_q + 1'b1;
      end
    end
  end

  assign last_o = (phase_q == PlanCarry) || ((phase_q == PlanFinal) && !is_int);

  // Scratch addresses
  // verilator lint_off UNUSEDSIGNAL  // the scratch area lies below 2^AxiAddrWidth
  function automatic host_addr_t scratch_at(input host_addr_t base, input segment_idx_t index);
    // verilator lint_on UNUSEDSIGNAL
    logic [SegmentAddWidth-1:0] upper;
    upper = base[AxiAddrWidth-1:SegmentLsb] + SegmentAddWidth'(index);
    return host_addr_t'({upper, base[SegmentLsb-1:0]});
  endfunction

  host_addr_t scratch;
  segment_idx_t a_index, b_index, r_index;
  host_addr_t a_scratch, b_scratch, r_scratch;

  assign scratch = job_i.desc.scratch_addr;

  // R0 segment k2 for sub-jobs, R1 for the carry source
  assign a_index = (phase_q == PlanSub) ? segment_idx_t'(k2_q) : segments;
  // R1 segment k2
  assign b_index = segments + segment_idx_t'(k2_q);
  // R1 for the B pass and the integer inverse pass, R0 segment k2 otherwise
  assign r_index = ((phase_q == PlanSub) || (phase_q == PlanFirst)) ? segment_idx_t'(k2_q)
      : segments;

  assign a_scratch = scratch_at(scratch, a_index);
  assign b_scratch = scratch_at(scratch, b_index);
  assign r_scratch = scratch_at(scratch, r_index);

  // Step fields
  step_job_t step;

  always_comb begin
    step = '0;
    step.job.queue = job_i.queue;
    step.job.sq_index = job_i.sq_index;
    step.job.desc.tag = job_i.desc.tag;
    step.job.desc.opcode = job_i.desc.opcode;
    step.job.desc.log_n = job_i.desc.log_n;
    step.job.desc.digit_bits = is_int ? job_i.desc.digit_bits : '0;
    step.step.internal = 1'b1;
    step.step.big_log_n = log_n;
    step.step.negacyclic = negacyclic;
    step.step.last = last_o;

    unique case (phase_q)
      PlanFirst: begin
        step.step.kind = (opcode == OpNttInverse) ? StepDeinterleave : StepCrossForward;
        step.job.desc.a_addr = job_i.desc.a_addr;
        step.job.desc.a_len = job_i.desc.a_len;
        step.job.desc.r_addr = r_scratch;
      end
      PlanOperandB: begin
        step.step.kind = StepCrossForward;
        step.step.operand_b = 1'b1;
        step.job.desc.a_addr = job_i.desc.b_addr;
        step.job.desc.a_len = job_i.desc.b_len;
        step.job.desc.r_addr = r_scratch;
      end
      PlanSub: begin
        step.step.kind = StepJob;
        step.step.segment = k2_q;
        step.job.desc.log_n = 8'(MaxLogN);
        step.job.desc.digit_bits = '0;
        step.job.desc.a_addr = a_scratch;
        step.job.desc.a_len = SegmentBytes;
        step.job.desc.r_addr = a_scratch;
        if (two_operands) begin
          step.job.desc.opcode = 8'(OpPolyCyclic);
          step.job.desc.b_addr = b_scratch;
          step.job.desc.b_len  = SegmentBytes;
        end
      end
      PlanFinal: begin
        step.step.kind = (opcode == OpNttForward) ? StepInterleave : StepCrossInverse;
        step.job.desc.a_addr = scratch;
        step.job.desc.a_len = job_bytes;
        step.job.desc.r_addr = is_int ? r_scratch : job_i.desc.r_addr;
      end
      default: begin
        step.step.kind = StepCarry;
        step.job.desc.a_addr = a_scratch;
        step.job.desc.a_len = job_i.desc.a_len;
        step.job.desc.b_len = job_i.desc.b_len;
        step.job.desc.r_addr = job_i.desc.r_addr;
      end
    endcase
  end

  assign step_o = step;

  `MK_ASSERT_INIT(SegmentBelowAddress, AxiAddrWidth > SegmentLsb)
  `MK_ASSERT_INIT(SplitFits, MaxLogN + MaxSplitLog <= MaxJobLogNLimit)
  `MK_ASSERT(LargeSize, advance_i |-> (split_log != '0) && (32'(split_log) <= MaxSplitLog), clk_i,
             rst_ni)
  `MK_ASSERT(NoAdvancePastLast, advance_i |-> !last_o, clk_i, rst_ni)
  `MK_ASSERT(CarryOnlyForIntegers, phase_q == PlanCarry |-> is_int, clk_i, rst_ni)

endmodule
