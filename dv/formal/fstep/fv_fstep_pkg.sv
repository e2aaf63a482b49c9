// Jobs, checks and step lists of the mk_fstep proof harness

package fv_fstep_pkg;
  import mk_pkg::*;

  // At most JobSlots jobs are open, so a two-bit number tells them apart
  typedef logic [JobIdxWidth-1:0] id_t;
  typedef logic [3:0] step_idx_t;

  localparam int unsigned PointBytesLog2 = 3;

  // One planted descriptor fault per job
  typedef enum logic [2:0] {
    FaultNone = 3'd0,
    FaultReserved = 3'd1,
    FaultFlags = 3'd2,
    FaultDigit = 3'd3,
    FaultLength = 3'd4,
    FaultAlign = 3'd5,
    FaultScratchEnd = 3'd6,
    FaultSpare = 3'd7
  } fault_e;

  // The free picks that make up a job
  typedef struct packed {
    logic [2:0] opcode;
    logic [1:0] size;
    fault_e     fault;
    queue_idx_t queue;
    logic       irq;
    logic       desc_error;
    logic       fetch_aborted;
    logic [1:0] words;
    logic       far;
  } pick_t;

  // What a step of a large job must carry
  typedef struct packed {
    step_kind_e                 kind;
    logic [SegmentWidth-1:0]    segment;
    logic                       operand_b;
    logic                       last;
    logic [7:0]                 opcode;
    logic [7:0]                 log_n;
    host_addr_t                 a_addr;
    logic [OperandLenWidth-1:0] a_len;
    host_addr_t                 b_addr;
    logic [OperandLenWidth-1:0] b_len;
    host_addr_t                 r_addr;
  } step_expect_t;

  // An item in the sequencer model
  typedef struct packed {
    id_t                    id;
    logic                   plain;
    queue_idx_t             queue;
    ring_idx_t              sq_index;
    logic [JobTagWidth-1:0] tag;
    logic                   irq;
    logic                   abort_seen;
  } seq_item_t;

  localparam host_addr_t OperandA = 64'h0010_0000;
  localparam host_addr_t OperandB = 64'h0020_0000;
  localparam host_addr_t Result = 64'h0030_0000;
  localparam host_addr_t Scratch = 64'h0040_0000;
  localparam int unsigned IdLsb = 6;

  function automatic logic is_int(input pick_t pick);
    return pick.opcode == 3'(OpIntMul);
  endfunction

  function automatic logic two_operand(input pick_t pick);
    return (pick.opcode == 3'(OpIntMul)) || (pick.opcode == 3'(OpPolyCyclic)) ||
        (pick.opcode == 3'(OpPolyNegacyclic));
  endfunction

  function automatic logic opcode_valid(input pick_t pick);
    return (pick.opcode >= 3'(OpIntMul)) && (pick.opcode <= 3'(OpNttInverse));
  endfunction

  function automatic logic [7:0] pick_log_n(input pick_t pick, input int unsigned max_log_n);
    return 8'(max_log_n) + 8'(pick.size);
  endfunction

  // Sizes M + 1 and M + 2 are the large jobs, M + 3 is too large
  function automatic logic large_size(input pick_t pick);
    return (pick.size == 2'd1) || (pick.size == 2'd2);
  endfunction

  function automatic host_addr_t id_addr(input host_addr_t base, input id_t id);
    return base | (host_addr_t'(id) << IdLsb);
  endfunction

  function automatic job_t pick_job(input id_t id, input pick_t pick, input int unsigned max_log_n,
                                    input int unsigned addr_width);
    job_t job;
    logic [7:0] log_n;
    log_n = pick_log_n(pick, max_log_n);
    job = '0;
    job.queue = pick.queue;
    job.sq_index = ring_idx_t'(id);
    job.desc_error = pick.desc_error;
    job.fetch_aborted = pick.fetch_aborted;
    job.desc.opcode = 8'(pick.opcode);
    job.desc.flags = {6'b0, pick.fault == FaultFlags, pick.irq};
    job.desc.log_n = log_n;
    if (is_int(pick)) begin
      job.desc.digit_bits = (pick.fault == FaultDigit) ?
          8'(max_digit_bits(log_n_t'(log_n))) + 8'd1 : 8'(MinDigitBits);
    end else begin
      job.desc.digit_bits = (pick.fault == FaultDigit) ? 8'd1 : 8'd0;
    end
    job.desc.tag = JobTagWidth'(id);
    job.desc.a_addr = id_addr(OperandA, id);
    job.desc.a_len = (pick.fault == FaultLength) ? '0 :
        OperandLenWidth'({pick.words, 3'b000}) + OperandLenWidth'(8);
    job.desc.r_addr = id_addr(Result, id);
    if (two_operand(pick)) begin
      job.desc.b_addr = id_addr(OperandB, id);
      job.desc.b_len  = OperandLenWidth'({pick.words, 3'b000}) + OperandLenWidth'(16);
    end
    if (pick.fault == FaultScratchEnd) begin
      job.desc.scratch_addr = (host_addr_t'(1) << addr_width) - host_addr_t'(DescBytes);
    end else if (pick.size != 2'd0) begin
      job.desc.scratch_addr = pick.far ? '0 : id_addr(Scratch, id);
    end
    if (pick.fault == FaultAlign) begin
      job.desc.scratch_addr[PointBytesLog2] = 1'b1;
    end
    job.desc.reserved[0] = (pick.fault == FaultReserved);
    return job;
  endfunction

  // Check status of a job above MaxLogN, from the priority order of the checks
  function automatic status_e pick_check(input pick_t pick, input logic carry_support);
    if (pick.fetch_aborted) begin
      return StAborted;
    end
    if (pick.desc_error) begin
      return StDescError;
    end
    if (!opcode_valid(pick)) begin
      return StBadOpcode;
    end
    if ((pick.fault == FaultReserved) || (pick.fault == FaultFlags) ||
        ((pick.fault == FaultDigit) && !is_int(
            pick
        ))) begin
      return StBadReserved;
    end
    if (is_int(pick) && !carry_support) begin
      return StUnsupported;
    end
    if (pick.size == 2'd3) begin
      return StBadSize;
    end
    if (pick.fault == FaultDigit) begin
      return StBadDigit;
    end
    if ((pick.fault == FaultLength) || (pick.fault == FaultScratchEnd)) begin
      return StBadLength;
    end
    if (pick.fault == FaultAlign) begin
      return StBadAlign;
    end
    return StOk;
  endfunction

  function automatic logic pick_good_large(input pick_t pick, input logic carry_support);
    return large_size(pick) && (pick_check(pick, carry_support) == StOk);
  endfunction

  // Steps of a large job: two or one forward passes, N2 sub-jobs and one
  // or two closing passes
  function automatic step_idx_t step_count(input pick_t pick);
    step_idx_t split;
    split = (pick.size == 2'd2) ? step_idx_t'(4) : step_idx_t'(2);
    if (is_int(pick)) begin
      return split + step_idx_t'(4);
    end
    if (two_operand(pick)) begin
      return split + step_idx_t'(3);
    end
    return split + step_idx_t'(2);
  endfunction

  function automatic step_expect_t expect_step(input id_t id, input pick_t pick,
                                               input step_idx_t index, input int unsigned max_log_n,
                                               input int unsigned addr_width);
    step_expect_t want;
    job_t job;
    step_idx_t split;
    step_idx_t first_job;
    host_addr_t region0;
    host_addr_t region1;
    host_addr_t segment_bytes;
    host_addr_t region_bytes;
    host_addr_t segment_off;
    job = pick_job(id, pick, max_log_n, addr_width);
    split = (pick.size == 2'd2) ? step_idx_t'(4) : step_idx_t'(2);
    first_job = two_operand(pick) ? step_idx_t'(2) : step_idx_t'(1);
    segment_bytes = host_addr_t'(1) << (max_log_n + PointBytesLog2);
    region_bytes = host_addr_t'(1) << (job.desc.log_n + 8'(PointBytesLog2));
    region0 = job.desc.scratch_addr;
    region1 = job.desc.scratch_addr + region_bytes;
    segment_off = host_addr_t'(index - first_job) << (max_log_n + PointBytesLog2);
    want = '0;
    want.opcode = job.desc.opcode;
    want.log_n = job.desc.log_n;
    want.last = (index == step_count(pick) - 1'b1);
    if (index < first_job) begin
      // Forward passes of the operands, or the de-interleave of NTT_INV
      want.kind = (pick.opcode == 3'(OpNttInverse)) ? StepDeinterleave : StepCrossForward;
      want.operand_b = (index == step_idx_t'(1));
      want.a_addr = want.operand_b ? job.desc.b_addr : job.desc.a_addr;
      want.a_len = want.operand_b ? job.desc.b_len : job.desc.a_len;
      want.r_addr = want.operand_b ? region1 : region0;
    end else if (index < first_job + split) begin
      want.kind = StepJob;
      want.segment = SegmentWidth'(index - first_job);
      want.log_n = 8'(max_log_n);
      want.a_addr = region0 + segment_off;
      want.a_len = OperandLenWidth'(segment_bytes);
      want.r_addr = region0 + segment_off;
      if (two_operand(pick)) begin
        want.opcode = 8'(OpPolyCyclic);
        want.b_addr = region1 + segment_off;
        want.b_len  = OperandLenWidth'(segment_bytes);
      end
    end else if (index == first_job + split) begin
      // The closing pass: interleave of NTT_FWD, inverse cross otherwise
      want.kind   = (pick.opcode == 3'(OpNttForward)) ? StepInterleave : StepCrossInverse;
      want.a_addr = region0;
      want.a_len  = OperandLenWidth'(region_bytes);
      want.r_addr = is_int(pick) ? region1 : job.desc.r_addr;
    end else begin
      want.kind   = StepCarry;
      want.a_addr = region1;
      want.a_len  = job.desc.a_len;
      want.b_len  = job.desc.b_len;
      want.r_addr = job.desc.r_addr;
    end
    return want;
  endfunction

  // Does an issued step carry what its place in the list asks for
  function automatic logic pick_step_matches(
      input step_job_t item, input id_t id, input pick_t pick, input step_idx_t index,
      input int unsigned max_log_n, input int unsigned addr_width);
    step_expect_t want;
    logic ok;
    want = expect_step(id, pick, index, max_log_n, addr_width);
    ok = item.step.internal && (item.step.kind == want.kind) &&
        (item.step.big_log_n == log_n_t'(pick_log_n(pick, max_log_n))) &&
        (item.step.last == want.last) && !item.job.desc_error && !item.job.fetch_aborted &&
        !item.job.desc.flags[DescFlagIrq] && (item.job.desc.opcode == want.opcode) &&
        (item.job.desc.log_n == want.log_n) && (item.job.desc.a_addr == want.a_addr) &&
        (item.job.desc.a_len == want.a_len) && (item.job.desc.r_addr == want.r_addr);
    unique case (want.kind)
      StepCrossForward: ok &= item.step.operand_b == want.operand_b;
      StepJob: begin
        ok &= (item.step.segment == want.segment) && (item.job.desc.b_addr == want.b_addr) &&
            (item.job.desc.b_len == want.b_len) &&
            (item.step.negacyclic == (pick.opcode == 3'(OpPolyNegacyclic)));
      end
      StepCarry: ok &= item.job.desc.b_len == want.b_len;
      default: ;
    endcase
    return ok;
  endfunction

endpackage
