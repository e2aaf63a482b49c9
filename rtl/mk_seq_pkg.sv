// Types and helpers shared by the sequencer and its job table

package mk_seq_pkg;
  import mk_pkg::*;

  localparam int unsigned TagWidth = 32;
  // Two words' corrected counts fit in the low part of a job's ECC count
  localparam int unsigned EccLowWidth = EccWordCountWidth + 1;
  // An end is an address plus up to two lengths
  localparam int unsigned EndWidth = HostAddrWidth + 2;

  // Job table
  typedef struct packed {
    logic [QueueIdxWidth-1:0]   queue;
    logic [RingIdxWidth-1:0]    sq_index;
    logic [TagWidth-1:0]        tag;
    logic                       irq;
    opcode_e                    opcode;
    log_n_t                     log_n;
    digit_bits_t                digit_bits;
    logic [HostAddrWidth-1:0]   a_addr;
    logic [OperandLenWidth-1:0] a_len;
    logic [HostAddrWidth-1:0]   b_addr;
    logic [OperandLenWidth-1:0] b_len;
    logic [HostAddrWidth-1:0]   r_addr;
    logic [ResultLenWidth-1:0]  r_len;
    logic [EndWidth-1:0]        a_end;
    logic [EndWidth-1:0]        b_end;
    logic [EndWidth-1:0]        r_end;
    logic                       internal;
    step_kind_e                 kind;
    logic                       chunk;
    log_n_t                     big_log_n;
    logic                       negacyclic;
    pass_large_t                large_job;
  } slot_t;

  typedef logic [JobIdxWidth-1:0] slot_idx_t;

  // Pass fields of a job
  typedef struct packed {
    opcode_e     opcode;
    log_n_t      log_n;
    pass_large_t large_job;
  } pass_job_t;

  // Factors that every pass of a sub-job carries
  // verilator lint_off UNUSEDSIGNAL
  function automatic pass_large_t large_of(input step_t step, input log_n_t max_log_n);
    pass_large_t factors;
    factors = '0;
    if (step.internal && (step.kind == StepJob)) begin
      factors = '{
          sub_job: 1'b1,
          split_log: SplitLogWidth'(step.big_log_n - max_log_n),
          segment: step.segment,
          negacyclic: step.negacyclic,
          chunk: '0
      };
    end
    return factors;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
