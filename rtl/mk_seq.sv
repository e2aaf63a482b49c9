// Sequencer: the in-order job table and the phases of every job.
// Jobs enter the table in acceptance order, get their checks, and then pass
// load, forward, inverse, store and complete, each phase taking jobs in table
// order. A scratchpad is owned by one job at a time (scratchpad 0 from the A
// load to the last store read, scratchpad 1 from the B load to the end of the
// forward phase), so the next job's B load runs under the previous inverse.
// With one datapath, A's forward stages run first, then B's on scratchpad 1,
// whose last stage is fused with the product, and twisted loads wait for the
// datapath to be free. The steps of a large job are items of the table too.
// A sub-job is an ordinary job whose passes carry the large job's factors,
// and a chunk step is run by the chunk engine once it is the oldest item,
// while the phases above wait at it.
`include "mk_assert.svh"

module mk_seq
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48,
    localparam int unsigned NumSpms = 2
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Jobs from the queues
    input  logic                                                    job_valid_i,
    input  step_job_t                                               job_i,
    output logic                                                    done_valid_o,
    input  logic                                                    done_ready_i,
    output job_done_t                                               done_o,
    input  logic        [     NumQueues-1:0]                        abort_i,
    // Operand loads
    output logic        [       NumSpms-1:0]                        load_valid_o,
    input  logic        [       NumSpms-1:0]                        load_ready_i,
    output load_cmd_t   [       NumSpms-1:0]                        load_cmd_o,
    output load_plan_t  [       NumSpms-1:0]                        load_plan_o,
    output logic        [       NumSpms-1:0]                        load_abort_o,
    input  logic        [       NumSpms-1:0]                        load_done_i,
    input  status_e     [       NumSpms-1:0]                        load_status_i,
    // Address generator passes, one per scratchpad
    output logic        [       NumSpms-1:0]                        pass_valid_o,
    input  logic        [       NumSpms-1:0]                        pass_ready_i,
    output pass_cmd_t   [       NumSpms-1:0]                        pass_cmd_o,
    output logic        [       NumSpms-1:0]                        pass_abort_o,
    input  logic        [       NumSpms-1:0]                        pass_done_i,
    // Result store
    output logic                                                    store_valid_o,
    input  logic                                                    store_ready_i,
    output store_cmd_t                                              store_cmd_o,
    output chunk_plan_t                                             store_runs_o,
    output logic                                                    store_abort_o,
    input  logic                                                    store_done_i,
    input  status_e                                                 store_status_i,
    // Carry resolution
    output logic                                                    crr_start_o,
    output digit_bits_t                                             crr_digit_bits_o,
    output log_n_t                                                  crr_log_n_o,
    output logic        [ResultLenWidth-1:0]                        crr_out_bytes_o,
    output logic                                                    crr_chain_o,
    output logic                                                    crr_more_o,
    input  logic                                                    crr_done_i,
    input  logic                                                    crr_overflow_i,
    // Store reads of scratchpad st_spm_o to carry resolution or straight to the DMA
    output logic                                                    st_spm_o,
    input  logic                                                    spm_st_issue_i,
    input  logic                                                    spm_st_valid_i,
    input  logic                                                    crr_in_ready_i,
    input  logic                                                    dma_pts_ready_i,
    output logic                                                    crr_in_issue_o,
    output logic                                                    crr_in_valid_o,
    output logic                                                    dma_pts_issue_o,
    output logic                                                    dma_pts_valid_o,
    output logic                                                    st_ready_o,
    // Scratchpad errors, aligned with read data
    input  logic        [       NumSpms-1:0]                        ecc_fatal_i,
    input  logic        [       NumSpms-1:0][EccWordCountWidth-1:0] ecc_corrected_i,
    // Twiddle generator
    output logic                                                    tw_flush_o,
    // Scratchpad of datapath 0
    output dp_route_e                                               dp_route_o
);

  localparam int unsigned SlotCountWidth = JobIdxWidth + 1;
  localparam int unsigned EccJobWidth = EccCountWidth;
  // Two words' corrected counts fit in the low part of a job's ECC count
  localparam int unsigned EccLowWidth = EccWordCountWidth + 1;
  localparam int unsigned EccHighWidth = EccJobWidth - EccLowWidth;
  localparam int unsigned TagWidth = 32;
  localparam int unsigned PointBytesLog2 = 3;
  // An end is an address plus up to two lengths
  localparam int unsigned EndWidth = HostAddrWidth + 2;
  // Copies of the job at each load pointer and at the compute pointer
  localparam int unsigned PassJobCopies = NumSpms + 1;
  localparam int unsigned ComputeCopy = NumSpms;
  localparam bit Solo = (NumDatapaths == 1);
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

  slot_t   [JobSlots-1:0] slot_q;
  status_e [JobSlots-1:0] status_q;
  logic    [JobSlots-1:0] valid_q;
  logic [JobSlots-1:0] load_a_done_q, load_b_done_q, compute_done_q, store_done_q;
  logic [JobSlots-1:0][EccJobWidth-1:0] ecc_q;
  logic [JobSlots-1:0] chunk_done_q;

  slot_idx_t head_q, tail_q;
  slot_idx_t compute_ptr_q;

  // Checks
  logic    chk_valid;
  job_t    chk_job;
  status_e chk_status;
  logic [EndWidth-1:0] chk_a_end, chk_b_end, chk_r_end;
  logic step_valid_q;
  step_t step_in_q, chk_step;
  logic chk_chunk;

  // Chunk engine
  logic chunk_active, chunk_done, chunk_waiting, chunk_start, chunk_skip;
  logic [JobSlots-1:0] chunk_done_set;
  logic [NumSpms-1:0] chunk_load_valid, chunk_load_abort;
  load_cmd_t  chunk_load_cmd;
  load_plan_t chunk_load_plan;
  logic [NumSpms-1:0] chunk_pass_offer, chunk_pass_grant, chunk_pass_taken, chunk_pass_abort;
  pass_cmd_t [NumSpms-1:0] chunk_pass_cmd;
  logic chunk_store_valid, chunk_store_abort;
  store_cmd_t  chunk_store_cmd;
  chunk_plan_t chunk_store_runs;
  logic chunk_crr_start, chunk_crr_chain, chunk_crr_more, chunk_crr_last;
  digit_bits_t chunk_crr_digit_bits;
  log_n_t chunk_crr_log_n;
  logic [ResultLenWidth-1:0] chunk_crr_out_bytes;
  logic chunk_st_spm, chunk_st_int, chunk_route_turn, chunk_route_spm, chunk_tw_flush;
  logic st_reads_idle;
  logic [JobSlots-1:0] slot_ok_next;

  mk_seq_check #(
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(job_valid_i),
      .job_i      (job_i.job),
      .job_valid_o(chk_valid),
      .job_o      (chk_job),
      .status_o   (chk_status),
      .a_end_o    (chk_a_end),
      .b_end_o    (chk_b_end),
      .r_end_o    (chk_r_end)
  );

  // The step travels beside the job through the checks' first two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      step_in_q <= job_i.step;
    end
    if (step_valid_q) begin
      chk_step <= step_in_q;
    end
  end

  // Chunk steps were checked as the large job, where their sizes are legal
  assign chk_chunk = chk_step.internal && (chk_step.kind != StepJob);

  function automatic logic is_two_operand(input opcode_e opcode);
    return (opcode == OpIntMul) || (opcode == OpPolyCyclic) || (opcode == OpPolyNegacyclic);
  endfunction

  // Factors that every pass of a sub-job carries
  // verilator lint_off UNUSEDSIGNAL
  function automatic pass_large_t large_of(input step_t step);
    pass_large_t factors;
    factors = '0;
    if (step.internal && (step.kind == StepJob)) begin
      factors = '{
          sub_job: 1'b1,
          split_log: SplitLogWidth'(step.big_log_n - log_n_t'(MaxLogN)),
          segment: step.segment,
          negacyclic: step.negacyclic,
          chunk: '0
      };
    end
    return factors;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic slot_t make_slot(
      input job_t job, input step_t step, input logic [EndWidth-1:0] a_end,
      input logic [EndWidth-1:0] b_end, input logic [EndWidth-1:0] r_end);
    slot_t slot;
    logic  no_desc;
    no_desc = job.desc_error || job.fetch_aborted;
    slot.queue = job.queue;
    slot.sq_index = job.sq_index;
    slot.tag = no_desc ? '0 : job.desc.tag;
    slot.irq = no_desc ? 1'b1 : job.desc.flags[DescFlagIrq];
    slot.opcode = opcode_e'(job.desc.opcode);
    slot.log_n = log_n_t'(job.desc.log_n);
    slot.digit_bits = digit_bits_t'(job.desc.digit_bits);
    slot.a_addr = job.desc.a_addr;
    slot.a_len = job.desc.a_len;
    slot.b_addr = job.desc.b_addr;
    slot.b_len = job.desc.b_len;
    slot.r_addr = job.desc.r_addr;
    slot.r_len = (job.desc.opcode == OpIntMul) ?
        (ResultLenWidth'(job.desc.a_len) + ResultLenWidth'(job.desc.b_len)) :
        (ResultLenWidth'(1) << (job.desc.log_n[LogNWidth-1:0] + LogNWidth'(PointBytesLog2)));
    slot.a_end = a_end;
    slot.b_end = b_end;
    slot.r_end = r_end;
    slot.internal = step.internal;
    slot.kind = step.kind;
    slot.chunk = step.internal && (step.kind != StepJob);
    slot.big_log_n = step.big_log_n;
    slot.negacyclic = step.negacyclic;
    slot.large_job = large_of(step);
    return slot;
  endfunction

  // Age of a slot relative to the head of the table
  function automatic slot_idx_t age(input slot_idx_t idx, input slot_idx_t head);
    return idx - head;
  endfunction

  // Range ends come from the checks, so the hazard compares and never adds
  function automatic logic overlaps(
      input logic [HostAddrWidth-1:0] lo_a, input logic [EndWidth-1:0] hi_a,
      input logic [ResultLenWidth-1:0] len_a, input logic [HostAddrWidth-1:0] lo_b,
      input logic [EndWidth-1:0] hi_b, input logic [ResultLenWidth-1:0] len_b);
    return (EndWidth'(lo_a) < hi_b) && (EndWidth'(lo_b) < hi_a) && (len_a != '0) && (len_b != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory ordering: operand reads wait for older jobs' result writes
  logic [JobSlots-1:0] hazard_a_q, hazard_b_q;
  logic [JobSlots-1:0] writes_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_a_q <= '1;
      hazard_b_q <= '1;
    end else begin
      for (int e = 0; e < JobSlots; e++) begin
        hazard_a_q[e] <= 1'b0;
        hazard_b_q[e] <= 1'b0;
        for (int k = 0; k < JobSlots; k++) begin
          // A failed step of a large job holds the later items until its
          // record is taken, when the step expander has seen the error
          if (valid_q[k] && slot_q[k].internal && (status_q[k] != StOk) && (age(
                  slot_idx_t'(k), head_q
              ) < age(
                  slot_idx_t'(e), head_q
              ))) begin
            hazard_a_q[e] <= 1'b1;
            hazard_b_q[e] <= 1'b1;
          end
          if (valid_q[k] && !store_done_q[k] && (writes_open[k] || (status_q[k] == StOk)) && (age(
                  slot_idx_t'(k), head_q
              ) < age(
                  slot_idx_t'(e), head_q
              ))) begin
            if (overlaps(
                    slot_q[e].a_addr,
                    slot_q[e].a_end,
                    ResultLenWidth'(slot_q[e].a_len),
                    slot_q[k].r_addr,
                    slot_q[k].r_end,
                    slot_q[k].r_len
                )) begin
              hazard_a_q[e] <= 1'b1;
            end
            if (overlaps(
                    slot_q[e].b_addr,
                    slot_q[e].b_end,
                    ResultLenWidth'(slot_q[e].b_len),
                    slot_q[k].r_addr,
                    slot_q[k].r_end,
                    slot_q[k].r_len
                )) begin
              hazard_b_q[e] <= 1'b1;
            end
          end
        end
      end
      // The flags of a slot being filled were formed from its last job, so
      // the new job's loads wait a cycle for flags of its own
      if (chk_valid) begin
        hazard_a_q[tail_q] <= 1'b1;
        hazard_b_q[tail_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase engines
  // Scratchpad ownership
  logic spm0_busy_q, spm1_busy_q;
  logic spm0_release, spm1_release;
  logic [JobSlots-1:0] slot_loaded_a, slot_loaded_b;

  // Load phases, index 0 loads A into scratchpad 0, index 1 loads B into scratchpad 1
  logic [NumSpms-1:0] load_idle, load_run, load_pass_sent, load_step;
  logic [NumSpms-1:0] load_ord_valid, load_ord_abort, load_job_ok;
  logic [NumSpms-1:0] load_pass_pending, load_pass_taken;
  slot_idx_t [NumSpms-1:0] load_ptr;
  logic [NumSpms-1:0] load_done_set;
  logic [NumSpms-1:0] load_needed, load_ready_to_start;
  logic [NumSpms-1:0] load_twist;
  logic load_a_can_start;
  logic dp_free_a, dp_free_b;
  logic [NumSpms-1:0] load_fail;
  status_e [NumSpms-1:0] load_fail_status;


  // ---------------------------------------------------------------------------
  // Table bookkeeping
  logic    alloc;
  logic    retire;
  logic    [JobSlots-1:0] status_err_set;
  status_e [JobSlots-1:0] status_err_value;
  logic    [JobSlots-1:0] abort_hit;
  logic [JobSlots-1:0] compute_done_set, store_done_set;
  logic [JobSlots-1:0][EccLowWidth-1:0] ecc_add;

  assign alloc = chk_valid;

  // A job whose queue is being aborted completes as ABORTED unless it has a status
  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      abort_hit[e] = valid_q[e] && abort_i[slot_q[e].queue] && (status_q[e] == StOk);
    end
  end

  // Saturating ECC count per job
  // The upper part's increment comes from the register alone and is picked
  // by the carry of the low add, so no carry runs from the pointer's choice
  // of count through all 32 bits.
  typedef logic [EccLowWidth:0] ecc_low_sum_t;

  logic [JobSlots-1:0][EccJobWidth-1:0] ecc_next;

  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      automatic ecc_low_sum_t low_sum;
      automatic logic [EccHighWidth-1:0] high;
      low_sum = ecc_low_sum_t'(ecc_q[e][EccLowWidth-1:0]) + ecc_low_sum_t'(ecc_add[e]);
      high = ecc_q[e][EccJobWidth-1:EccLowWidth];
      if (low_sum[EccLowWidth] && (high == '1)) begin
        ecc_next[e] = '1;
      end else if (low_sum[EccLowWidth]) begin
        ecc_next[e] = {high + 1'b1, low_sum[EccLowWidth-1:0]};
      end else begin
        ecc_next[e] = {high, low_sum[EccLowWidth-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      status_q <= '{default: StOk};
      load_a_done_q <= '0;
      load_b_done_q <= '0;
      compute_done_q <= '0;
      store_done_q <= '0;
      ecc_q <= '0;
      chunk_done_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc) begin
        valid_q[tail_q] <= 1'b1;
        status_q[tail_q] <= chk_chunk ? StOk : chk_status;
        load_a_done_q[tail_q] <= 1'b0;
        load_b_done_q[tail_q] <= 1'b0;
        compute_done_q[tail_q] <= 1'b0;
        store_done_q[tail_q] <= 1'b0;
        ecc_q[tail_q] <= '0;
        chunk_done_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      for (int e = 0; e < JobSlots; e++) begin
        if (abort_hit[e]) begin
          status_q[e] <= StAborted;
        end else if (status_err_set[e] && (status_q[e] == StOk)) begin
          status_q[e] <= status_err_value[e];
        end
        if (load_done_set[0] && (slot_idx_t'(e) == load_ptr[0])) begin
          load_a_done_q[e] <= 1'b1;
        end
        if (load_done_set[1] && (slot_idx_t'(e) == load_ptr[1])) begin
          load_b_done_q[e] <= 1'b1;
        end
        if (compute_done_set[e]) begin
          compute_done_q[e] <= 1'b1;
        end
        if (store_done_set[e]) begin
          store_done_q[e] <= 1'b1;
        end
        if (chunk_done_set[e]) begin
          chunk_done_q[e] <= 1'b1;
        end
        if (valid_q[e]) begin
          ecc_q[e] <= ecc_next[e];
        end
      end
      if (retire) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      slot_q[tail_q] <= make_slot(chk_job, chk_step, chk_a_end, chk_b_end, chk_r_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Loads
  logic [NumSpms-1:0] load_ptr_advance;

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      automatic slot_idx_t e = load_ptr[s];
      automatic logic has_job = valid_q[e] && ((s == 0) ? !load_a_done_q[e] : !load_b_done_q[e]);
      load_needed[s] = has_job && (status_q[e] == StOk) && !slot_q[e].chunk &&
          ((s == 0) || is_two_operand(slot_q[e].opcode));
      load_twist[s] = slot_q[e].opcode == OpPolyNegacyclic;
      // A job that needs no load here passes straight on, a chunk step once it has run
      load_ptr_advance[s] = has_job && !load_needed[s] && load_idle[s] &&
          (!slot_q[e].chunk || chunk_done_q[e]);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      load_fail[s] = load_done_i[s] && (load_status_i[s] != StOk);
      load_fail_status[s] = load_status_i[s];
    end
  end

  for (genvar s = 0; s < NumSpms; s++) begin : g_load
    assign load_job_ok[s] = status_q[load_ptr[s]] == StOk;

    mk_seq_load u_load (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ptr_o         (load_ptr[s]),
        .start_i       (load_idle[s] && load_ready_to_start[s]),
        .skip_i        (load_ptr_advance[s]),
        .job_ok_i      (load_job_ok[s]),
        .idle_o        (load_idle[s]),
        .run_o         (load_run[s]),
        .done_o        (load_done_set[s]),
        .step_o        (load_step[s]),
        .load_valid_o  (load_ord_valid[s]),
        .load_ready_i  (load_ready_i[s]),
        .load_abort_o  (load_ord_abort[s]),
        .load_done_i   (load_done_i[s]),
        .load_fail_i   (load_fail[s]),
        .pass_sent_o   (load_pass_sent[s]),
        .pass_pending_i(load_pass_pending[s]),
        .pass_taken_i  (load_pass_taken[s]),
        .pass_done_i   (pass_done_i[s])
    );
  end

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      automatic slot_t job = slot_q[load_ptr[s]];
      // verilator lint_on UNUSEDSIGNAL
      load_cmd_o[s].addr = (s == 0) ? job.a_addr : job.b_addr;
      load_cmd_o[s].len = (s == 0) ? job.a_len : job.b_len;
      load_cmd_o[s].is_int = job.opcode == OpIntMul;
      load_cmd_o[s].digit_bits = job.digit_bits;
      load_cmd_o[s].log_n = job.log_n;
      load_cmd_o[s].twist = job.opcode == OpPolyNegacyclic;
      load_plan_o[s] = '0;
      if (chunk_active) begin
        load_cmd_o[s]  = chunk_load_cmd;
        load_plan_o[s] = chunk_load_plan;
      end
      load_valid_o[s] = load_ord_valid[s] || chunk_load_valid[s];
      load_abort_o[s] = load_ord_abort[s] || chunk_load_abort[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Forward and inverse phases
  // Copies of the opcode and size at the load and compute pointers
  typedef struct packed {
    opcode_e     opcode;
    log_n_t      log_n;
    pass_large_t large_job;
  } pass_job_t;

  pass_job_t [PassJobCopies-1:0] pass_job_q;

  logic comp_has_job, comp_ready, comp_skip, comp_start;
  logic comp_failed;
  logic comp_active, comp_finish, comp_flush;
  logic comp_issue;
  logic [NumSpms-1:0] comp_room;
  logic [NumSpms-1:0] comp_use;
  logic [StageIdxWidth-1:0] comp_stage;
  xform_e comp_xform;
  logic comp_operand_b;
  logic [NumSpms-1:0] comp_abort;
  logic comp_spm1_release;
  dp_route_e comp_route;
  dp_route_e dp_route_q;

  assign comp_has_job = valid_q[compute_ptr_q] && !compute_done_q[compute_ptr_q] &&
      load_a_done_q[compute_ptr_q] && load_b_done_q[compute_ptr_q];
  assign comp_skip = comp_has_job &&
      ((status_q[compute_ptr_q] != StOk) || slot_q[compute_ptr_q].chunk);
  assign comp_ready = comp_has_job && (status_q[compute_ptr_q] == StOk) &&
      !slot_q[compute_ptr_q].chunk;
  assign comp_failed = status_q[compute_ptr_q] != StOk;

  mk_seq_xform #(
      .NumDatapaths(NumDatapaths)
  ) u_xform (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (comp_start && !comp_active),
      .failed_i      (comp_failed),
      .opcode_i      (pass_job_q[ComputeCopy].opcode),
      .log_n_i       (pass_job_q[ComputeCopy].log_n),
      .route_i       (dp_route_q),
      .room_i        (comp_room),
      .pass_done_i   (pass_done_i),
      .issue_o       (comp_issue),
      .use_o         (comp_use),
      .stage_o       (comp_stage),
      .xform_o       (comp_xform),
      .operand_b_o   (comp_operand_b),
      .route_o       (comp_route),
      .abort_o       (comp_abort),
      .active_o      (comp_active),
      .finish_o      (comp_finish),
      .flush_o       (comp_flush),
      .spm1_release_o(comp_spm1_release)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compute_ptr_q <= '0;
    end else if (comp_finish || (!comp_active && comp_skip)) begin
      compute_ptr_q <= compute_ptr_q + 1'b1;
    end
  end

  // Jobs at the load and compute pointers
  // The pass commands take the opcode and size from registered copies, so
  // no pointer mux sits in front of the address generators' decode. Each
  // copy follows its pointer and takes a job written into its slot.
  pass_job_t new_pass_job;
  slot_idx_t [PassJobCopies-1:0] pass_ptr;
  logic [PassJobCopies-1:0] pass_step;

  assign new_pass_job.opcode = opcode_e'(chk_job.desc.opcode);
  assign new_pass_job.log_n = log_n_t'(chk_job.desc.log_n);
  assign new_pass_job.large_job = large_of(chk_step);
  assign pass_ptr = {compute_ptr_q, load_ptr[1], load_ptr[0]};
  assign pass_step = {comp_finish || (!comp_active && comp_skip), load_step[1], load_step[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_job_q <= '0;
    end else begin
      for (int p = 0; p < PassJobCopies; p++) begin
        automatic slot_idx_t here = pass_ptr[p];
        automatic slot_idx_t ahead = pass_ptr[p] + 1'b1;
        automatic
        pass_job_t
        stay = '{
            opcode: slot_q[here].opcode,
            log_n: slot_q[here].log_n,
            large_job: slot_q[here].large_job
        };
        automatic
        pass_job_t
        move = '{
            opcode: slot_q[ahead].opcode,
            log_n: slot_q[ahead].log_n,
            large_job: slot_q[ahead].large_job
        };
        if (alloc && tail_q == here) begin
          stay = new_pass_job;
        end
        if (alloc && tail_q == ahead) begin
          move = new_pass_job;
        end
        pass_job_q[p] <= pass_step[p] ? move : stay;
      end
    end
  end

  // One datapath: a twisted load sends its words through datapath 0, so it
  // neither starts nor runs beside a compute pass or the other twisted load
  logic [NumSpms-1:0] dp_load_busy;
  logic dp_quiet;
  logic [NumSpms-1:0] twist_issue;

  for (genvar s = 0; s < NumSpms; s++) begin : g_dp_load
    assign dp_load_busy[s] = Solo && !load_idle[s] && load_twist[s];
    assign twist_issue[s]  = dp_load_busy[s] && load_pass_taken[s];
  end

  assign comp_start = comp_ready && (dp_load_busy == '0);
  assign dp_quiet = !comp_active && !comp_start;
  assign load_a_can_start = load_needed[0] && load_idle[0] && !spm0_busy_q &&
      !hazard_a_q[load_ptr[0]];
  assign dp_free_a = !Solo || !load_twist[0] || (dp_quiet && !dp_load_busy[1]);
  assign dp_free_b = !Solo || !load_twist[1] ||
      (dp_quiet && !dp_load_busy[0] && !(load_a_can_start && load_twist[0]));

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      automatic slot_idx_t e = load_ptr[s];
      load_ready_to_start[s] = load_needed[s] && ((s == 0) ? !spm0_busy_q : !spm1_busy_q) &&
          ((s == 0) ? !hazard_a_q[e] : !hazard_b_q[e]) && ((s == 0) ? dp_free_a : dp_free_b);
    end
  end

  // Datapath 0 follows the last pass that was given to it
  // A chunk step turns it for each chunk load and leaves it on scratchpad 0,
  // where ordinary jobs of the two-datapath build keep it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_route_q <= RouteSpm0;
    end else if (chunk_route_turn) begin
      dp_route_q <= chunk_route_spm ? RouteSpm1 : RouteSpm0;
    end else if (chunk_done) begin
      dp_route_q <= RouteSpm0;
    end else if (Solo && comp_issue) begin
      dp_route_q <= comp_route;
    end else if (Solo && twist_issue[0]) begin
      dp_route_q <= RouteSpm0;
    end else if (Solo && twist_issue[1]) begin
      dp_route_q <= RouteSpm1;
    end
  end

  assign dp_route_o = dp_route_q;

  always_comb begin
    compute_done_set = '0;
    if ((!comp_active && comp_skip) || comp_finish) begin
      compute_done_set[compute_ptr_q] = 1'b1;
    end
  end

  assign tw_flush_o = comp_flush || chunk_tw_flush;

  // ---------------------------------------------------------------------------
  // Store
  // verilator lint_off UNUSEDSIGNAL
  slot_t store_job;
  // verilator lint_on UNUSEDSIGNAL
  slot_idx_t store_ptr;
  logic store_active;
  logic store_pass_open, store_pass_pending, store_pass_taken;
  logic store_pass_abort;
  logic ord_store_valid, ord_store_abort, ord_crr_start;
  store_cmd_t ord_store_cmd;
  digit_bits_t ord_crr_digit_bits;
  log_n_t ord_crr_log_n;
  logic [ResultLenWidth-1:0] ord_crr_out_bytes;

  assign store_job = slot_q[store_ptr];

  mk_seq_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ptr_o           (store_ptr),
      .job_valid_i     (valid_q[store_ptr]),
      .job_computed_i  (compute_done_q[store_ptr]),
      .job_stored_i    (store_done_q[store_ptr]),
      .job_status_i    (status_q[store_ptr]),
      .job_loaded_a_i  (slot_loaded_a[store_ptr]),
      .job_chunk_i     (store_job.chunk),
      .job_opcode_i    (store_job.opcode),
      .job_log_n_i     (store_job.log_n),
      .job_digit_bits_i(store_job.digit_bits),
      .job_r_addr_i    (store_job.r_addr),
      .job_r_len_i     (store_job.r_len),
      .done_set_o      (store_done_set),
      .writes_open_o   (writes_open),
      .active_o        (store_active),
      .pass_open_o     (store_pass_open),
      .pass_pending_i  (store_pass_pending),
      .pass_taken_i    (store_pass_taken),
      .pass_done_i     (pass_done_i[0]),
      .pass_abort_o    (store_pass_abort),
      .spm0_release_o  (spm0_release),
      .store_valid_o   (ord_store_valid),
      .store_ready_i   (store_ready_i),
      .store_cmd_o     (ord_store_cmd),
      .store_abort_o   (ord_store_abort),
      .store_done_i    (store_done_i),
      .crr_start_o     (ord_crr_start),
      .crr_digit_bits_o(ord_crr_digit_bits),
      .crr_log_n_o     (ord_crr_log_n),
      .crr_out_bytes_o (ord_crr_out_bytes),
      .crr_done_i      (crr_done_i),
      .spm_st_issue_i  (spm_st_issue_i),
      .spm_st_valid_i  (spm_st_valid_i),
      .crr_in_ready_i  (crr_in_ready_i),
      .dma_pts_ready_i (dma_pts_ready_i),
      .crr_in_issue_o  (crr_in_issue_o),
      .crr_in_valid_o  (crr_in_valid_o),
      .dma_pts_issue_o (dma_pts_issue_o),
      .dma_pts_valid_o (dma_pts_valid_o),
      .st_ready_o      (st_ready_o),
      .chunk_active_i  (chunk_active),
      .chunk_int_i     (chunk_st_int),
      .reads_idle_o    (st_reads_idle)
  );

  // Store and carry resolution of the chunk engine, whose outputs are flops
  // and which runs alone, so a registered select is all they add
  assign store_valid_o = ord_store_valid || chunk_store_valid;
  assign store_cmd_o = chunk_active ? chunk_store_cmd : ord_store_cmd;
  assign store_runs_o = chunk_active ? chunk_store_runs : '0;
  assign store_abort_o = ord_store_abort || chunk_store_abort;
  assign crr_start_o = ord_crr_start || chunk_crr_start;
  assign crr_chain_o = chunk_crr_chain;
  assign crr_more_o = chunk_crr_more;
  assign crr_digit_bits_o = chunk_active ? chunk_crr_digit_bits : ord_crr_digit_bits;
  assign crr_log_n_o = chunk_active ? chunk_crr_log_n : ord_crr_log_n;
  assign crr_out_bytes_o = chunk_active ? chunk_crr_out_bytes : ord_crr_out_bytes;
  assign st_spm_o = chunk_st_spm;

  // ---------------------------------------------------------------------------
  // Chunk steps, each run alone once it is the oldest item
  // verilator lint_off UNUSEDSIGNAL
  slot_t head_job;
  // verilator lint_on UNUSEDSIGNAL

  assign head_job = slot_q[head_q];
  assign chunk_waiting = valid_q[head_q] && head_job.chunk && !chunk_done_q[head_q] &&
      !chunk_active;
  // The start takes the registered status, because it loads the whole step
  // into the engine. A step that fails in that cycle drains at once.
  assign chunk_start = chunk_waiting && (status_q[head_q] == StOk);
  assign chunk_skip = chunk_waiting && (status_q[head_q] != StOk);

  always_comb begin
    chunk_done_set = '0;
    if (chunk_done || chunk_skip) begin
      chunk_done_set[head_q] = 1'b1;
    end
  end

  mk_seq_chunk #(
      .MaxLogN(MaxLogN)
  ) u_chunk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (chunk_start),
      .kind_i          (head_job.kind),
      .negacyclic_i    (head_job.negacyclic),
      .big_log_n_i     (head_job.big_log_n),
      .is_int_i        (head_job.opcode == OpIntMul),
      .digit_bits_i    (head_job.digit_bits),
      .src_addr_i      (head_job.a_addr),
      .src_len_i       (head_job.a_len),
      .dst_addr_i      (head_job.r_addr),
      .out_bytes_i     (head_job.r_len),
      .ok_i            (slot_ok_next[head_q]),
      .failed_i        (status_q[head_q] != StOk),
      .active_o        (chunk_active),
      .done_o          (chunk_done),
      .load_valid_o    (chunk_load_valid),
      .load_ready_i    (load_ready_i),
      .load_cmd_o      (chunk_load_cmd),
      .load_plan_o     (chunk_load_plan),
      .load_abort_o    (chunk_load_abort),
      .load_done_i     (load_done_i),
      .pass_offer_o    (chunk_pass_offer),
      .pass_cmd_o      (chunk_pass_cmd),
      .pass_grant_i    (chunk_pass_grant),
      .pass_taken_i    (chunk_pass_taken),
      .pass_abort_o    (chunk_pass_abort),
      .pass_done_i     (pass_done_i),
      .store_valid_o   (chunk_store_valid),
      .store_ready_i   (store_ready_i),
      .store_cmd_o     (chunk_store_cmd),
      .store_runs_o    (chunk_store_runs),
      .store_abort_o   (chunk_store_abort),
      .store_done_i    (store_done_i),
      .crr_start_o     (chunk_crr_start),
      .crr_chain_o     (chunk_crr_chain),
      .crr_more_o      (chunk_crr_more),
      .crr_last_o      (chunk_crr_last),
      .crr_digit_bits_o(chunk_crr_digit_bits),
      .crr_log_n_o     (chunk_crr_log_n),
      .crr_out_bytes_o (chunk_crr_out_bytes),
      .crr_done_i      (crr_done_i),
      .reads_idle_i    (st_reads_idle),
      .st_spm_o        (chunk_st_spm),
      .st_int_o        (chunk_st_int),
      .route_turn_o    (chunk_route_turn),
      .route_spm_o     (chunk_route_spm),
      .tw_flush_o      (chunk_tw_flush)
  );


  // ---------------------------------------------------------------------------
  // Scratchpad ownership: 0 from the A load to the store's last read, 1 from the
  // B load to the end of the forward phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spm0_busy_q <= 1'b0;
      spm1_busy_q <= 1'b0;
    end else begin
      if (load_idle[0] && load_ready_to_start[0]) begin
        spm0_busy_q <= 1'b1;
      end else if (spm0_release) begin
        spm0_busy_q <= 1'b0;
      end
      if (load_idle[1] && load_ready_to_start[1]) begin
        spm1_busy_q <= 1'b1;
      end else if (spm1_release) begin
        spm1_busy_q <= 1'b0;
      end
    end
  end

  assign spm1_release = comp_spm1_release ||
      (!comp_active && comp_skip && slot_loaded_b[compute_ptr_q]);

  // Which jobs took a scratchpad

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_loaded_a <= '0;
      slot_loaded_b <= '0;
    end else begin
      if (alloc) begin
        slot_loaded_a[tail_q] <= 1'b0;
        slot_loaded_b[tail_q] <= 1'b0;
      end
      if (load_idle[0] && load_ready_to_start[0]) begin
        slot_loaded_a[load_ptr[0]] <= 1'b1;
      end
      if (load_idle[1] && load_ready_to_start[1]) begin
        slot_loaded_b[load_ptr[1]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass commands: loads, stages and the store share the address generators
  // An offer is made only while its job's status is good now and after this
  // edge, so a pass is never taken after its job has failed or been aborted.
  logic [NumSpms-1:0] load_pass_open;
  logic [NumSpms-1:0] load_offer;
  logic store_offer;
  logic [NumSpms-1:0] stage_room;
  logic [NumSpms-1:0] stage_taken;
  opcode_e [NumSpms-1:0] load_opcode;
  log_n_t [NumSpms-1:0] load_log_n;
  pass_large_t [NumSpms-1:0] load_large;

  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      slot_ok_next[e] = (status_q[e] == StOk) && !abort_hit[e] && !status_err_set[e];
    end
  end

  for (genvar s = 0; s < NumSpms; s++) begin : g_load_pass
    assign load_pass_open[s] = load_run[s] && !load_pass_sent[s] && !load_pass_pending[s];
    assign load_offer[s] = load_pass_open[s] && slot_ok_next[load_ptr[s]];
    assign load_opcode[s] = pass_job_q[s].opcode;
    assign load_log_n[s] = pass_job_q[s].log_n;
    assign load_large[s] = pass_job_q[s].large_job;
  end

  assign store_offer = store_pass_open && slot_ok_next[store_ptr];
  assign comp_room   = stage_room & {NumSpms{slot_ok_next[compute_ptr_q]}};

  mk_seq_pass #(
      .NumDatapaths(NumDatapaths)
  ) u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_offer_i     (load_offer),
      .load_opcode_i    (load_opcode),
      .load_log_n_i     (load_log_n),
      .load_large_i     (load_large),
      .load_pending_o   (load_pass_pending),
      .load_taken_o     (load_pass_taken),
      .stage_room_o     (stage_room),
      .stage_issue_i    (comp_issue),
      .stage_use_i      (comp_use),
      .stage_opcode_i   (pass_job_q[ComputeCopy].opcode),
      .stage_log_n_i    (pass_job_q[ComputeCopy].log_n),
      .stage_large_i    (pass_job_q[ComputeCopy].large_job),
      .stage_i          (comp_stage),
      .stage_xform_i    (comp_xform),
      .stage_operand_b_i(comp_operand_b),
      .stage_taken_o    (stage_taken),
      .store_offer_i    (store_offer),
      .store_opcode_i   (store_job.opcode),
      .store_log_n_i    (store_job.log_n),
      .store_large_i    (store_job.large_job),
      .store_pending_o  (store_pass_pending),
      .store_taken_o    (store_pass_taken),
      .chunk_offer_i    (chunk_pass_offer),
      .chunk_cmd_i      (chunk_pass_cmd),
      .chunk_grant_o    (chunk_pass_grant),
      .chunk_taken_o    (chunk_pass_taken),
      .pass_valid_o     (pass_valid_o),
      .pass_ready_i     (pass_ready_i),
      .pass_cmd_o       (pass_cmd_o)
  );

  // Aborts of taken passes
  always_comb begin
    pass_abort_o = comp_abort | chunk_pass_abort;
    for (int s = 0; s < NumSpms; s++) begin
      if (!load_idle[s] && load_pass_sent[s] && load_ord_abort[s]) begin
        pass_abort_o[s] = 1'b1;
      end
    end
    if (store_pass_abort) begin
      pass_abort_o[0] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors found during a phase
  always_comb begin
    status_err_set = '0;
    status_err_value = '{default: StOk};
    ecc_add = '0;
    for (int s = 0; s < NumSpms; s++) begin
      if (load_fail[s] && !load_idle[s]) begin
        status_err_set[load_ptr[s]]   = 1'b1;
        status_err_value[load_ptr[s]] = load_fail_status[s];
      end
    end
    // Scratchpad reads belong to the computing job, else to the storing job
    if (comp_active) begin
      if (|ecc_fatal_i) begin
        status_err_set[compute_ptr_q]   = 1'b1;
        status_err_value[compute_ptr_q] = StEccError;
      end
      ecc_add[compute_ptr_q] = EccLowWidth'(ecc_corrected_i[0]) + EccLowWidth'(ecc_corrected_i[1]);
    end else if (store_active) begin
      if (ecc_fatal_i[0]) begin
        status_err_set[store_ptr]   = 1'b1;
        status_err_value[store_ptr] = StEccError;
      end
      ecc_add[store_ptr] = EccLowWidth'(ecc_corrected_i[0]);
    end else if (chunk_active) begin
      // A chunk step reads only the scratchpad it stores from
      if (|ecc_fatal_i) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = StEccError;
      end
      ecc_add[head_q] = EccLowWidth'(ecc_corrected_i[0]) + EccLowWidth'(ecc_corrected_i[1]);
    end
    if (chunk_active) begin
      for (int s = 0; s < NumSpms; s++) begin
        if (load_fail[s]) begin
          status_err_set[head_q]   = 1'b1;
          status_err_value[head_q] = load_fail_status[s];
        end
      end
      if (store_done_i && (store_status_i != StOk)) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = store_status_i;
      end
      if (crr_done_i && crr_overflow_i && chunk_crr_last) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = StEccError;
      end
    end
    if (store_active && store_done_i && (store_status_i != StOk)) begin
      status_err_set[store_ptr]   = 1'b1;
      status_err_value[store_ptr] = store_status_i;
    end
    // A carry past the result length means a corrupted transform
    if (store_active && crr_done_i && crr_overflow_i) begin
      status_err_set[store_ptr]   = 1'b1;
      status_err_value[store_ptr] = StEccError;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion in table order
  assign done_valid_o = valid_q[head_q] && store_done_q[head_q];
  assign retire = done_valid_o && done_ready_i;
  assign done_o.queue = slot_q[head_q].queue;
  assign done_o.sq_index = slot_q[head_q].sq_index;
  assign done_o.tag = slot_q[head_q].tag;
  assign done_o.irq = slot_q[head_q].irq;
  assign done_o.status = status_q[head_q];
  assign done_o.ecc_count = ecc_q[head_q];

  // ---------------------------------------------------------------------------
  // Assertions
  logic [SlotCountWidth-1:0] used_count;
  assign used_count = SlotCountWidth'($countones(valid_q));

  `MK_ASSERT(TableNeverOverflows, alloc |-> !valid_q[tail_q], clk_i, rst_ni)
  `MK_ASSERT(UsedCountInRange, 32'(used_count) <= JobSlots, clk_i, rst_ni)
  // A waiting completion holds, except that an abort of its queue may turn its
  // status to ABORTED before the queues take it
`ifdef MK_ASSERT_ON
  localparam int unsigned DoneFieldsWidth = $bits(job_done_t) - $bits(status_e);

  logic [DoneFieldsWidth-1:0] done_fields;

  assign done_fields = {done_o.queue, done_o.sq_index, done_o.tag, done_o.irq, done_o.ecc_count};
`endif
  `MK_ASSERT(DoneHeld, done_valid_o && !done_ready_i |=> done_valid_o, clk_i, rst_ni)
  `MK_ASSERT(DoneStable, done_valid_o && !done_ready_i |=> $stable(done_fields), clk_i, rst_ni)
  `MK_ASSERT(DoneStatusKept, done_valid_o && !done_ready_i |=> $stable(done_o.status)
                             || done_o.status == StAborted, clk_i, rst_ni)
  `MK_ASSERT(RetireInOrder, retire |-> store_done_q[head_q], clk_i, rst_ni)
  `MK_ASSERT(LoadPassAloneA,
             !(load_pass_open[0] && (store_pass_open || (comp_issue && comp_use[0]))), clk_i,
             rst_ni)
  `MK_ASSERT(LoadPassAloneB, !(load_pass_open[1] && comp_issue && comp_use[1]), clk_i, rst_ni)
  for (genvar p = 0; p < PassJobCopies; p++) begin : g_pass_job_check
    `MK_ASSERT(PassJobKept,
               valid_q[pass_ptr[p]] |-> pass_job_q[p].opcode == slot_q[pass_ptr[p]].opcode
               && pass_job_q[p].log_n == slot_q[pass_ptr[p]].log_n,
               clk_i, rst_ni)
  end
  `MK_ASSERT(StorePassAlone, !(store_pass_open && comp_issue && comp_use[0]), clk_i, rst_ni)
  `MK_ASSERT(StageTakenWhileGood,
             (stage_taken != '0) |-> comp_active && status_q[compute_ptr_q] == StOk, clk_i, rst_ni)
  for (genvar s = 0; s < NumSpms; s++) begin : g_load_taken_check
    `MK_ASSERT(LoadTakenWhileGood,
               load_pass_taken[s] |-> load_run[s] && status_q[load_ptr[s]] == StOk, clk_i, rst_ni)
  end
  `MK_ASSERT(LoadAndStagePassApart, !(load_valid_o[1] && comp_issue && comp_use[1]), clk_i, rst_ni)
  `MK_ASSERT(DatapathOneUser, !(comp_issue && (twist_issue != '0)) && (twist_issue != '1), clk_i,
             rst_ni)
  `MK_ASSERT(DatapathFreeForTwist, (dp_load_busy != '0) |-> !comp_active && dp_load_busy != '1,
             clk_i, rst_ni)
  `MK_ASSERT(OneComputeUser, comp_active |-> valid_q[compute_ptr_q], clk_i, rst_ni)

endmodule
