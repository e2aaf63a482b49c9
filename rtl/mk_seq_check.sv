// Descriptor checks, three pipeline stages from job in to status out

`include "mk_assert.svh"

module mk_seq_check
  import mk_pkg::*;
#(
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48,
    // Admit large jobs up to 2^(MaxLogN+2) points with their scratch checks
    parameter bit LargeJobs = 1'b0,
    localparam int unsigned RangeWidth = 66
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     job_valid_i,
    input  job_t                     job_i,
    output logic                     job_valid_o,
    output job_t                     job_o,
    output status_e                  status_o,
    output logic    [RangeWidth-1:0] a_end_o,
    output logic    [RangeWidth-1:0] b_end_o,
    output logic    [RangeWidth-1:0] r_end_o
);

  localparam int unsigned JobMaxLogN = LargeJobs ? MaxLogN + MaxSplitLog : MaxLogN;
  localparam int unsigned JobLogNLimit = LargeJobs ? MaxJobLogNLimit : MaxLogNLimit;

  // Stage 1: register the job as it arrives
  logic job_valid_in_q;
  job_t job_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_in_q <= 1'b0;
    end else begin
      job_valid_in_q <= job_valid_i;
    end
  end

  // The result end of an integer job adds three operands. They are compressed
  // to two rows here, so that stage 2 holds a single two-operand add like the
  // other ends.
  localparam int unsigned LowWidth = 32;
  localparam int unsigned DescFieldWidth = 8;
  localparam int unsigned ByteBitsLog2 = 3;
  localparam int unsigned PointBytesLog2 = 3;

  typedef logic [DescFieldWidth-1:0] desc_field_t;
  typedef logic [LowWidth:0] low_sum_t;
  typedef logic [LowWidth+1:0] low_sum2_t;

  logic     [LowWidth-1:0] r_int_sum_q;
  low_sum_t                r_int_carry_q;

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      job_in_q <= job_i;
      r_int_sum_q <= job_i.desc.r_addr[LowWidth-1:0] ^ job_i.desc.a_len ^ job_i.desc.b_len;
      r_int_carry_q <= {
        (job_i.desc.r_addr[LowWidth-1:0] & job_i.desc.a_len)
            | (job_i.desc.r_addr[LowWidth-1:0] & job_i.desc.b_len)
            | (job_i.desc.a_len & job_i.desc.b_len),
        1'b0
      };
    end
  end

  // Stage 2: the range ends. Each end is an address plus one or two 32-bit
  // lengths. The low halves are summed here with their carries, and the high
  // half of the address is formed for every carry beside them, so that stage 3
  // only picks one and no carry runs through 66 bits in one cycle.
  localparam int unsigned HighWidth = RangeWidth - LowWidth;

  typedef logic [HighWidth-1:0] high_t;

  logic job_valid_q;
  job_t job_q;
  log_n_t log_n_in;
  logic [LowWidth-1:0] point_len;
  low_sum_t a_low_q, b_low_q, r_point_low_q;
  low_sum2_t r_int_low_q;
  high_t a_high_next_q, b_high_next_q, r_high_next_q, r_high_next2_q;

  assign log_n_in = (job_in_q.desc.log_n > desc_field_t'(JobLogNLimit)) ? log_n_t'(JobLogNLimit)
      : log_n_t'(job_in_q.desc.log_n);
  assign point_len = LowWidth'(1) << (log_n_in + log_n_t'(PointBytesLog2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= job_valid_in_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_in_q) begin
      job_q <= job_in_q;
      a_low_q <= low_sum_t'(job_in_q.desc.a_addr[LowWidth-1:0]) + low_sum_t'(job_in_q.desc.a_len);
      b_low_q <= low_sum_t'(job_in_q.desc.b_addr[LowWidth-1:0]) + low_sum_t'(job_in_q.desc.b_len);
      r_int_low_q <= low_sum2_t'(r_int_sum_q) + low_sum2_t'(r_int_carry_q);
      r_point_low_q <= low_sum_t'(job_in_q.desc.r_addr[LowWidth-1:0]) + low_sum_t'(point_len);
      a_high_next_q <= high_t'(job_in_q.desc.a_addr[HostAddrWidth-1:LowWidth]) + high_t'(1);
      b_high_next_q <= high_t'(job_in_q.desc.b_addr[HostAddrWidth-1:LowWidth]) + high_t'(1);
      r_high_next_q <= high_t'(job_in_q.desc.r_addr[HostAddrWidth-1:LowWidth]) + high_t'(1);
      r_high_next2_q <= high_t'(job_in_q.desc.r_addr[HostAddrWidth-1:LowWidth]) + high_t'(2);
    end
  end

  // End from the low sum's carry
  logic [RangeWidth-1:0] a_end, b_end, r_int_end, r_point_end;
  high_t a_high, b_high, r_high;

  assign a_high = high_t'(job_q.desc.a_addr[HostAddrWidth-1:LowWidth]);
  assign b_high = high_t'(job_q.desc.b_addr[HostAddrWidth-1:LowWidth]);
  assign r_high = high_t'(job_q.desc.r_addr[HostAddrWidth-1:LowWidth]);

  always_comb begin
    a_end = {a_low_q[LowWidth] ? a_high_next_q : a_high, a_low_q[LowWidth-1:0]};
    b_end = {b_low_q[LowWidth] ? b_high_next_q : b_high, b_low_q[LowWidth-1:0]};
    r_point_end = {r_point_low_q[LowWidth] ? r_high_next_q : r_high, r_point_low_q[LowWidth-1:0]};
    unique case (r_int_low_q[LowWidth+1:LowWidth])
      2'd1: r_int_end = {r_high_next_q, r_int_low_q[LowWidth-1:0]};
      2'd2: r_int_end = {r_high_next2_q, r_int_low_q[LowWidth-1:0]};
      default: r_int_end = {r_high, r_int_low_q[LowWidth-1:0]};
    endcase
  end

  // Scratch area of a large job
  // Its end is formed like the other ends, the low half summed in stage 2 and
  // the high half picked by the carry in stage 3. The ordinary build has none
  // of it, so the sequencer's checks keep their logic.
  localparam int unsigned ScratchAlignLog2 = 6;

  logic large_size, scratch_past_end, scratch_misaligned;

  if (LargeJobs) begin : g_scratch
    logic scratch_two_regions;
    logic [LowWidth-1:0] scratch_size;
    low_sum_t scratch_low_q;
    high_t scratch_high_next_q;
    logic [RangeWidth-1:0] scratch_end;

    assign scratch_two_regions = (job_in_q.desc.opcode == OpIntMul) ||
        (job_in_q.desc.opcode == OpPolyCyclic) || (job_in_q.desc.opcode == OpPolyNegacyclic);
    assign scratch_size = scratch_two_regions ? (point_len << 1) : point_len;

    always_ff @(posedge clk_i) begin
      if (job_valid_in_q) begin
        scratch_low_q <= low_sum_t'(job_in_q.desc.scratch_addr[LowWidth-1:0]) +
            low_sum_t'(scratch_size);
        scratch_high_next_q <= high_t'(job_in_q.desc.scratch_addr[HostAddrWidth-1:LowWidth]) +
            high_t'(1);
      end
    end

    assign scratch_end = {
      scratch_low_q[LowWidth] ? scratch_high_next_q
          : high_t'(job_q.desc.scratch_addr[HostAddrWidth-1:LowWidth]),
      scratch_low_q[LowWidth-1:0]
    };
    assign large_size = (job_q.desc.log_n > desc_field_t'(MaxLogN)) &&
        (job_q.desc.log_n <= desc_field_t'(JobMaxLogN));
    assign scratch_past_end = large_size && (scratch_end > (RangeWidth'(1) << AxiAddrWidth));
    assign scratch_misaligned = large_size && (job_q.desc.scratch_addr[ScratchAlignLog2-1:0] != '0);
  end else begin : g_no_scratch
    assign large_size = 1'b0;
    assign scratch_past_end = 1'b0;
    assign scratch_misaligned = 1'b0;
  end

  // Stage 3: checks in priority order
  // The tag passes through unchecked
  // verilator lint_off UNUSEDSIGNAL
  desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic is_int, is_poly, is_ntt, two_operands;
  logic bad_opcode, bad_reserved, unsupported, bad_size, bad_digit, bad_length, bad_align;
  desc_field_t log_n;
  digit_bits_t digit_bits;
  logic [RangeWidth-1:0] addr_limit;
  logic [RangeWidth-1:0] r_end;
  logic [RangeWidth-1:0] digit_capacity;
  logic [RangeWidth-1:0] point_capacity;
  logic [RangeWidth-1:0] a_bits, b_bits;
  log_n_t  log_n_sat;
  status_e status;

  assign desc = job_q.desc;
  assign log_n = desc.log_n;
  assign log_n_sat = (log_n > desc_field_t'(JobLogNLimit)) ? log_n_t'(JobLogNLimit) : log_n_t'(log_n);
  assign digit_bits = digit_bits_t'(desc.digit_bits);
  assign is_int = desc.opcode == OpIntMul;
  assign is_poly = (desc.opcode == OpPolyCyclic) || (desc.opcode == OpPolyNegacyclic);
  assign is_ntt = (desc.opcode == OpNttForward) || (desc.opcode == OpNttInverse);
  assign two_operands = is_int || is_poly;

  assign bad_opcode = !(is_int || is_poly || is_ntt);

  assign bad_reserved = (desc.flags[DescFieldWidth-1:1] != '0) || (desc.reserved != '0) ||
      ((desc.scratch_addr != '0) && !large_size) ||
      (!is_int && (desc.digit_bits != '0)) ||
      (is_ntt && ((desc.b_addr != '0) || (desc.b_len != '0)));

  assign unsupported = is_int && !CarrySupport;

  assign bad_size = (log_n < desc_field_t'(MinLogN)) || (log_n > desc_field_t'(JobMaxLogN));

  assign bad_digit = is_int && ((desc.digit_bits < desc_field_t'(MinDigitBits)) ||
                                (desc.digit_bits > desc_field_t'(max_digit_bits(
      log_n_sat
  ))));

  // Integer operands: ceil(8 len / b) > N/2 exactly when 8 len > b N/2
  assign digit_capacity = RangeWidth'(digit_bits) << (log_n_sat - 1'b1);
  assign point_capacity = RangeWidth'(1) << (log_n_sat + log_n_t'(PointBytesLog2));
  assign a_bits = RangeWidth'(desc.a_len) << ByteBitsLog2;
  assign b_bits = RangeWidth'(desc.b_len) << ByteBitsLog2;

  assign addr_limit = RangeWidth'(1) << AxiAddrWidth;
  assign r_end = is_int ? r_int_end : r_point_end;

  always_comb begin
    bad_length = 1'b0;
    if (desc.a_len == '0 || (two_operands && desc.b_len == '0)) begin
      bad_length = 1'b1;
    end
    if (is_int && ((a_bits > digit_capacity) || (b_bits > digit_capacity))) begin
      bad_length = 1'b1;
    end
    if (!is_int && ((desc.a_len[PointBytesLog2-1:0] != '0) || (RangeWidth'(desc.a_len) > point_capacity))) begin
      bad_length = 1'b1;
    end
    if (is_poly && ((desc.b_len[PointBytesLog2-1:0] != '0) || (RangeWidth'(desc.b_len) > point_capacity))) begin
      bad_length = 1'b1;
    end
    if ((a_end > addr_limit) || (two_operands && (b_end > addr_limit)) || (r_end > addr_limit)) begin
      bad_length = 1'b1;
    end
    if (scratch_past_end) begin
      bad_length = 1'b1;
    end
  end

  assign bad_align = (!is_int && ((desc.a_addr[PointBytesLog2-1:0] != '0) || (desc.r_addr[PointBytesLog2-1:0] != '0) ||
                                  (is_poly && (desc.b_addr[PointBytesLog2-1:0] != '0)))) ||
      scratch_misaligned;

  always_comb begin
    if (job_q.fetch_aborted) begin
      status = StAborted;
    end else if (job_q.desc_error) begin
      status = StDescError;
    end else if (bad_opcode) begin
      status = StBadOpcode;
    end else if (bad_reserved) begin
      status = StBadReserved;
    end else if (unsupported) begin
      status = StUnsupported;
    end else if (bad_size) begin
      status = StBadSize;
    end else if (bad_digit) begin
      status = StBadDigit;
    end else if (bad_length) begin
      status = StBadLength;
    end else if (bad_align) begin
      status = StBadAlign;
    end else begin
      status = StOk;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign status_o = status;
  assign a_end_o = a_end;
  assign b_end_o = b_end;
  assign r_end_o = r_end;

  `MK_ASSERT_KNOWN(JobValidKnown, job_valid_i, clk_i, rst_ni)
  `MK_ASSERT(StatusKnown, job_valid_o |-> !$isunknown(status_o), clk_i, rst_ni)

endmodule
