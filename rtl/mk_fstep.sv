// Step expander between the queues and the sequencer.
// Ordinary jobs pass through in order with one register each way. A large job
// (MaxLogN < log_n <= MaxLogN + 2) is checked, waits until the sequencer is
// empty and every earlier record has gone out, and is then issued as its
// steps. Their records are absorbed into the one record of the large job, and
// the jobs behind it wait here until that record has been handed over.

`include "mk_assert.svh"

module mk_fstep
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Jobs from the queues
    input  logic                      job_valid_i,
    input  job_t                      job_i,
    output logic                      done_valid_o,
    input  logic                      done_ready_i,
    output job_done_t                 done_o,
    input  logic      [NumQueues-1:0] abort_i,
    // Jobs and steps to the sequencer
    output logic                      step_valid_o,
    output step_job_t                 step_o,
    input  logic                      step_done_valid_i,
    output logic                      step_done_ready_o,
    input  job_done_t                 step_done_i,
    output logic      [NumQueues-1:0] seq_abort_o
);

  localparam int unsigned CountWidth = $clog2(JobSlots + 1);
  localparam int unsigned RangeWidth = 66;

  typedef logic [CountWidth-1:0] count_t;

  function automatic logic is_large(input logic desc_error, input logic fetch_aborted,
                                    input logic [7:0] log_n);
    return !desc_error && !fetch_aborted && (log_n > 8'(MaxLogN)) &&
        (log_n <= 8'(MaxLogN + MaxSplitLog));
  endfunction

  // Large job engine states
  typedef enum logic [2:0] {
    FsIdle,
    FsCheck,
    FsWait,
    FsIssue,
    FsDrain,
    FsRecord,
    FsHand
  } fs_state_e;

  fs_state_e state_q;
  job_t large_q;
  status_e status_q;
  logic abort_seen_q;
  logic retire_q;
  logic [EccCountWidth-1:0] ecc_q;
  count_t committed_q;
  logic done_valid_q;
  job_done_t done_q;
  logic spare_valid_q;
  job_done_t spare_q;

  logic engine_idle, in_steps;
  logic abort_now;
  logic step_done_take, step_bad;

  assign engine_idle = state_q == FsIdle;
  assign in_steps = (state_q == FsIssue) || (state_q == FsDrain);
  assign abort_now = abort_i[large_q.queue];

  // ---------------------------------------------------------------------------
  // Jobs held in order
  // The queues keep at most JobSlots jobs in flight, so the hold never
  // overflows. Each entry carries its large flag, decided on arrival.
  typedef struct packed {
    logic large_job;
    job_t job;
  } held_t;

  logic hold_push, hold_pop, hold_empty;
  held_t hold_head;
  logic bypass, arrive_large;

  assign arrive_large = is_large(job_i.desc_error, job_i.fetch_aborted, job_i.desc.log_n);
  assign bypass = job_valid_i && hold_empty && engine_idle && !arrive_large;
  assign hold_push = job_valid_i && !bypass;
  assign hold_pop = !hold_empty && engine_idle;

  // verilator lint_off PINCONNECTEMPTY  // the full flag and the count are not needed
  mk_fifo #(
      .Width($bits(held_t)),
      .Depth(JobSlots)
  ) u_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (hold_push),
      .data_i ({arrive_large, job_i}),
      .full_o (),
      .pop_i  (hold_pop),
      .data_o (hold_head),
      .empty_o(hold_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  logic pass_head, take_large;

  assign pass_head  = hold_pop && !hold_head.large_job;
  assign take_large = hold_pop && hold_head.large_job;

  // ---------------------------------------------------------------------------
  // Checks of a large job, taken as it leaves the hold
  logic chk_valid;
  status_e chk_status;
  // verilator lint_off UNUSEDSIGNAL  // the job and its ends are kept in large_q
  job_t chk_job;
  logic [RangeWidth-1:0] chk_a_end, chk_b_end, chk_r_end;
  // verilator lint_on UNUSEDSIGNAL

  mk_seq_check #(
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth),
      .LargeJobs   (1'b1)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(take_large),
      .job_i      (hold_head.job),
      .job_valid_o(chk_valid),
      .job_o      (chk_job),
      .status_o   (chk_status),
      .a_end_o    (chk_a_end),
      .b_end_o    (chk_b_end),
      .r_end_o    (chk_r_end)
  );

  // ---------------------------------------------------------------------------
  // Steps
  logic plan_start, plan_advance, plan_last;
  step_job_t plan_step;
  logic issue_step, stop_steps, slot_free;

  mk_fstep_plan #(
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_plan (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .job_i    (large_q),
      .start_i  (plan_start),
      .advance_i(plan_advance),
      .step_o   (plan_step),
      .last_o   (plan_last)
  );

  // A step's error or an abort stops the walk in the cycle it is seen
  assign step_bad = in_steps && step_done_valid_i && (step_done_i.status != StOk);
  assign stop_steps = (status_q != StOk) || step_bad || abort_now;
  assign slot_free = committed_q < count_t'(JobSlots);
  assign issue_step = (state_q == FsIssue) && !stop_steps && slot_free;
  assign plan_start = take_large;
  assign plan_advance = issue_step && !plan_last;

  // Step register, loaded every cycle and read only with its valid
  logic step_valid_q;
  step_job_t step_q;
  logic issue_any;

  assign issue_any = bypass || pass_head || issue_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= issue_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      step_q <= '{step: '0, job: job_i};
    end else if (engine_idle) begin
      step_q <= '{step: '0, job: hold_head.job};
    end else begin
      step_q <= plan_step;
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;

  // Items in the sequencer, counted from the issue decision to the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (issue_any && !step_done_take) begin
      committed_q <= committed_q + 1'b1;
    end else if (!issue_any && step_done_take) begin
      committed_q <= committed_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Large job engine
  logic barrier_clear;
  logic record_load;

  assign barrier_clear = (committed_q == '0) && !done_valid_q;
  // The record registers are empty here, because the barrier left them
  // empty and records of steps never enter them
  assign record_load   = state_q == FsRecord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FsIdle;
    end else begin
      unique case (state_q)
        FsIdle: begin
          if (take_large) begin
            state_q <= FsCheck;
          end
        end
        FsCheck: begin
          if (chk_valid) begin
            state_q <= FsWait;
          end
        end
        FsWait: begin
          if (barrier_clear) begin
            state_q <= ((status_q != StOk) || abort_now) ? FsRecord : FsIssue;
          end
        end
        FsIssue: begin
          if (stop_steps || (issue_step && plan_last)) begin
            state_q <= FsDrain;
          end
        end
        FsDrain: begin
          if (committed_q == '0) begin
            state_q <= FsRecord;
          end
        end
        FsRecord: state_q <= FsHand;
        FsHand: begin
          if (done_ready_i) begin
            state_q <= FsIdle;
          end
        end
        default:  state_q <= FsIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_large) begin
      large_q <= hold_head.job;
    end
  end

  // Status: the check's, or the first of an abort and a step's error
  status_e status_next;
  logic retire_next;

  // Steps still in the sequencer after an error are aborted there
  assign retire_next = step_bad || (retire_q && !((state_q == FsDrain) && (committed_q == '0)));

  always_comb begin
    status_next = status_q;
    if (state_q == FsCheck) begin
      if (chk_valid) begin
        if (chk_status != StOk) begin
          status_next = chk_status;
        end else if (abort_seen_q || abort_now) begin
          status_next = StAborted;
        end
      end
    end else if ((state_q != FsIdle) && (state_q != FsHand) && (status_q == StOk)) begin
      if (abort_now) begin
        status_next = StAborted;
      end else if (step_bad) begin
        status_next = step_done_i.status;
      end
    end
  end

  // The corrected counts of the steps add up, saturating like a job's own
  // count. A step's count is registered before the add, because the add
  // through all 32 bits does not fit behind the input's own delay.
  logic ecc_add_valid_q;
  logic [EccCountWidth-1:0] ecc_add_q;
  logic [EccCountWidth:0] ecc_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_add_valid_q <= 1'b0;
    end else begin
      ecc_add_valid_q <= in_steps && step_done_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_steps && step_done_take) begin
      ecc_add_q <= step_done_i.ecc_count;
    end
  end

  assign ecc_sum = {1'b0, ecc_q} + {1'b0, ecc_add_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= StOk;
      abort_seen_q <= 1'b0;
      retire_q <= 1'b0;
      ecc_q <= '0;
    end else begin
      if (take_large) begin
        status_q <= StOk;
        abort_seen_q <= 1'b0;
        ecc_q <= '0;
      end else begin
        status_q <= status_next;
        if (state_q == FsCheck && abort_now) begin
          abort_seen_q <= 1'b1;
        end
        if (ecc_add_valid_q) begin
          ecc_q <= ecc_sum[EccCountWidth] ? '1 : ecc_sum[EccCountWidth-1:0];
        end
      end
      retire_q <= retire_next;
    end
  end

  // Abort into the sequencer
  // The retire part is built from the next value of retire_q, so the
  // sequencer sees it together with retire_q. The queues' aborts reach the
  // sequencer a cycle after we see them. That is safe because the sequencer
  // applies an abort as a level to the queue's jobs in its table, and the
  // queues hold it until the queue is quiet.
  logic [NumQueues-1:0] seq_abort_d;
  logic [NumQueues-1:0] seq_abort_q;

  assign seq_abort_d = abort_i | ({NumQueues{retire_next}} & (NumQueues'(1) << large_q.queue));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_abort_q <= '0;
    end else begin
      seq_abort_q <= seq_abort_d;
    end
  end

  assign seq_abort_o = seq_abort_q;

  // ---------------------------------------------------------------------------
  // Records to the queues
  job_done_t large_record;

  always_comb begin
    large_record.queue = large_q.queue;
    large_record.sq_index = large_q.sq_index;
    large_record.tag = large_q.desc.tag;
    large_record.irq = large_q.desc.flags[DescFlagIrq];
    large_record.status = status_q;
    large_record.ecc_count = ecc_q;
  end

  // Records of ordinary jobs pass through, those of steps are absorbed
  // Two record registers sit in front of the queues. The ready into the
  // sequencer is a register that says a record fits in this cycle, worked
  // out from the state after the previous cycle's push and pop, so it never
  // depends on the queues' ready. Only done_q drives the port.
  logic pass_record;
  logic record_push;
  logic record_pop;
  job_done_t record_in;
  logic done_valid_d;
  logic spare_valid_d;
  logic step_done_ready_q;

  assign step_done_take = step_done_valid_i && step_done_ready_q;
  assign pass_record = step_done_take && !in_steps;
  assign record_push = pass_record || record_load;
  assign record_pop = done_valid_q && done_ready_i;
  assign record_in = record_load ? large_record : step_done_i;

  always_comb begin
    done_valid_d  = done_valid_q;
    spare_valid_d = spare_valid_q;
    if (record_pop) begin
      done_valid_d  = spare_valid_q || record_push;
      spare_valid_d = spare_valid_q && record_push;
    end else if (record_push) begin
      done_valid_d  = 1'b1;
      spare_valid_d = done_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      step_done_ready_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid_d;
      spare_valid_q <= spare_valid_d;
      step_done_ready_q <= !spare_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_pop && spare_valid_q) begin
      done_q <= spare_q;
    end else if (record_push && (record_pop || !done_valid_q)) begin
      done_q <= record_in;
    end
    if (record_push && (spare_valid_q || (done_valid_q && !record_pop))) begin
      spare_q <= record_in;
    end
  end

  assign step_done_ready_o = step_done_ready_q;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  `MK_ASSERT_INIT(DatapathCount, (NumDatapaths >= 1) && (NumDatapaths <= MaxDatapaths))
  `MK_ASSERT_INIT(LargeSizesFit, MaxLogN + MaxSplitLog <= MaxJobLogNLimit)
  `MK_ASSERT_KNOWN(JobValidKnown, job_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(StepDoneValidKnown, step_done_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(DoneReadyKnown, done_ready_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(AbortKnown, abort_i, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(Done, done_valid_o, done_ready_i, done_o, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(StepDone, step_done_valid_i, step_done_ready_o, step_done_i, clk_i, rst_ni)

  // Items in the sequencer
  `MK_ASSERT(CommittedWithinSlots, 32'(committed_q) <= JobSlots, clk_i, rst_ni)
  `MK_ASSERT(StepDoneExpected, step_done_valid_i |-> (committed_q != '0), clk_i, rst_ni)
  `MK_ASSERT(OrdinaryWithinSlots, (bypass || pass_head) |-> slot_free, clk_i, rst_ni)

  // Order and the barrier
  `MK_ASSERT(OneIssueSource, $onehot0({bypass, pass_head, issue_step}), clk_i, rst_ni)
  `MK_ASSERT(StepsOnlyInLargeJob, step_valid_o && step_o.step.internal |-> in_steps, clk_i, rst_ni)
  `MK_ASSERT(OrdinaryStepClear, step_valid_o && !step_o.step.internal |-> (step_o.step == '0),
             clk_i, rst_ni)
  `MK_ASSERT(StepsAfterBarrier, (state_q == FsWait) && !barrier_clear |-> !in_steps, clk_i, rst_ni)
  `MK_ASSERT(
      StepOfLargeJob,
      step_valid_o && step_o.step.internal |-> (step_o.job.queue == large_q.queue) && (step_o.job.sq_index == large_q.sq_index),
      clk_i, rst_ni)

  // One record per large job, and only its own while it runs
  `MK_ASSERT(NoRecordDuringSteps, (state_q inside {FsIssue, FsDrain, FsRecord}) |-> !done_valid_o,
             clk_i, rst_ni)
  `MK_ASSERT(RecordOnceLoaded, record_load |=> (state_q == FsHand), clk_i, rst_ni)
  `MK_ASSERT(RecordAfterLastCount, record_load |-> !ecc_add_valid_q, clk_i, rst_ni)
  `MK_ASSERT(NoCountAtTake, take_large |-> !ecc_add_valid_q, clk_i, rst_ni)
  `MK_ASSERT(
      RecordIsLargeJob,
      (state_q == FsHand) |-> done_valid_o && (done_o.queue == large_q.queue) && (done_o.sq_index == large_q.sq_index),
      clk_i, rst_ni)
  `MK_ASSERT(NoPassedRecordInLargeJob, pass_record |-> (state_q inside {FsIdle, FsCheck, FsWait}),
             clk_i, rst_ni)

  // Errors and aborts
  `MK_ASSERT(
      NoStepAfterError,
      (state_q inside {FsWait, FsIssue, FsDrain, FsRecord, FsHand}) && (status_q != StOk) |-> !issue_step && !step_valid_o,
      clk_i, rst_ni)
  `MK_ASSERT(RetireOnlyWithSteps, retire_q |-> in_steps, clk_i, rst_ni)
  `MK_ASSERT(RetireAborts, retire_q |-> seq_abort_o[large_q.queue], clk_i, rst_ni)
  `MK_ASSERT(AbortPassed, (abort_i != '0) |=> ((seq_abort_o & $past(abort_i)) == $past(abort_i)),
             clk_i, rst_ni)
  `MK_ASSERT(StepOutsideAbort,
             step_valid_o && step_o.step.internal |-> !seq_abort_o[step_o.job.queue], clk_i, rst_ni)

  // Record registers
  `MK_ASSERT(RecordRoom, record_push |-> !spare_valid_q || record_pop, clk_i, rst_ni)
  `MK_ASSERT(SpareBehindDone, spare_valid_q |-> done_valid_q, clk_i, rst_ni)
  `MK_ASSERT(StepDoneReadyWithRoom, step_done_ready_o |-> !spare_valid_q, clk_i, rst_ni)
`ifdef MK_ASSERT_ON
  // The ready register comes out of reset low for one cycle
  logic ready_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_armed_q <= 1'b0;
    end else begin
      ready_armed_q <= 1'b1;
    end
  end

  `MK_ASSERT(StepDoneReadyNotStale, ready_armed_q && !spare_valid_d |=> step_done_ready_o, clk_i,
             rst_ni)
`endif
  `MK_ASSERT(LargeRecordAlone, record_load |-> !done_valid_q && !pass_record, clk_i, rst_ni)

  // Abort held by the queues
  // We act on the abort level while a large job waits or runs, so the queues
  // must keep a queue's abort up in the cycle after any cycle in which one of
  // its jobs is here. A job is here from the cycle it is offered to the cycle
  // its record is taken, in the hold, as the large job, in the sequencer or
  // in the record register.
`ifdef MK_ASSERT_ON
  for (genvar q = 0; q < NumQueues; q++) begin : g_abort_held
    logic arrive, leave, in_flight;
    count_t flight_q;

    assign arrive = job_valid_i && (job_i.queue == queue_idx_t'(q));
    assign leave  = done_valid_o && done_ready_i && (done_o.queue == queue_idx_t'(q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q <= '0;
      end else begin
        flight_q <= flight_q + count_t'(arrive) - count_t'(leave);
      end
    end

    assign in_flight = (flight_q != '0) || arrive;

    `MK_ASSERT(FlightWithinSlots, 32'(flight_q) <= JobSlots, clk_i, rst_ni)
    `MK_ASSERT(RecordOfJobInFlight, leave |-> (flight_q != '0), clk_i, rst_ni)
    `MK_ASSERT(AbortHeldInFlight, abort_i[q] && in_flight |=> abort_i[q], clk_i, rst_ni)
  end
`endif

endmodule
