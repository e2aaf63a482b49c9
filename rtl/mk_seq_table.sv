// Job table of the sequencer. Jobs are written at the tail as they leave the
// checks and retire from the head once stored. Each slot keeps the job, its
// status as set by the errors that the phases report, its phase records and
// its saturating ECC count. The table also forms the read-after-write hazard
// flags and the registered pass fields of the jobs at the phase pointers.

`include "mk_assert.svh"

module mk_seq_table
  import mk_pkg::*;
  import mk_seq_pkg::*;
#(
    parameter int unsigned MaxLogN = 16,
    localparam int unsigned NumSpms = 2,
    localparam int unsigned PassJobCopies = NumSpms + 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Jobs from the checks
    input  logic                                                 alloc_i,
    input  job_t                                                 job_i,
    input  step_t                                                step_i,
    input  status_e                                              status_i,
    input  logic      [     EndWidth-1:0]                        a_end_i,
    input  logic      [     EndWidth-1:0]                        b_end_i,
    input  logic      [     EndWidth-1:0]                        r_end_i,
    input  logic      [    NumQueues-1:0]                        abort_i,
    // Records of the phases
    input  logic      [      NumSpms-1:0]                        load_done_set_i,
    input  slot_idx_t [      NumSpms-1:0]                        load_ptr_i,
    input  logic                                                 compute_step_i,
    input  logic      [     JobSlots-1:0]                        store_done_set_i,
    input  logic                                                 chunk_finish_i,
    input  logic      [     JobSlots-1:0]                        writes_open_i,
    input  logic      [      NumSpms-1:0]                        load_start_i,
    input  logic      [      NumSpms-1:0]                        load_idle_i,
    // Errors of the phases
    input  logic      [      NumSpms-1:0]                        load_fail_i,
    input  status_e   [      NumSpms-1:0]                        load_fail_status_i,
    input  slot_idx_t                                            compute_ptr_i,
    input  logic                                                 comp_active_i,
    input  slot_idx_t                                            store_ptr_i,
    input  logic                                                 store_active_i,
    input  logic                                                 chunk_active_i,
    input  logic                                                 chunk_crr_last_i,
    input  logic      [      NumSpms-1:0]                        ecc_fatal_i,
    input  logic      [      NumSpms-1:0][EccWordCountWidth-1:0] ecc_corrected_i,
    input  logic                                                 store_done_i,
    input  status_e                                              store_status_i,
    input  logic                                                 crr_done_i,
    input  logic                                                 crr_overflow_i,
    // Copies of the job at each load pointer and at the compute pointer
    input  slot_idx_t [PassJobCopies-1:0]                        pass_ptr_i,
    input  logic      [PassJobCopies-1:0]                        pass_step_i,
    // Table contents
    output slot_t     [     JobSlots-1:0]                        slot_o,
    output status_e   [     JobSlots-1:0]                        status_o,
    output logic      [     JobSlots-1:0]                        valid_o,
    output logic      [     JobSlots-1:0]                        load_a_done_o,
    output logic      [     JobSlots-1:0]                        load_b_done_o,
    output logic      [     JobSlots-1:0]                        compute_done_o,
    output logic      [     JobSlots-1:0]                        store_done_o,
    output logic      [     JobSlots-1:0]                        chunk_done_o,
    output slot_idx_t                                            head_o,
    output logic      [     JobSlots-1:0]                        ok_next_o,
    output logic      [     JobSlots-1:0]                        loaded_a_o,
    output logic      [     JobSlots-1:0]                        loaded_b_o,
    output pass_job_t [PassJobCopies-1:0]                        pass_job_o,
    output logic      [     JobSlots-1:0]                        hazard_a_o,
    output logic      [     JobSlots-1:0]                        hazard_b_o,
    // Completions in table order
    output logic                                                 done_valid_o,
    input  logic                                                 done_ready_i,
    output job_done_t                                            done_o
);

  localparam int unsigned SlotCountWidth = JobIdxWidth + 1;
  localparam int unsigned EccJobWidth = EccCountWidth;
  localparam int unsigned EccHighWidth = EccJobWidth - EccLowWidth;
  localparam int unsigned PointBytesLog2 = 3;

  slot_t   [JobSlots-1:0] slot_q;
  status_e [JobSlots-1:0] status_q;
  logic    [JobSlots-1:0] valid_q;
  logic [JobSlots-1:0] load_a_done_q, load_b_done_q, compute_done_q, store_done_q;
  logic [JobSlots-1:0][EccJobWidth-1:0] ecc_q;
  logic [JobSlots-1:0] chunk_done_q;

  slot_idx_t head_q, tail_q;

  logic alloc;
  logic retire;
  logic chk_chunk;
  logic [JobSlots-1:0] abort_hit;
  logic [JobSlots-1:0] compute_done_set, chunk_done_set;
  logic [JobSlots-1:0] status_err_set;
  status_e [JobSlots-1:0] status_err_value;
  logic [JobSlots-1:0][EccLowWidth-1:0] ecc_add;
  logic [JobSlots-1:0] loaded_a_q, loaded_b_q;
  pass_job_t [PassJobCopies-1:0] pass_job_q;
  pass_job_t new_pass_job;

  assign alloc = alloc_i;

  // Chunk steps were checked as the large job, where their sizes are legal
  assign chk_chunk = step_i.internal && (step_i.kind != StepJob);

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
    slot.large_job = large_of(step, log_n_t'(MaxLogN));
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

  // Range overlaps of every pair of slots
  // The compares take a cycle of their own, so a pair's flag follows the
  // slots' contents one cycle late. A slot is written only when its job is the
  // youngest, so only the new job's own flags can be stale. In the cycle after
  // its write they are taken as overlapping, so a job with no older writes
  // pending still loads as early as before.
  logic [JobSlots-1:0][JobSlots-1:0] overlap_a_q, overlap_b_q;
  logic alloc_q;
  slot_idx_t alloc_slot_q;
  logic [JobSlots-1:0] overlap_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_a_q <= '1;
      overlap_b_q <= '1;
    end else begin
      for (int e = 0; e < JobSlots; e++) begin
        for (int k = 0; k < JobSlots; k++) begin
          overlap_a_q[e][k] <= overlaps(
              slot_q[e].a_addr,
              slot_q[e].a_end,
              ResultLenWidth'(slot_q[e].a_len),
              slot_q[k].r_addr,
              slot_q[k].r_end,
              slot_q[k].r_len
          );
          overlap_b_q[e][k] <= overlaps(
              slot_q[e].b_addr,
              slot_q[e].b_end,
              ResultLenWidth'(slot_q[e].b_len),
              slot_q[k].r_addr,
              slot_q[k].r_end,
              slot_q[k].r_len
          );
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_slot_q <= '0;
    end else begin
      alloc_q <= alloc;
      alloc_slot_q <= tail_q;
    end
  end

  assign overlap_stale = alloc_q ? (JobSlots'(1) << alloc_slot_q) : '0;

  // Memory ordering: operand reads wait for older jobs' result writes
  logic [JobSlots-1:0] hazard_a_q, hazard_b_q;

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
          if (valid_q[k] && !store_done_q[k] && (writes_open_i[k] || (status_q[k] == StOk)) && (age(
                  slot_idx_t'(k), head_q
              ) < age(
                  slot_idx_t'(e), head_q
              ))) begin
            if (overlap_a_q[e][k] || overlap_stale[e]) begin
              hazard_a_q[e] <= 1'b1;
            end
            if (overlap_b_q[e][k] || overlap_stale[e]) begin
              hazard_b_q[e] <= 1'b1;
            end
          end
        end
      end
      // The flags of a slot being filled were formed from its last job, so
      // the new job's loads wait a cycle for flags of its own
      if (alloc) begin
        hazard_a_q[tail_q] <= 1'b1;
        hazard_b_q[tail_q] <= 1'b1;
      end
    end
  end

  // A job whose queue is being aborted completes as ABORTED unless it has a status
  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      abort_hit[e] = valid_q[e] && abort_i[slot_q[e].queue] && (status_q[e] == StOk);
    end
  end

  // Phases that finished with the job at their pointer
  always_comb begin
    compute_done_set = '0;
    if (compute_step_i) begin
      compute_done_set[compute_ptr_i] = 1'b1;
    end
  end

  always_comb begin
    chunk_done_set = '0;
    if (chunk_finish_i) begin
      chunk_done_set[head_q] = 1'b1;
    end
  end

  // Saturating ECC count per job
  // Each job's share of the corrected counts is registered before it is
  // added, so a count lands a cycle after its read, long before the job's
  // record. The upper part's increment comes from the register alone and is
  // picked by the carry of the low add, so no carry runs through all 32 bits.
  typedef logic [EccLowWidth:0] ecc_low_sum_t;

  logic [JobSlots-1:0][EccLowWidth-1:0] ecc_add_q;
  logic [JobSlots-1:0][EccJobWidth-1:0] ecc_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_add_q <= '0;
    end else begin
      ecc_add_q <= ecc_add;
    end
  end

  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      automatic ecc_low_sum_t low_sum;
      automatic logic [EccHighWidth-1:0] high;
      low_sum = ecc_low_sum_t'(ecc_q[e][EccLowWidth-1:0]) + ecc_low_sum_t'(ecc_add_q[e]);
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

  // Next state of the fields that a record carries
  logic      [JobSlots-1:0]                  valid_d;
  status_e   [JobSlots-1:0]                  status_d;
  logic      [JobSlots-1:0]                  store_done_d;
  logic      [JobSlots-1:0][EccJobWidth-1:0] ecc_d;
  slot_idx_t                                 head_d;

  always_comb begin
    valid_d = valid_q;
    status_d = status_q;
    store_done_d = store_done_q;
    ecc_d = ecc_q;
    head_d = head_q;
    if (alloc) begin
      valid_d[tail_q] = 1'b1;
      status_d[tail_q] = chk_chunk ? StOk : status_i;
      store_done_d[tail_q] = 1'b0;
      ecc_d[tail_q] = '0;
    end
    for (int e = 0; e < JobSlots; e++) begin
      if (abort_hit[e]) begin
        status_d[e] = StAborted;
      end else if (status_err_set[e] && (status_q[e] == StOk)) begin
        status_d[e] = status_err_value[e];
      end
      if (store_done_set_i[e]) begin
        store_done_d[e] = 1'b1;
      end
      if (valid_q[e]) begin
        ecc_d[e] = ecc_next[e];
      end
    end
    if (retire) begin
      valid_d[head_q] = 1'b0;
      head_d = head_q + 1'b1;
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
      valid_q <= valid_d;
      status_q <= status_d;
      store_done_q <= store_done_d;
      ecc_q <= ecc_d;
      head_q <= head_d;
      if (alloc) begin
        load_a_done_q[tail_q] <= 1'b0;
        load_b_done_q[tail_q] <= 1'b0;
        compute_done_q[tail_q] <= 1'b0;
        chunk_done_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      for (int e = 0; e < JobSlots; e++) begin
        if (load_done_set_i[0] && (slot_idx_t'(e) == load_ptr_i[0])) begin
          load_a_done_q[e] <= 1'b1;
        end
        if (load_done_set_i[1] && (slot_idx_t'(e) == load_ptr_i[1])) begin
          load_b_done_q[e] <= 1'b1;
        end
        if (compute_done_set[e]) begin
          compute_done_q[e] <= 1'b1;
        end
        if (chunk_done_set[e]) begin
          chunk_done_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      slot_q[tail_q] <= make_slot(job_i, step_i, a_end_i, b_end_i, r_end_i);
    end
  end

  // Errors found during a phase
  always_comb begin
    status_err_set = '0;
    status_err_value = '{default: StOk};
    ecc_add = '0;
    for (int s = 0; s < NumSpms; s++) begin
      if (load_fail_i[s] && !load_idle_i[s]) begin
        status_err_set[load_ptr_i[s]]   = 1'b1;
        status_err_value[load_ptr_i[s]] = load_fail_status_i[s];
      end
    end
    // Scratchpad reads belong to the computing job, else to the storing job
    if (comp_active_i) begin
      if (|ecc_fatal_i) begin
        status_err_set[compute_ptr_i]   = 1'b1;
        status_err_value[compute_ptr_i] = StEccError;
      end
      ecc_add[compute_ptr_i] = EccLowWidth'(ecc_corrected_i[0]) + EccLowWidth'(ecc_corrected_i[1]);
    end else if (store_active_i) begin
      if (ecc_fatal_i[0]) begin
        status_err_set[store_ptr_i]   = 1'b1;
        status_err_value[store_ptr_i] = StEccError;
      end
      ecc_add[store_ptr_i] = EccLowWidth'(ecc_corrected_i[0]);
    end else if (chunk_active_i) begin
      // A chunk step reads only the scratchpad it stores from
      if (|ecc_fatal_i) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = StEccError;
      end
      ecc_add[head_q] = EccLowWidth'(ecc_corrected_i[0]) + EccLowWidth'(ecc_corrected_i[1]);
    end
    if (chunk_active_i) begin
      for (int s = 0; s < NumSpms; s++) begin
        if (load_fail_i[s]) begin
          status_err_set[head_q]   = 1'b1;
          status_err_value[head_q] = load_fail_status_i[s];
        end
      end
      if (store_done_i && (store_status_i != StOk)) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = store_status_i;
      end
      if (crr_done_i && crr_overflow_i && chunk_crr_last_i) begin
        status_err_set[head_q]   = 1'b1;
        status_err_value[head_q] = StEccError;
      end
    end
    if (store_active_i && store_done_i && (store_status_i != StOk)) begin
      status_err_set[store_ptr_i]   = 1'b1;
      status_err_value[store_ptr_i] = store_status_i;
    end
    // A carry past the result length means a corrupted transform
    if (store_active_i && crr_done_i && crr_overflow_i) begin
      status_err_set[store_ptr_i]   = 1'b1;
      status_err_value[store_ptr_i] = StEccError;
    end
  end

  // Jobs whose status stays good after this edge
  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      ok_next_o[e] = (status_q[e] == StOk) && !abort_hit[e] && !status_err_set[e];
    end
  end

  // Which jobs took a scratchpad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_a_q <= '0;
      loaded_b_q <= '0;
    end else begin
      if (alloc) begin
        loaded_a_q[tail_q] <= 1'b0;
        loaded_b_q[tail_q] <= 1'b0;
      end
      if (load_start_i[0]) begin
        loaded_a_q[load_ptr_i[0]] <= 1'b1;
      end
      if (load_start_i[1]) begin
        loaded_b_q[load_ptr_i[1]] <= 1'b1;
      end
    end
  end

  // Jobs at the load and compute pointers
  // The pass commands take the opcode and size from registered copies, so
  // no pointer mux sits in front of the address generators' decode. Each
  // copy follows its pointer and takes a job written into its slot.
  assign new_pass_job.opcode = opcode_e'(job_i.desc.opcode);
  assign new_pass_job.log_n = log_n_t'(job_i.desc.log_n);
  assign new_pass_job.large_job = large_of(step_i, log_n_t'(MaxLogN));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_job_q <= '0;
    end else begin
      for (int p = 0; p < PassJobCopies; p++) begin
        automatic slot_idx_t here = pass_ptr_i[p];
        automatic slot_idx_t ahead = pass_ptr_i[p] + 1'b1;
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
        pass_job_q[p] <= pass_step_i[p] ? move : stay;
      end
    end
  end

  // Completion in table order
  // The record leaves from registers that load the head's next state, so it
  // follows the head's status and ECC count with no added cycle, and a taken
  // record is followed by the next one in the next cycle.
  logic      done_valid_q;
  job_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= valid_d[head_d] && store_done_d[head_d];
      done_q.queue <= slot_q[head_d].queue;
      done_q.sq_index <= slot_q[head_d].sq_index;
      done_q.tag <= slot_q[head_d].tag;
      done_q.irq <= slot_q[head_d].irq;
      done_q.status <= status_d[head_d];
      done_q.ecc_count <= ecc_d[head_d];
    end
  end

  assign done_valid_o = done_valid_q;
  assign retire = done_valid_q && done_ready_i;
  assign done_o = done_q;

  // Table contents
  assign slot_o = slot_q;
  assign status_o = status_q;
  assign valid_o = valid_q;
  assign load_a_done_o = load_a_done_q;
  assign load_b_done_o = load_b_done_q;
  assign compute_done_o = compute_done_q;
  assign store_done_o = store_done_q;
  assign chunk_done_o = chunk_done_q;
  assign head_o = head_q;
  assign loaded_a_o = loaded_a_q;
  assign loaded_b_o = loaded_b_q;
  assign pass_job_o = pass_job_q;
  assign hazard_a_o = hazard_a_q;
  assign hazard_b_o = hazard_b_q;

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
  // The record registers match the head of the table in every cycle
  `MK_ASSERT(RecordAtHead, done_valid_q == (valid_q[head_q] && store_done_q[head_q]), clk_i, rst_ni)
  `MK_ASSERT(
      RecordFieldsAtHead,
      done_valid_q |-> done_q.queue == slot_q[head_q].queue && done_q.sq_index == slot_q[head_q].sq_index && done_q.tag == slot_q[head_q].tag && done_q.irq == slot_q[head_q].irq && done_q.status == status_q[head_q] && done_q.ecc_count == ecc_q[head_q],
      clk_i, rst_ni)

  // The registered overlaps match the slots, except for a slot written at the last edge
`ifdef MK_ASSERT_ON
  for (genvar e = 0; e < JobSlots; e++) begin : g_overlap_check
    for (genvar k = 0; k < JobSlots; k++) begin : g_pair
      logic fresh;

      assign fresh = valid_q[e] && valid_q[k] &&
          !(alloc_q && ((alloc_slot_q == slot_idx_t'(e)) || (alloc_slot_q == slot_idx_t'(k))));

      `MK_ASSERT(OverlapAKept,
                 fresh |-> overlap_a_q[e][k] == overlaps(
                     slot_q[e].a_addr,
                     slot_q[e].a_end,
                     ResultLenWidth'(slot_q[e].a_len),
                     slot_q[k].r_addr,
                     slot_q[k].r_end,
                     slot_q[k].r_len
                 ),
                 clk_i, rst_ni)
      `MK_ASSERT(OverlapBKept,
                 fresh |-> overlap_b_q[e][k] == overlaps(
                     slot_q[e].b_addr,
                     slot_q[e].b_end,
                     ResultLenWidth'(slot_q[e].b_len),
                     slot_q[k].r_addr,
                     slot_q[k].r_end,
                     slot_q[k].r_len
                 ),
                 clk_i, rst_ni)
    end
  end
`endif

endmodule
