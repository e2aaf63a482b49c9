// Proof harness of mk_fstep: one record per job in order, steps of large jobs, barrier and aborts

`include "mk_assert.svh"

// Every choice of the environment is an input that the harness makes legal
// by construction, and the harness sees the unit through its ports alone.
// Each accepted job gets a 2-bit number, which it carries as its SQ index
// and tag, so every step and every record names its job. At most JobSlots
// jobs are open, so two bits tell them apart. A job is built
// from a few free picks (opcode, size, one planted descriptor fault, queue
// and flags), and the harness keeps the picks of every open job to rebuild
// it, to compute its check status and to list the steps it must expand to.
module fv_mk_fstep
  import mk_pkg::*;
  import fv_fstep_pkg::*;
#(
    parameter int unsigned MaxLogN = 12,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned AxiAddrWidth = 48,
    // One holds an abort of a queue until none of its jobs is open, as the
    // queues do, and zero lets it fall in any cycle
    parameter bit HeldAbort = 1'b1,
    // One makes the sequencer offer its oldest record and the queues take a
    // record within FairWait cycles, for the progress checks
    parameter bit Fair = 1'b0,
    parameter int unsigned FairWait = 2,
    // One makes every job a good one of size up to MaxLogN + 2, and the
    // sequencer and the queues answer at once, leaving statuses, counts
    // and aborts free. Only the deep cover uses it, to reach whole large
    // jobs in few solver steps.
    parameter bit Directed = 1'b0,
    // Cycles with a job open and no handshake at any port, and cycles the
    // oldest job may wait for its record, in the fair environment
    parameter int unsigned StallBound = 12,
    parameter int unsigned WaitBound = 64,
    // Groups of checks that a proof can leave out: the records, the issued
    // items, the fields of each step, the aborts, the port rules (the record
    // handshake, the queue aborts passed on and the slot bound) and the
    // latency of jobs passed through
    parameter bit RecordChecks = 1'b1,
    parameter bit IssueChecks = 1'b1,
    parameter bit FieldChecks = 1'b1,
    parameter bit AbortChecks = 1'b1,
    parameter bit PortChecks = 1'b1,
    parameter bit LatencyChecks = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Jobs
    input  logic                    job_valid_i,
    input  logic    [          2:0] job_opcode_i,
    input  logic    [          1:0] job_size_i,
    input  logic    [          2:0] job_fault_i,
    input  logic    [          1:0] job_queue_i,
    input  logic                    job_irq_i,
    input  logic                    job_desc_error_i,
    input  logic                    job_fetch_aborted_i,
    input  logic    [          1:0] job_words_i,
    input  logic                    job_far_i,
    input  logic                    done_ready_i,
    input  logic    [NumQueues-1:0] abort_rise_i,
    input  logic    [NumQueues-1:0] abort_fall_i,
    // Sequencer records
    input  logic                    seq_offer_i,
    input  logic    [          3:0] seq_status_i,
    input  logic    [          1:0] seq_ecc_i,
    // Jobs completed
    output logic                    completed_o,
    output status_e                 completed_status_o
);

  localparam int unsigned IdWidth = JobIdxWidth;
  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned OpenWidth = IdWidth + 1;
  localparam int unsigned EccSumWidth = 6;
  localparam int unsigned SeqCountWidth = JobIdxWidth + 1;
  localparam int unsigned StallWidth = $clog2(StallBound + 2);
  localparam int unsigned WaitWidth = $clog2(WaitBound + 2);
  localparam int unsigned FairWidth = $clog2(FairWait + 2);

  typedef logic [OpenWidth-1:0] open_t;
  typedef logic [EccSumWidth-1:0] ecc_sum_t;
  typedef logic [SeqCountWidth-1:0] seq_count_t;

  // The package's job, checks and step list at this build's sizes
  function automatic job_t make_job(input id_t id, input pick_t pick);
    return pick_job(id, pick, MaxLogN, AxiAddrWidth);
  endfunction

  function automatic status_e expect_check(input pick_t pick);
    return pick_check(pick, CarrySupport);
  endfunction

  function automatic logic good_large(input pick_t pick);
    return pick_good_large(pick, CarrySupport);
  endfunction

  function automatic logic step_matches(input step_job_t item, input id_t id, input pick_t pick,
                                        input step_idx_t index);
    return pick_step_matches(item, id, pick, index, MaxLogN, AxiAddrWidth);
  endfunction

  // Fair environment: the queues take a record within FairWait cycles
  logic [FairWidth-1:0] ready_wait_q;
  logic ready_forced;

  assign ready_forced = Fair && (32'(ready_wait_q) >= FairWait);

  // Jobs accepted and completed
  id_t accepted_q;
  id_t completed_q;
  open_t open_q;
  logic [Ids-1:0] open_mask;
  pick_t pick;
  logic job_valid;
  job_t job;
  logic done_valid;
  logic done_ready;
  job_done_t done;
  logic record;
  id_t record_id;

  always_comb begin
    pick = '{
        opcode: job_opcode_i,
        size: job_size_i,
        fault: fault_e'(job_fault_i),
        queue: job_queue_i,
        irq: job_irq_i,
        desc_error: job_desc_error_i,
        fetch_aborted: job_fetch_aborted_i,
        words: job_words_i,
        far: job_far_i
    };
    if (Directed) begin
      if (!opcode_valid(pick)) begin
        pick.opcode = 3'(OpNttForward);
      end
      if (pick.size == 2'd3) begin
        pick.size = 2'd1;
      end
      pick.fault = FaultNone;
      pick.desc_error = 1'b0;
      pick.fetch_aborted = 1'b0;
    end
  end
  assign job_valid = job_valid_i && (32'(open_q) < JobSlots);
  assign job = make_job(accepted_q, pick);
  assign done_ready = done_ready_i || ready_forced || Directed;
  assign record = done_valid && done_ready;
  assign record_id = completed_q;

  // Open jobs, and with them a job handed over in this cycle, which may
  // pass through at once
  logic [Ids-1:0] open_now;

  always_comb begin
    for (int i = 0; i < Ids; i++) begin
      open_mask[i] = open_t'(id_t'(id_t'(i) - completed_q)) < open_q;
    end
    open_now = open_mask;
    if (job_valid) begin
      open_now[accepted_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      completed_q <= '0;
      open_q <= '0;
    end else begin
      if (job_valid) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (record) begin
        completed_q <= completed_q + 1'b1;
      end
      open_q <= open_q + open_t'(job_valid) - open_t'(record);
    end
  end

  // Aborts
  // With HeldAbort an abort stays up until no job of its queue is open, as
  // the queues hold it until the queue is quiet
  logic [NumQueues-1:0] abort_q;
  logic [NumQueues-1:0] abort;
  logic [NumQueues-1:0] queue_open;
  pick_t [Ids-1:0] pick_q;

  assign abort = abort_q | abort_rise_i;

  always_comb begin
    queue_open = '0;
    for (int i = 0; i < Ids; i++) begin
      if (open_mask[i]) begin
        queue_open[pick_q[i].queue] = 1'b1;
      end
    end
    if (job_valid) begin
      queue_open[pick.queue] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else if (HeldAbort) begin
      abort_q <= abort & ~(abort_fall_i & ~queue_open);
    end else begin
      abort_q <= abort & ~abort_fall_i;
    end
  end

  // Device under test
  logic                      step_valid;
  step_job_t                 step;
  logic                      step_done_valid;
  logic                      step_done_ready;
  job_done_t                 step_done;
  logic      [NumQueues-1:0] seq_abort;

  mk_fstep #(
      .NumDatapaths(2),
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .abort_i          (abort),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_done_valid_i(step_done_valid),
      .step_done_ready_o(step_done_ready),
      .step_done_i      (step_done),
      .seq_abort_o      (seq_abort)
  );

  // Sequencer model
  seq_item_t                 seq_head;
  logic                      step_take;
  id_t                       issue_id;
  logic       [         1:0] seq_ecc;
  seq_count_t                seq_count_q;
  logic       [JobSlots-1:0] seq_item_valid;
  id_t        [JobSlots-1:0] seq_item_id;

  assign issue_id = id_t'(step.job.sq_index);

  fv_fstep_seq #(
      .Fair    (Fair),
      .FairWait(FairWait),
      .Directed(Directed)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_valid_i(step_valid),
      .step_i      (step),
      .seq_abort_i (seq_abort),
      .offer_i     (seq_offer_i),
      .status_i    (seq_status_i),
      .ecc_i       (seq_ecc_i),
      .done_valid_o(step_done_valid),
      .done_ready_i(step_done_ready),
      .done_o      (step_done),
      .take_o      (step_take),
      .head_o      (seq_head),
      .ecc_o       (seq_ecc),
      .count_o     (seq_count_q),
      .item_valid_o(seq_item_valid),
      .item_id_o   (seq_item_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else begin
      ready_wait_q <= (!done_valid || record || ready_forced) ? '0 : ready_wait_q + 1'b1;
    end
  end

  // Per job records
  // Steps issued and returned, the first status that is not OK among the
  // returned steps, whether an abort of the queue was seen before it, the
  // summed corrected counts, and the record of a job passed through
  logic      [Ids-1:0] plain_issued_q;
  logic      [Ids-1:0] plain_returned_q;
  status_e   [Ids-1:0] plain_status_q;
  ecc_sum_t  [Ids-1:0] plain_ecc_q;
  step_idx_t [Ids-1:0] steps_issued_q;
  step_idx_t [Ids-1:0] steps_returned_q;
  logic      [Ids-1:0] bad_valid_q;
  status_e   [Ids-1:0] bad_status_q;
  logic      [Ids-1:0] bad_after_abort_q;
  logic      [Ids-1:0] abort_seen_q;
  logic      [Ids-1:0] abort_after_steps_q;
  logic      [Ids-1:0] stopped_q;
  ecc_sum_t  [Ids-1:0] ecc_sum_q;
  id_t                 return_id;
  logic      [Ids-1:0] return_bad;

  assign return_id = seq_head.id;

  // Steps that return in this cycle, good or not
  always_comb begin
    return_bad = '0;
    if (step_take && !seq_head.plain) begin
      return_bad[return_id] = step_done.status != StOk;
    end
  end

  // Next state of the records, which the record checks use, so that an
  // item returning in the record's own cycle counts
  pick_t     [Ids-1:0] pick_d;
  logic      [Ids-1:0] plain_issued_d;
  logic      [Ids-1:0] plain_returned_d;
  status_e   [Ids-1:0] plain_status_d;
  ecc_sum_t  [Ids-1:0] plain_ecc_d;
  step_idx_t [Ids-1:0] steps_issued_d;
  step_idx_t [Ids-1:0] steps_returned_d;
  logic      [Ids-1:0] bad_valid_d;
  status_e   [Ids-1:0] bad_status_d;
  logic      [Ids-1:0] bad_after_abort_d;
  logic      [Ids-1:0] abort_seen_d;
  logic      [Ids-1:0] abort_after_steps_d;
  logic      [Ids-1:0] stopped_d;
  ecc_sum_t  [Ids-1:0] ecc_sum_d;

  always_comb begin
    pick_d = pick_q;
    if (job_valid) begin
      pick_d[accepted_q] = pick;
    end
  end

  always_comb begin
    plain_issued_d = plain_issued_q;
    plain_returned_d = plain_returned_q;
    plain_status_d = plain_status_q;
    plain_ecc_d = plain_ecc_q;
    steps_issued_d = steps_issued_q;
    steps_returned_d = steps_returned_q;
    bad_valid_d = bad_valid_q;
    bad_status_d = bad_status_q;
    bad_after_abort_d = bad_after_abort_q;
    abort_seen_d = abort_seen_q;
    abort_after_steps_d = abort_after_steps_q;
    stopped_d = stopped_q;
    ecc_sum_d = ecc_sum_q;

    if (job_valid) begin
      plain_issued_d[accepted_q] = 1'b0;
      plain_returned_d[accepted_q] = 1'b0;
      steps_issued_d[accepted_q] = '0;
      steps_returned_d[accepted_q] = '0;
      bad_valid_d[accepted_q] = 1'b0;
      ecc_sum_d[accepted_q] = '0;
      abort_seen_d[accepted_q] = 1'b0;
      abort_after_steps_d[accepted_q] = 1'b0;
      stopped_d[accepted_q] = 1'b0;
    end

    if (step_valid) begin
      if (step.step.internal) begin
        steps_issued_d[issue_id] = steps_issued_d[issue_id] + 1'b1;
      end else begin
        plain_issued_d[issue_id] = 1'b1;
      end
    end

    if (step_take) begin
      if (seq_head.plain) begin
        plain_returned_d[return_id] = 1'b1;
        plain_status_d[return_id] = step_done.status;
        plain_ecc_d[return_id] = ecc_sum_t'(seq_ecc);
      end else begin
        steps_returned_d[return_id] = steps_returned_d[return_id] + 1'b1;
        ecc_sum_d[return_id] = ecc_sum_d[return_id] + ecc_sum_t'(seq_ecc);
        if ((step_done.status != StOk) && !bad_valid_d[return_id]) begin
          bad_valid_d[return_id] = 1'b1;
          bad_status_d[return_id] = step_done.status;
          bad_after_abort_d[return_id] = abort_seen_q[return_id] || abort[pick_q[return_id].queue];
          stopped_d[return_id] = 1'b1;
        end
      end
    end

    for (int i = 0; i < Ids; i++) begin
      if (open_now[i] && abort[pick_d[i].queue]) begin
        abort_seen_d[i] = 1'b1;
        stopped_d[i] = 1'b1;
        if (!abort_seen_q[i] || (job_valid && (id_t'(i) == accepted_q))) begin
          abort_after_steps_d[i] = !bad_valid_d[i] &&
              (steps_returned_d[i] == step_count(pick_d[i]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      plain_issued_q <= '0;
      plain_returned_q <= '0;
      plain_status_q <= status_e'(0);
      plain_ecc_q <= '0;
      steps_issued_q <= '0;
      steps_returned_q <= '0;
      bad_valid_q <= '0;
      bad_status_q <= status_e'(0);
      bad_after_abort_q <= '0;
      abort_seen_q <= '0;
      abort_after_steps_q <= '0;
      stopped_q <= '0;
      ecc_sum_q <= '0;
    end else begin
      pick_q <= pick_d;
      plain_issued_q <= plain_issued_d;
      plain_returned_q <= plain_returned_d;
      plain_status_q <= plain_status_d;
      plain_ecc_q <= plain_ecc_d;
      steps_issued_q <= steps_issued_d;
      steps_returned_q <= steps_returned_d;
      bad_valid_q <= bad_valid_d;
      bad_status_q <= bad_status_d;
      bad_after_abort_q <= bad_after_abort_d;
      abort_seen_q <= abort_seen_d;
      abort_after_steps_q <= abort_after_steps_d;
      stopped_q <= stopped_d;
      ecc_sum_q <= ecc_sum_d;
    end
  end

  // Checks as plain expressions
  pick_t record_pick;
  pick_t issue_pick;
  logic allow_aborted;
  logic record_order;
  logic record_after_steps;
  logic record_status;
  logic record_ecc;
  logic issue_known;
  logic issue_order;
  logic pass_through;
  logic steps_only_good;
  logic step_fields;
  logic no_step_after_stop;
  logic slot_bound;
  logic barrier_start;
  logic barrier_hold;
  logic abort_covers;
  logic [NumQueues-1:0] abort_extra_ok;
  logic abort_only;
  logic abort_on_error;
  logic [NumQueues-1:0] error_hold;
  logic done_held;
  logic no_stall;
  logic wait_bound;

  logic issue_fresh;
  step_idx_t issue_steps;
  logic issue_plain;
  logic issue_stopped;

  assign record_pick = pick_q[record_id];
  assign allow_aborted = abort_seen_d[record_id];

  // The issued job's records before this cycle, empty for a job handed
  // over in this cycle
  assign issue_pick = pick_d[issue_id];
  assign issue_fresh = job_valid && (issue_id == accepted_q);
  assign issue_steps = issue_fresh ? '0 : steps_issued_q[issue_id];
  assign issue_plain = !issue_fresh && plain_issued_q[issue_id];
  assign issue_stopped = !issue_fresh && stopped_q[issue_id];

  // A record belongs to the oldest open job and carries its fields
  assign record_order = !record || ((open_q != '0) &&
      (done.sq_index == ring_idx_t'(record_id)) && (done.tag == JobTagWidth'(record_id)) &&
      (done.queue == record_pick.queue) && (done.irq == record_pick.irq));

  // It comes after every item of the job has returned, and a job up to
  // MaxLogN was passed to the sequencer
  assign record_after_steps = !record || ((steps_returned_d[record_id] ==
      steps_issued_d[record_id]) && (plain_returned_d[record_id] == plain_issued_d[record_id]) &&
      (plain_issued_d[record_id] || (record_pick.size != 2'd0)));

  always_comb begin
    record_status = 1'b1;
    record_ecc = 1'b1;
    if (record) begin
      if (plain_issued_d[record_id]) begin
        // Passed through: the sequencer's record, which an abort may turn
        // from OK to ABORTED
        record_status = (done.status == plain_status_d[record_id]) || (allow_aborted &&
            (plain_status_d[record_id] == StOk) && (done.status == StAborted));
        record_ecc = done.ecc_count == EccCountWidth'(plain_ecc_d[record_id]);
      end else if (good_large(record_pick)) begin
        if (bad_valid_d[record_id] && (bad_status_d[record_id] != StAborted)) begin
          record_status = (done.status == bad_status_d[record_id]) ||
              (bad_after_abort_d[record_id] && (done.status == StAborted));
        end else if (bad_valid_d[record_id]) begin
          record_status = done.status == StAborted;
        end else if (allow_aborted) begin
          record_status = (done.status == StAborted) || ((done.status == StOk) &&
              (abort_after_steps_d[record_id] || !abort_seen_d[record_id]) &&
              (steps_returned_d[record_id] == step_count(record_pick)));
        end else begin
          record_status = (done.status == StOk) &&
              (steps_returned_d[record_id] == step_count(record_pick));
        end
        record_ecc = done.ecc_count == EccCountWidth'(ecc_sum_d[record_id]);
      end else begin
        // Completed in place after its checks
        record_status = (done.status == expect_check(record_pick)) ||
            (allow_aborted && (done.status == StAborted));
        record_ecc = done.ecc_count == '0;
      end
    end
  end

  // An issued item names an open job and carries its queue
  assign issue_known = !step_valid || ((step.job.sq_index == ring_idx_t'(issue_id)) &&
      (step.job.desc.tag == JobTagWidth'(issue_id)) && open_now[issue_id] &&
      (step.job.queue == issue_pick.queue));

  // Items go out in acceptance order: no younger job has had an item yet,
  // and a job passes through once
  always_comb begin
    issue_order = 1'b1;
    if (step_valid) begin
      for (int i = 0; i < Ids; i++) begin
        if (open_mask[i] && (id_t'(id_t'(i) - completed_q) > id_t'(issue_id - completed_q)) &&
            (plain_issued_q[i] || (steps_issued_q[i] != '0))) begin
          issue_order = 1'b0;
        end
      end
      if (issue_plain) begin
        issue_order = 1'b0;
      end
      if (!step.step.internal && (issue_steps != '0)) begin
        issue_order = 1'b0;
      end
    end
  end

  // A job passes through unchanged, and a large job that passes its checks
  // is never passed through
  assign pass_through = !step_valid || step.step.internal || ((step.step == '0) &&
      (step.job == make_job(
      issue_id, issue_pick
  )) && !good_large(
      issue_pick
  ));

  // Steps belong to large jobs that passed their checks, and there are no
  // more of them than the list holds
  assign steps_only_good = !step_valid || !step.step.internal || (good_large(
      issue_pick
  ) && (issue_steps < step_count(
      issue_pick
  )));

  assign step_fields = !step_valid || !step.step.internal || !good_large(
      issue_pick
  ) || (issue_steps >= step_count(
      issue_pick
  )) || step_matches(
      step, issue_id, issue_pick, issue_steps
  );

  assign no_step_after_stop = !step_valid || !step.step.internal || !issue_stopped;

  assign slot_bound = 32'(seq_count_q) + 32'(step_valid) - 32'(step_take) <= JobSlots;

  // Barrier: a step of a large job needs every earlier record handed over
  // and nothing but its own steps in the sequencer, and no item of a later
  // job goes out while a large job that started, or will start, is open
  always_comb begin
    barrier_start = 1'b1;
    if (step_valid && step.step.internal) begin
      barrier_start = (issue_id == completed_q);
      for (int i = 0; i < JobSlots; i++) begin
        if (seq_item_valid[i] && (seq_item_id[i] != issue_id)) begin
          barrier_start = 1'b0;
        end
      end
    end
  end

  always_comb begin
    barrier_hold = 1'b1;
    if (step_valid) begin
      for (int i = 0; i < Ids; i++) begin
        if (open_mask[i] && (id_t'(id_t'(i) - completed_q) < id_t'(issue_id - completed_q)) &&
            ((steps_issued_q[i] != '0) || (good_large(
                pick_q[i]
            ) && !abort_seen_q[i]))) begin
          barrier_hold = 1'b0;
        end
      end
    end
  end

  // The sequencer sees every abort of the queues a cycle later, and an
  // abort of its own only for the oldest job, a large one that was stopped
  logic [NumQueues-1:0] abort_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_past_q <= '0;
    end else begin
      abort_past_q <= abort;
    end
  end

  assign abort_covers = (abort_past_q & ~seq_abort) == '0;

  for (genvar q = 0; q < NumQueues; q++) begin : g_abort
    assign abort_extra_ok[q] = !seq_abort[q] || abort_past_q[q] || ((open_q != '0) &&
        (pick_q[completed_q].queue == queue_idx_t'(q)) &&
        (stopped_q[completed_q] || return_bad[completed_q]) &&
        (steps_issued_q[completed_q] != '0));
  end

  assign abort_only = &abort_extra_ok;

  // After a step error its queue is aborted while steps are outstanding
  always_comb begin
    error_hold = '0;
    for (int i = 0; i < Ids; i++) begin
      if (open_mask[i] && bad_valid_q[i] && (bad_status_q[i] != StAborted) &&
          (steps_returned_q[i] != steps_issued_q[i])) begin
        error_hold[pick_q[i].queue] = 1'b1;
      end
    end
  end

  assign abort_on_error = (error_hold & ~seq_abort) == '0;

  // A record offer holds until taken, and only an abort may turn OK into
  // ABORTED meanwhile
  logic held_q;
  job_done_t held_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_done_q <= '0;
    end else begin
      held_q <= done_valid && !done_ready;
      held_done_q <= done;
    end
  end

  always_comb begin
    job_done_t same;
    same = done;
    if ((held_done_q.status == StOk) && (done.status == StAborted) && allow_aborted) begin
      same.status = StOk;
    end
    done_held = !held_q || (done_valid && (same == held_done_q));
  end

  // Latency of jobs passed through
  // A job up to MaxLogN goes out in the first cycle in which every older
  // open job is one up to MaxLogN that went out before, or in the next,
  // and a record that the sequencer offers for the oldest job reaches the
  // queues in that cycle or the next
  logic [Ids-1:0] pass_waited_q;
  logic [Ids-1:0] pass_ready;
  logic [Ids-1:0] pass_now;
  logic [Ids-1:0] pass_late;
  logic [Ids-1:0] issued_before;
  logic return_pending_q;
  logic return_pending;
  logic pass_latency;
  logic return_latency;

  always_comb begin
    issued_before = plain_issued_q & open_mask;
    for (int i = 0; i < Ids; i++) begin
      pass_now[i]   = step_valid && !step.step.internal && (issue_id == id_t'(i));
      pass_ready[i] = open_now[i] && (pick_d[i].size == 2'd0) && !issued_before[i];
      for (int j = 0; j < Ids; j++) begin
        if (open_mask[j] && (id_t'(id_t'(j) - completed_q) < id_t'(id_t'(i) - completed_q)) &&
            ((pick_q[j].size != 2'd0) || !issued_before[j])) begin
          pass_ready[i] = 1'b0;
        end
      end
      pass_late[i] = open_mask[i] && pass_ready[i] && pass_waited_q[i] && !pass_now[i];
    end
  end

  assign return_pending = step_done_valid && seq_head.plain && (seq_head.id == completed_q) &&
      (open_q != '0) && !done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_waited_q <= '0;
      return_pending_q <= 1'b0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (job_valid && (id_t'(i) == accepted_q)) begin
          pass_waited_q[i] <= pass_ready[i] && !pass_now[i];
        end else if (pass_ready[i] && !pass_now[i]) begin
          pass_waited_q[i] <= 1'b1;
        end
      end
      return_pending_q <= return_pending;
    end
  end

  assign pass_latency   = (pass_late == '0);
  assign return_latency = !return_pending_q || done_valid;

  // Progress in the fair environment
  logic [StallWidth-1:0] stall_q;
  logic [WaitWidth-1:0] wait_q;
  logic activity;

  assign activity = step_valid || step_take || record || (open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
      wait_q  <= '0;
    end else begin
      stall_q <= activity ? '0 : ((32'(stall_q) > StallBound) ? stall_q : stall_q + 1'b1);
      wait_q  <= (record || (open_q == '0)) ? '0 :
          ((32'(wait_q) > WaitBound) ? wait_q : wait_q + 1'b1);
    end
  end

  assign no_stall = !Fair || (32'(stall_q) < StallBound);
  assign wait_bound = !Fair || (32'(wait_q) < WaitBound);

  assign completed_o = record;
  assign completed_status_o = done.status;

  // A large job that ran all its steps, for the simulation's counts
  logic record_large_good;

  assign record_large_good = record && good_large(
      record_pick
  ) && !plain_issued_d[record_id] && (done.status == StOk);

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  if (RecordChecks) begin : g_record_checks
    always_comb begin
      if (rst_ni) begin
        RecordOrder : assert (record_order);
        RecordAfterSteps : assert (record_after_steps);
        RecordStatus : assert (record_status);
        RecordEcc : assert (record_ecc);
      end
    end
  end

  if (IssueChecks) begin : g_issue_checks
    always_comb begin
      if (rst_ni) begin
        IssueKnown : assert (issue_known);
        IssueOrder : assert (issue_order);
        PassThrough : assert (pass_through);
        StepsOnlyGood : assert (steps_only_good);
        NoStepAfterStop : assert (no_step_after_stop);
        BarrierStart : assert (barrier_start);
        BarrierHold : assert (barrier_hold);
      end
    end
  end

  if (FieldChecks) begin : g_field_checks
    always_comb begin
      if (rst_ni) begin
        StepFields : assert (step_fields);
      end
    end
  end

  if (AbortChecks) begin : g_abort_checks
    always_comb begin
      if (rst_ni) begin
        AbortOnly : assert (abort_only);
        AbortOnError : assert (abort_on_error);
      end
    end
  end

  if (LatencyChecks) begin : g_latency_checks
    always_comb begin
      if (rst_ni) begin
        PassLatency : assert (pass_latency);
        ReturnLatency : assert (return_latency);
      end
    end
  end

  if (PortChecks) begin : g_port_checks
    always_comb begin
      if (rst_ni) begin
        AbortCovers : assert (abort_covers);
        DoneHeld : assert (done_held);
        SlotBound : assert (slot_bound);
      end
    end
  end

  // Progress, in the fair environment only
  if (Fair) begin : g_progress_checks
    always_comb begin
      if (rst_ni) begin
        NoStall : assert (no_stall);
        RecordWait : assert (wait_bound);
      end
    end
  end

  // Reachability
  logic record_large;
  logic last_record_q;
  logic last_large_q;

  assign record_large = record && good_large(record_pick) && !plain_issued_d[record_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_record_q <= 1'b0;
      last_large_q  <= 1'b0;
    end else begin
      last_record_q <= record;
      if (record) begin
        last_large_q <= record_large;
      end
    end
  end

  if (Directed) begin : g_deep_covers
    always @(posedge clk_i) begin
      if (rst_ni) begin
        cover (record_large && (done.status == StOk));
        cover (record_large && (done.status != StOk) && (done.status != StAborted));
        cover (record_large && (done.status == StAborted) && (steps_issued_d[record_id] != '0));
        cover (record && plain_issued_d[record_id] && last_large_q);
        cover (step_valid && step.step.internal && step.step.last &&
               (issue_steps == step_idx_t'(5)));
      end
    end
  end else begin : g_covers
    always @(posedge clk_i) begin
      if (rst_ni) begin
        cover (step_valid && step.step.internal);
        cover (record && !plain_issued_d[record_id] && (done.status != StOk) &&
               (done.status != StAborted));
        cover (record && last_record_q);
        cover (seq_abort != abort);
      end
    end
  end
`else
  int unsigned failures = 0;

  `define FV_FSTEP_CHECK(name, expr, text) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
  else begin \
    failures++; \
    $error("%m: %s", text); \
  end

  `FV_FSTEP_CHECK(RecordOrderSva, record_order, "record out of acceptance order")
  `FV_FSTEP_CHECK(RecordAfterStepsSva, record_after_steps, "record before the job's items returned")
  `FV_FSTEP_CHECK(RecordStatusSva, record_status, "record status")
  `FV_FSTEP_CHECK(RecordEccSva, record_ecc, "record corrected count")
  `FV_FSTEP_CHECK(IssueKnownSva, issue_known, "item of no open job")
  `FV_FSTEP_CHECK(IssueOrderSva, issue_order, "item out of acceptance order")
  `FV_FSTEP_CHECK(PassThroughSva, pass_through, "job changed on its way through")
  `FV_FSTEP_CHECK(StepsOnlyGoodSva, steps_only_good, "step of a job without steps")
  `FV_FSTEP_CHECK(StepFieldsSva, step_fields, "step fields")
  `FV_FSTEP_CHECK(NoStepAfterStopSva, no_step_after_stop, "step after an error or abort")
  `FV_FSTEP_CHECK(SlotBoundSva, slot_bound, "more than JobSlots items in the sequencer")
  `FV_FSTEP_CHECK(BarrierStartSva, barrier_start, "step beside an earlier job")
  `FV_FSTEP_CHECK(BarrierHoldSva, barrier_hold, "later job past a large job")
  `FV_FSTEP_CHECK(AbortCoversSva, abort_covers, "queue abort not passed on")
  `FV_FSTEP_CHECK(AbortOnlySva, abort_only, "abort of the sequencer without cause")
  `FV_FSTEP_CHECK(AbortOnErrorSva, abort_on_error, "no abort after a step error")
  `FV_FSTEP_CHECK(DoneHeldSva, done_held, "record offer dropped or changed")
  `FV_FSTEP_CHECK(NoStallSva, no_stall, "no handshake for StallBound cycles")
  `FV_FSTEP_CHECK(PassLatencySva, pass_latency, "job passed through late")
  `FV_FSTEP_CHECK(ReturnLatencySva, return_latency, "record of a job passed through late")
  `FV_FSTEP_CHECK(RecordWaitSva, wait_bound, "oldest job waited WaitBound cycles")

  `undef FV_FSTEP_CHECK
`endif

endmodule
