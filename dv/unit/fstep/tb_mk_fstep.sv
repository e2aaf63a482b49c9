// Unit testbench of mk_fstep with models of the queues and of the sequencer

`include "mk_assert.svh"

module tb_mk_fstep
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 16
);

  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned TimeoutCycles = 400000;
  localparam longint unsigned AddrSpan = 64'h1 << 44;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // Device under test
  logic job_valid;
  job_t job;
  logic done_valid;
  logic done_ready;
  job_done_t done;
  logic [NumQueues-1:0] abort;
  logic step_valid;
  step_job_t step;
  logic step_done_valid;
  logic step_done_ready;
  job_done_t step_done;
  logic [NumQueues-1:0] seq_abort;
  // The sequencer's abort leaves a register, so a queue's abort reaches it a cycle late
  logic [NumQueues-1:0] abort_past = '0;

  always @(posedge clk) abort_past <= abort;

  mk_fstep #(
      .NumDatapaths(2),
      .CarrySupport(1'b1),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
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

  // Scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned records_checked = 0;
  int unsigned steps_checked = 0;
  int unsigned large_records = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("fstep: %s at cycle %0d", what, now);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference: which jobs are large, their checks and their steps

  function automatic bit is_large(input job_t j);
    return !j.desc_error && !j.fetch_aborted && (j.desc.log_n > 8'(MaxLogN)) &&
        (j.desc.log_n <= 8'(MaxLogN + 2));
  endfunction

  function automatic int unsigned b_max(input int unsigned log_n);
    // N/2 (2^b - 1)^2 < p, worked out once for each size
    case (log_n)
      8, 9: return 28;
      10, 11: return 27;
      12, 13: return 26;
      14, 15: return 25;
      16, 17: return 24;
      18: return 23;
      default: return 0;
    endcase
  endfunction

  // Checks of a large job in the order of the descriptor rules
  function automatic status_e large_check(input desc_t d);
    longint unsigned n, limit, point_bytes, scratch_bytes;
    bit is_int, is_poly, is_ntt, two;
    bit bad_length;
    logic [65:0] a_end, b_end, r_end, s_end;
    n = 64'h1 << d.log_n;
    limit = 64'h1 << AxiAddrWidth;
    point_bytes = 8 * n;
    is_int = d.opcode == OpIntMul;
    is_poly = (d.opcode == OpPolyCyclic) || (d.opcode == OpPolyNegacyclic);
    is_ntt = (d.opcode == OpNttForward) || (d.opcode == OpNttInverse);
    two = is_int || is_poly;
    scratch_bytes = two ? 2 * point_bytes : point_bytes;
    if (!(is_int || is_poly || is_ntt)) return StBadOpcode;
    if ((d.flags[7:1] != 0) || (d.reserved != 0) || (!is_int && d.digit_bits != 0) ||
        (is_ntt && (d.b_addr != 0 || d.b_len != 0))) begin
      return StBadReserved;
    end
    if (is_int && ((d.digit_bits < 8) || (d.digit_bits > b_max(d.log_n)))) return StBadDigit;
    bad_length = (d.a_len == 0) || (two && d.b_len == 0);
    if (is_int && ((64'(d.a_len) * 8 > 64'(d.digit_bits) * n / 2) ||
                   (64'(d.b_len) * 8 > 64'(d.digit_bits) * n / 2))) begin
      bad_length = 1'b1;
    end
    if (!is_int && ((d.a_len % 8 != 0) || (64'(d.a_len) > point_bytes))) bad_length = 1'b1;
    if (is_poly && ((d.b_len % 8 != 0) || (64'(d.b_len) > point_bytes))) bad_length = 1'b1;
    a_end = 66'(d.a_addr) + 66'(d.a_len);
    b_end = 66'(d.b_addr) + 66'(d.b_len);
    r_end = 66'(d.r_addr) + (is_int ? 66'(d.a_len) + 66'(d.b_len) : 66'(point_bytes));
    s_end = 66'(d.scratch_addr) + 66'(scratch_bytes);
    if ((a_end > 66'(limit)) || (two && (b_end > 66'(limit))) || (r_end > 66'(limit)) ||
        (s_end > 66'(limit))) begin
      bad_length = 1'b1;
    end
    if (bad_length) return StBadLength;
    if (!is_int && ((d.a_addr % 8 != 0) || (d.r_addr % 8 != 0) || (is_poly && d.b_addr % 8 != 0)))
      return StBadAlign;
    if (d.scratch_addr % 64 != 0) return StBadAlign;
    return StOk;
  endfunction

  // The steps of a large job, from the step table of the four-step design
  function automatic step_job_t step_base(input job_t j);
    step_job_t s;
    s = '0;
    s.job.queue = j.queue;
    s.job.sq_index = j.sq_index;
    s.job.desc.tag = j.desc.tag;
    s.job.desc.opcode = j.desc.opcode;
    s.job.desc.log_n = j.desc.log_n;
    s.job.desc.digit_bits = (j.desc.opcode == OpIntMul) ? j.desc.digit_bits : 8'd0;
    s.step.internal = 1'b1;
    s.step.big_log_n = log_n_t'(j.desc.log_n);
    s.step.negacyclic = j.desc.opcode == OpPolyNegacyclic;
    return s;
  endfunction

  function automatic step_job_t pass_step(input job_t j, input step_kind_e kind,
                                          input longint unsigned source, input int unsigned len,
                                          input longint unsigned dest);
    step_job_t s;
    s = step_base(j);
    s.step.kind = kind;
    s.job.desc.a_addr = source;
    s.job.desc.a_len = len;
    s.job.desc.r_addr = dest;
    return s;
  endfunction

  function automatic step_job_t sub_step(input job_t j, input int unsigned k2,
                                         input longint unsigned r0, input longint unsigned r1);
    step_job_t s;
    longint unsigned segment_bytes;
    segment_bytes = 64'h8 << MaxLogN;
    s = step_base(j);
    s.step.kind = StepJob;
    s.step.segment = SegmentWidth'(k2);
    s.job.desc.log_n = 8'(MaxLogN);
    s.job.desc.digit_bits = 8'd0;
    s.job.desc.a_addr = r0 + k2 * segment_bytes;
    s.job.desc.a_len = 32'(segment_bytes);
    s.job.desc.r_addr = r0 + k2 * segment_bytes;
    if (j.desc.opcode inside {OpIntMul, OpPolyCyclic, OpPolyNegacyclic}) begin
      s.job.desc.opcode = OpPolyCyclic;
      s.job.desc.b_addr = r1 + k2 * segment_bytes;
      s.job.desc.b_len  = 32'(segment_bytes);
    end
    return s;
  endfunction

  function automatic void ref_steps(input job_t j, output step_job_t steps[$]);
    int unsigned segments;
    longint unsigned job_bytes, r0, r1;
    step_job_t s;
    segments = 1 << (j.desc.log_n - MaxLogN);
    job_bytes = 64'h8 << j.desc.log_n;
    r0 = j.desc.scratch_addr;
    r1 = r0 + job_bytes;
    steps = {};
    unique case (j.desc.opcode)
      OpIntMul, OpPolyCyclic, OpPolyNegacyclic: begin
        steps.push_back(pass_step(j, StepCrossForward, j.desc.a_addr, j.desc.a_len, r0));
        s = pass_step(j, StepCrossForward, j.desc.b_addr, j.desc.b_len, r1);
        s.step.operand_b = 1'b1;
        steps.push_back(s);
        for (int unsigned k2 = 0; k2 < segments; k2++) steps.push_back(sub_step(j, k2, r0, r1));
        if (j.desc.opcode == OpIntMul) begin
          steps.push_back(pass_step(j, StepCrossInverse, r0, 32'(job_bytes), r1));
          s = pass_step(j, StepCarry, r1, j.desc.a_len, j.desc.r_addr);
          s.job.desc.b_len = j.desc.b_len;
          steps.push_back(s);
        end else begin
          steps.push_back(pass_step(j, StepCrossInverse, r0, 32'(job_bytes), j.desc.r_addr));
        end
      end
      OpNttForward: begin
        steps.push_back(pass_step(j, StepCrossForward, j.desc.a_addr, j.desc.a_len, r0));
        for (int unsigned k2 = 0; k2 < segments; k2++) steps.push_back(sub_step(j, k2, r0, r1));
        steps.push_back(pass_step(j, StepInterleave, r0, 32'(job_bytes), j.desc.r_addr));
      end
      default: begin
        steps.push_back(pass_step(j, StepDeinterleave, j.desc.a_addr, j.desc.a_len, r0));
        for (int unsigned k2 = 0; k2 < segments; k2++) steps.push_back(sub_step(j, k2, r0, r1));
        steps.push_back(pass_step(j, StepCrossInverse, r0, 32'(job_bytes), j.desc.r_addr));
      end
    endcase
    steps[steps.size()-1].step.last = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs in flight, in acceptance order
  typedef struct {
    job_t job;
    bit large_job;
    status_e check_status;
    step_job_t steps[$];
    int unsigned issued;
    longint unsigned arrived;
    bit entered;
    longint unsigned entered_cycle;
    int unsigned presented;
    // Events seen while the job was in flight
    bit aborted;
    longint unsigned abort_cycle;
    bit failed_step;
    status_e fail_status;
    longint unsigned fail_cycle;
    bit last_returned;
    longint unsigned last_cycle;
    bit ecc_saturated;
    longint unsigned ecc_sum;
    // Record the sequencer model gave an ordinary job
    bit seq_done;
    job_done_t seq_record;
  } flight_t;

  flight_t flight[$];
  int unsigned handed = 0;  // records handed to the queues
  int unsigned submitted = 0;
  int unsigned inflight_per_queue[NumQueues];

  // Index into flight of the job with this queue and index
  function automatic int find_flight(input queue_idx_t q, input ring_idx_t index);
    foreach (flight[i]) begin
      if (flight[i].job.queue == q && flight[i].job.sq_index == index) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue model: hands jobs over, takes records, holds an abort until the
  // queue has no job in flight
  int unsigned done_ready_pct = 100;
  ring_idx_t next_index[NumQueues];
  // An abort is raised after the edge at which now reaches abort_at
  bit [NumQueues-1:0] abort_armed = '0;
  longint unsigned abort_at[NumQueues];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      done_ready <= ($urandom_range(99) < done_ready_pct);
    end
  end

  // Job arrivals
  always @(posedge clk) begin
    if (rst_n && job_valid) begin
      int i;
      i = find_flight(job.queue, job.sq_index);
      if (i >= 0) flight[i].arrived = now;
    end
  end

  // Abort events of jobs in flight
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (flight[i]) begin
        if (abort[flight[i].job.queue] && !flight[i].aborted) begin
          flight[i].aborted = 1'b1;
          flight[i].abort_cycle = now;
        end
      end
    end
  end

  // Records
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      flight_t f;
      check(flight.size() > 0, "record with no job in flight");
      if (flight.size() > 0) begin
        f = flight.pop_front();
        handed++;
        inflight_per_queue[f.job.queue]--;
        records_checked++;
        check(done.queue == f.job.queue && done.sq_index == f.job.sq_index, $sformatf(
              "record of queue %0d index %0d, want queue %0d index %0d",
              done.queue,
              done.sq_index,
              f.job.queue,
              f.job.sq_index
              ));
        if (f.large_job) begin
          check_large_record(f);
        end else begin
          check(f.seq_done, $sformatf(
                "record of job %0d before the sequencer finished it", f.job.sq_index));
          check(done == f.seq_record, $sformatf(
                "record of ordinary job %0d changed on its way", f.job.sq_index));
          if (f.aborted && f.abort_cycle < f.entered_cycle) begin
            check(done.status == StAborted, $sformatf(
                  "job %0d entered the sequencer after its queue's abort and reports %0d",
                  f.job.sq_index,
                  done.status
                  ));
          end
        end
      end
    end
  end

  task automatic check_large_record(input flight_t f);
    status_e want;
    bit may_abort;
    longint unsigned ecc_want;
    large_records++;
    may_abort = 1'b0;
    if (f.check_status != StOk) begin
      want = f.check_status;
      check(f.issued == 0, $sformatf(
            "job %0d failed its checks but issued %0d steps", f.job.sq_index, f.issued));
    end else if (f.failed_step && (!f.aborted || (f.fail_cycle < f.abort_cycle))) begin
      want = f.fail_status;
    end else if (f.aborted && (!f.last_returned || (f.abort_cycle <= f.last_cycle))) begin
      want = StAborted;
    end else begin
      want = StOk;
      // An abort after the last step may or may not reach the record; the
      // queue reports such a record as ABORTED either way
      may_abort = f.aborted;
    end
    if (want == StOk && !may_abort) begin
      check(f.issued == f.steps.size(), $sformatf(
            "job %0d issued %0d of its %0d steps", f.job.sq_index, f.issued, f.steps.size()));
    end
    check((done.status == want) || (may_abort && done.status == StAborted), $sformatf(
          "large job %0d status %0d, want %0d", f.job.sq_index, done.status, want));
    check(done.tag == f.job.desc.tag, "large record tag");
    check(done.irq == f.job.desc.flags[DescFlagIrq], "large record irq flag");
    ecc_want = f.ecc_saturated ? 64'hFFFF_FFFF : f.ecc_sum;
    check(64'(done.ecc_count) == ecc_want, $sformatf(
          "large job %0d ecc count %0d, want %0d", f.job.sq_index, done.ecc_count, ecc_want));
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer model: takes one item per cycle, returns records in issue order
  // after a chosen latency. Items of an aborted queue finish as ABORTED unless
  // their error came first.
  typedef struct {
    step_job_t item;
    longint unsigned due;
    status_e status;
    bit error_first;
    logic [EccCountWidth-1:0] ecc;
    bit aborted;
  } seq_item_t;

  seq_item_t seq[$];
  bit presenting = 1'b0;
  int unsigned seq_latency_min = 3;
  int unsigned seq_latency_max = 20;
  int unsigned ordinary_error_pct = 10;
  int unsigned max_outstanding = 0;
  bit expect_next_cycle = 1'b0;

  // An abort raised relative to a chosen step record of a queue: delay 0
  // raises it in the cycle the record is taken, -1 one cycle before
  bit hook_armed = 1'b0;
  int unsigned hook_queue = 0;
  int unsigned hook_position = 0;
  int hook_delay = 0;
  bit hook_held = 1'b0;

  // Chosen outcomes of the steps of the next large job
  int fail_at = -1;
  status_e fail_status = StReadError;
  bit fail_error_first = 1'b0;
  int unsigned step_ecc_max = 3;
  bit step_ecc_huge = 1'b0;

  status_e error_statuses[4] = '{StReadError, StWriteError, StNoncanonical, StEccError};

  // Steps seen, checked against the reference and the barrier
  always @(posedge clk) begin
    if (rst_n && step_valid) begin
      int i;
      seq_item_t entry;
      i = find_flight(step.job.queue, step.job.sq_index);
      check(i >= 0, $sformatf(
            "item of queue %0d index %0d not in flight", step.job.queue, step.job.sq_index));
      entry.item = step;
      entry.due = now + 1 + $urandom_range(seq_latency_max, seq_latency_min);
      entry.aborted = 1'b0;
      entry.error_first = 1'b0;
      entry.status = StOk;
      if (i >= 0) begin
        // Every earlier job's record is out before a large job's first
        // step, and every later job waits for its record
        for (int e = 0; e < i; e++) begin
          check(!flight[e].large_job, $sformatf(
                "job %0d entered before large job %0d's record",
                step.job.sq_index,
                flight[e].job.sq_index
                ));
        end
        if (flight[i].large_job) begin
          check(step.step.internal, "large job passed without steps");
          check(i == 0, $sformatf(
                "step of job %0d with %0d earlier records pending", step.job.sq_index, i));
          check(flight[i].check_status == StOk, "step of a job that failed its checks");
          check(!flight[i].failed_step || now <= flight[i].fail_cycle, $sformatf(
                "step %0d of job %0d after a step's error", flight[i].issued, step.job.sq_index));
          check(!flight[i].aborted || now <= flight[i].abort_cycle, $sformatf(
                "step %0d of job %0d after its abort", flight[i].issued, step.job.sq_index));
          if (flight[i].issued < flight[i].steps.size()) begin
            check(step == flight[i].steps[flight[i].issued], $sformatf(
                  "job %0d step %0d: kind %0d a %h/%0d b %h/%0d r %h, want kind %0d a %h/%0d b %h/%0d r %h",
                  step.job.sq_index,
                  flight[i].issued,
                  step.step.kind,
                  step.job.desc.a_addr,
                  step.job.desc.a_len,
                  step.job.desc.b_addr,
                  step.job.desc.b_len,
                  step.job.desc.r_addr,
                  flight[i].steps[flight[i].issued].step.kind,
                  flight[i].steps[flight[i].issued].job.desc.a_addr,
                  flight[i].steps[flight[i].issued].job.desc.a_len,
                  flight[i].steps[flight[i].issued].job.desc.b_addr,
                  flight[i].steps[flight[i].issued].job.desc.b_len,
                  flight[i].steps[flight[i].issued].job.desc.r_addr
                  ));
            steps_checked++;
          end else begin
            check(
                1'b0, $sformatf(
                "job %0d issued more than its %0d steps", step.job.sq_index, flight[i].steps.size()
                ));
          end
          if (int'(flight[i].issued) == fail_at) begin
            entry.status = fail_status;
            entry.error_first = fail_error_first;
          end
          flight[i].issued++;
        end else begin
          flight[i].entered = 1'b1;
          flight[i].entered_cycle = now;
          if (expect_next_cycle) begin
            check(now == flight[i].arrived + 1, $sformatf(
                  "ordinary job %0d took %0d cycles to pass",
                  step.job.sq_index,
                  now - flight[i].arrived
                  ));
          end
          check(step.step == '0, "ordinary job with step fields");
          check(step.job == flight[i].job, "ordinary job changed on its way");
          if ($urandom_range(99) < ordinary_error_pct) begin
            entry.status = error_statuses[$urandom_range(3)];
          end
        end
      end
      entry.ecc = step_ecc_huge ? 32'hC000_0000 + $urandom_range(255) :
          32'($urandom_range(step_ecc_max));
      seq.push_back(entry);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_done_valid <= 1'b0;
      abort <= '0;
      presenting = 1'b0;
      seq.delete();
    end else begin
      // Records of ordinary jobs gain at most one cycle on the way back, so
      // one offered while no record waits for the queues is taken at once
      if (step_done_valid && !done_valid && !seq[0].item.step.internal) begin
        check(step_done_ready, $sformatf(
              "record of ordinary job %0d held back with no record waiting for the queues",
              step_done.sq_index
              ));
      end
      if (step_done_valid && step_done_ready) begin
        seq_item_t head;
        int i;
        head = seq.pop_front();
        presenting = 1'b0;
        i = find_flight(head.item.job.queue, head.item.job.sq_index);
        if (i >= 0 && head.item.step.internal) begin
          if (step_done.status != StOk && !flight[i].failed_step) begin
            flight[i].failed_step = 1'b1;
            flight[i].fail_status = step_done.status;
            flight[i].fail_cycle  = now;
          end
          if (head.item.step.last) begin
            flight[i].last_returned = 1'b1;
            flight[i].last_cycle = now;
          end
          flight[i].ecc_sum += step_done.ecc_count;
          if (flight[i].ecc_sum > 64'hFFFF_FFFF) flight[i].ecc_saturated = 1'b1;
        end else if (i >= 0) begin
          flight[i].seq_done   = 1'b1;
          flight[i].seq_record = step_done;
        end
      end
      foreach (seq[k]) begin
        if (seq_abort[seq[k].item.job.queue]) seq[k].aborted = 1'b1;
      end
      check(seq.size() <= JobSlots, $sformatf("%0d items in the sequencer", seq.size()));
      check_retire();
      if (seq.size() > max_outstanding) max_outstanding = seq.size();
      if (!presenting && seq.size() > 0 && now >= seq[0].due && !hook_fires_early()) begin
        job_done_t result;
        step_job_t head;
        int i;
        head = seq[0].item;
        i = find_flight(head.job.queue, head.job.sq_index);
        if (i >= 0 && head.step.internal) begin
          if (hook_armed && head.job.queue == queue_idx_t'(hook_queue) &&
              flight[i].presented == hook_position) begin
            hook_armed = 1'b0;
            if (!hook_held) begin
              abort_at[hook_queue] = now + longint'(hook_delay);
              abort_armed[hook_queue] = 1'b1;
            end
            hook_held = 1'b0;
          end
          flight[i].presented++;
        end
        result.queue = head.job.queue;
        result.sq_index = head.job.sq_index;
        result.tag = head.job.desc.tag;
        result.irq = head.step.internal ? 1'b0 : head.job.desc.flags[DescFlagIrq];
        result.ecc_count = seq[0].ecc;
        result.status = seq[0].status;
        if (seq[0].aborted && !(seq[0].error_first && seq[0].status != StOk)) begin
          result.status = StAborted;
        end
        step_done <= result;
        step_done_valid <= 1'b1;
        presenting = 1'b1;
      end else if (step_done_valid && step_done_ready) begin
        step_done_valid <= 1'b0;
      end
      // Aborts, held until the queue has no job in flight
      // A record taken at this edge keeps its queue's abort up for another
      // cycle, as the real queues do. The count may or may not have dropped
      // for that record yet, depending on which block runs first.
      for (int q = 0; q < NumQueues; q++) begin
        if (abort_armed[q] && now >= abort_at[q]) begin
          abort[q] <= 1'b1;
          abort_armed[q] = 1'b0;
        end else if (inflight_per_queue[q] == 0 &&
                     !(done_valid && done_ready && done.queue == queue_idx_t'(q))) begin
          abort[q] <= 1'b0;
        end
      end
    end
  end

  // After a step's error the steps still in the sequencer see their queue's
  // abort, and no queue sees one otherwise
  function automatic void check_retire();
    for (int q = 0; q < NumQueues; q++) begin
      bit failed_here, pending;
      failed_here = (flight.size() > 0) && flight[0].large_job && flight[0].failed_step &&
          (flight[0].job.queue == queue_idx_t'(q)) && (now > flight[0].fail_cycle);
      pending = 1'b0;
      foreach (seq[k]) begin
        if (seq[k].item.step.internal && seq[k].item.job.queue == queue_idx_t'(q)) pending = 1'b1;
      end
      if (failed_here && pending) begin
        check(seq_abort[q], $sformatf("queue %0d not aborted in the sequencer after a step error", q
              ));
      end
      if (seq_abort[q] && !abort_past[q]) begin
        check(failed_here, $sformatf("queue %0d aborted in the sequencer with no step error", q));
      end
    end
  endfunction

  // A hook with delay -1 raises the abort and holds the record back a cycle
  function automatic bit hook_fires_early();
    int i;
    if (!hook_armed || hook_held || hook_delay >= 0 || seq.size() == 0) return 1'b0;
    if (now < seq[0].due || !seq[0].item.step.internal) return 1'b0;
    if (seq[0].item.job.queue != queue_idx_t'(hook_queue)) return 1'b0;
    i = find_flight(seq[0].item.job.queue, seq[0].item.job.sq_index);
    if (i < 0 || flight[i].presented != hook_position) return 1'b0;
    abort_at[hook_queue] = now;
    abort_armed[hook_queue] = 1'b1;
    hook_held = 1'b1;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  function automatic longint unsigned rand_addr(input int unsigned align_log2);
    longint unsigned addr;
    addr = {$urandom(), $urandom()} % AddrSpan;
    return addr & ~((64'h1 << align_log2) - 1);
  endfunction

  function automatic desc_t large_desc(input opcode_e op, input int unsigned split);
    desc_t d;
    longint unsigned n;
    d = '0;
    d.opcode = op;
    d.log_n = 8'(MaxLogN + split);
    n = 64'h1 << d.log_n;
    d.flags[DescFlagIrq] = $urandom_range(1);
    d.tag = $urandom();
    d.scratch_addr = rand_addr(6);
    d.a_addr = rand_addr(3);
    d.r_addr = rand_addr(3);
    if (op == OpIntMul) begin
      d.digit_bits = 8'($urandom_range(b_max(d.log_n), 8));
      d.a_len = 32'($urandom_range(64'(d.digit_bits) * n / 16, 1));
      d.b_len = 32'($urandom_range(64'(d.digit_bits) * n / 16, 1));
      d.b_addr = rand_addr(0);
      d.a_addr = rand_addr(0);
      d.r_addr = rand_addr(0);
    end else if (op == OpPolyCyclic || op == OpPolyNegacyclic) begin
      d.a_len  = 32'(8 * $urandom_range(n, 1));
      d.b_len  = 32'(8 * $urandom_range(n, 1));
      d.b_addr = rand_addr(3);
    end else begin
      d.a_len = 32'(8 * $urandom_range(n, 1));
    end
    return d;
  endfunction

  function automatic desc_t small_desc();
    desc_t d;
    d = '0;
    d.opcode = 8'($urandom_range(5, 1));
    d.log_n = 8'($urandom_range(MaxLogN, MinLogN));
    d.flags[DescFlagIrq] = $urandom_range(1);
    d.tag = $urandom();
    d.a_addr = rand_addr(3);
    d.a_len = 32'(8 * $urandom_range(64, 1));
    d.r_addr = rand_addr(3);
    if (d.opcode != OpNttForward && d.opcode != OpNttInverse) begin
      d.b_addr = rand_addr(3);
      d.b_len  = 32'(8 * $urandom_range(64, 1));
    end
    if (d.opcode == OpIntMul) d.digit_bits = 8'(16);
    return d;
  endfunction

  // Hands one job over once the queues have room for it
  task automatic submit_job(input int unsigned q, input desc_t d, input bit desc_error = 1'b0,
                            input bit fetch_aborted = 1'b0);
    flight_t f;
    job_t j;
    // Inputs change at the falling edge, so back-to-back calls give
    // back-to-back jobs
    if (clk) @(negedge clk);
    while ((flight.size() >= JobSlots) || abort[q] || abort_armed[q]) @(negedge clk);
    j = '0;
    j.queue = queue_idx_t'(q);
    j.sq_index = next_index[q];
    next_index[q]++;
    j.desc_error = desc_error;
    j.fetch_aborted = fetch_aborted;
    j.desc = desc_error ? '0 : d;
    f.steps = {};
    f.issued = 0;
    f.aborted = 1'b0;
    f.abort_cycle = 0;
    f.failed_step = 1'b0;
    f.fail_status = StOk;
    f.fail_cycle = 0;
    f.last_returned = 1'b0;
    f.last_cycle = 0;
    f.ecc_saturated = 1'b0;
    f.ecc_sum = 0;
    f.seq_done = 1'b0;
    f.seq_record = '0;
    f.entered = 1'b0;
    f.entered_cycle = 0;
    f.presented = 0;
    f.job = j;
    f.large_job = is_large(j);
    f.check_status = f.large_job ? large_check(j.desc) : StOk;
    if (f.large_job) ref_steps(j, f.steps);
    f.arrived = now;
    flight.push_back(f);
    inflight_per_queue[q]++;
    submitted++;
    job_valid = 1'b1;
    job = j;
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic wait_quiet(input int unsigned limit = 200000);
    longint unsigned start;
    start = now;
    while ((flight.size() != 0 || seq.size() != 0) && (now - start < limit)) @(posedge clk);
    foreach (flight[i]) begin
      $display("fstep: in flight: queue %0d index %0d large %0d issued %0d entered %0d done %0d",
               flight[i].job.queue, flight[i].job.sq_index, flight[i].large_job, flight[i].issued,
               flight[i].entered, flight[i].seq_done);
    end
    check(flight.size() == 0, $sformatf("%0d jobs still in flight", flight.size()));
    repeat (3) @(posedge clk);
    check(!done_valid, "record with no job in flight");
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic opcode_e opcode_of(input int unsigned index);
    opcode_e ops[5] = '{OpIntMul, OpPolyCyclic, OpPolyNegacyclic, OpNttForward, OpNttInverse};
    return ops[index];
  endfunction

  function automatic int unsigned step_count(input opcode_e op, input int unsigned split);
    int unsigned segments = 1 << split;
    case (op)
      OpIntMul: return segments + 4;
      OpPolyCyclic, OpPolyNegacyclic: return segments + 3;
      default: return segments + 2;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // Every job type at both sizes, alone, every step compared
  task automatic test_job_types();
    $display("fstep: job types");
    for (int unsigned split = 1; split <= 2; split++) begin
      for (int unsigned op = 0; op < 5; op++) begin
        repeat (3) begin
          submit_job($urandom_range(NumQueues - 1), large_desc(opcode_of(op), split));
          wait_quiet();
        end
      end
    end
  endtask

  // Ordinary jobs reach the sequencer in the cycle after they arrive
  task automatic test_pass_through();
    $display("fstep: pass-through");
    expect_next_cycle = 1'b1;
    repeat (20) begin
      submit_job($urandom_range(NumQueues - 1), small_desc());
      wait_quiet();
    end
    // Back to back while nothing is held
    repeat (4) submit_job($urandom_range(NumQueues - 1), small_desc());
    wait_quiet();
    expect_next_cycle = 1'b0;
  endtask

  // Ordinary jobs around large ones, with records in order
  task automatic test_mixed_order();
    $display("fstep: ordinary jobs around large ones");
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned ahead, behind;
      ahead  = $urandom_range(3);
      behind = $urandom_range(3);
      repeat (ahead) submit_job($urandom_range(NumQueues - 1), small_desc());
      submit_job($urandom_range(NumQueues - 1), large_desc(
                 opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      repeat (behind) submit_job($urandom_range(NumQueues - 1), small_desc());
      if (round % 3 == 2) wait_quiet();
    end
    wait_quiet();
  endtask

  // Two large jobs back to back, the second held behind the first, and
  // ordinary jobs that are slow in the sequencer in front
  task automatic test_barrier();
    $display("fstep: barrier");
    seq_latency_min = 30;
    seq_latency_max = 60;
    repeat (4) begin
      repeat (2) submit_job(0, small_desc());
      submit_job(1, large_desc(opcode_of($urandom_range(4)), 2));
      submit_job(2, large_desc(opcode_of($urandom_range(4)), 1));
      submit_job(3, small_desc());
      wait_quiet();
    end
    seq_latency_min = 3;
    seq_latency_max = 20;
  endtask

  // An error returned by each step position of each job type
  task automatic test_step_errors();
    $display("fstep: step errors");
    for (int unsigned split = 1; split <= 2; split++) begin
      for (int unsigned op = 0; op < 5; op++) begin
        for (
            int unsigned position = 0; position < step_count(opcode_of(op), split); position++
        ) begin
          fail_at = position;
          fail_status = error_statuses[$urandom_range(3)];
          submit_job($urandom_range(NumQueues - 1), large_desc(opcode_of(op), split));
          if ($urandom_range(1)) submit_job($urandom_range(NumQueues - 1), small_desc());
          wait_quiet();
        end
      end
    end
    fail_at = -1;
  endtask

  // Raises a queue's abort after the given number of cycles
  task automatic abort_after(input int unsigned q, input int unsigned cycles);
    abort_at[q] = now + cycles;
    abort_armed[q] = 1'b1;
  endtask

  // Raises a queue's abort relative to the record of its large job's step at
  // the given position, and waits for the job to finish
  task automatic abort_at_step(input int unsigned q, input int unsigned position, input int delay);
    hook_queue = q;
    hook_position = position;
    hook_delay = delay;
    hook_held = 1'b0;
    hook_armed = 1'b1;
    wait_quiet();
    check(!hook_armed, $sformatf("abort hook at step %0d never fired", position));
    hook_armed = 1'b0;
  endtask

  task automatic test_aborts();
    $display("fstep: aborts");
    // Before the first step, while earlier jobs hold the barrier
    seq_latency_min = 40;
    seq_latency_max = 60;
    repeat (6) begin
      submit_job(1, small_desc());
      submit_job(0, large_desc(opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      submit_job(0, small_desc());
      abort_after(0, $urandom_range(20, 1));
      wait_quiet();
    end
    // While the checks run, with nothing ahead
    repeat (4) begin
      submit_job(0, large_desc(opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      abort_after(0, $urandom_range(2));
      wait_quiet();
    end
    seq_latency_min = 3;
    seq_latency_max = 20;
    // During the steps, at a random time, with jobs of the queue held behind
    repeat (20) begin
      submit_job(2, large_desc(opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      submit_job(2, small_desc());
      submit_job(3, small_desc());
      abort_after(2, $urandom_range(120, 5));
      wait_quiet();
    end
    // During the retire after an error
    seq_latency_min = 20;
    seq_latency_max = 40;
    repeat (10) begin
      fail_at = $urandom_range(2);
      fail_status = error_statuses[$urandom_range(3)];
      submit_job(1, large_desc(opcode_of($urandom_range(4)), 2));
      submit_job(1, small_desc());
      abort_at_step(1, fail_at, $urandom_range(6, 1));
    end
    // An error that the sequencer saw before the abort, returned after it
    repeat (6) begin
      fail_at = 2;
      fail_status = error_statuses[$urandom_range(3)];
      fail_error_first = 1'b1;
      submit_job(3, large_desc(opcode_of($urandom_range(4)), 1));
      abort_at_step(3, 0, 2);
    end
    fail_at = -1;
    fail_error_first = 1'b0;
    seq_latency_min = 3;
    seq_latency_max = 20;
    // Racing the last step's record: a cycle before it, in its cycle, after it
    for (int delay = -1; delay <= 2; delay++) begin
      for (int unsigned op = 0; op < 5; op++) begin
        submit_job(0, large_desc(opcode_of(op), 1 + op % 2));
        submit_job(0, small_desc());
        abort_at_step(0, step_count(opcode_of(op), 1 + op % 2) - 1, delay);
      end
    end
  endtask

  // Large jobs that fail their checks complete in place with no step
  task automatic test_failed_checks();
    desc_t d;
    $display("fstep: failed checks");
    for (int unsigned kind = 0; kind < 10; kind++) begin
      submit_job(0, small_desc());
      d = large_desc(opcode_of(kind % 5), 1 + kind % 2);
      unique case (kind)
        0: d.digit_bits = 8'(b_max(d.log_n) + 1);
        1: d.scratch_addr = d.scratch_addr | 64'h20;
        2: d.scratch_addr = (64'h1 << AxiAddrWidth) - (64'h8 << d.log_n);
        3: d.b_len = 32'(8 * (64'h1 << d.log_n) + 8);
        4: d.b_addr = 64'h40;
        5: d.opcode = 8'd9;
        6: d.reserved = 128'h1;
        7: d.r_addr = (64'h1 << AxiAddrWidth) - 8;
        8: d.scratch_addr = d.scratch_addr | 64'h8;
        default: d.a_len = 32'(8 * (64'h1 << d.log_n) + 8);
      endcase
      submit_job(1, d);
      check(large_check(d) != StOk, $sformatf("failed-check case %0d is legal", kind));
      submit_job(2, small_desc());
      wait_quiet();
    end
    // Legal edges: scratch at address zero and scratch ending at the top
    d = large_desc(OpPolyNegacyclic, 2);
    d.scratch_addr = 0;
    submit_job(3, d);
    d = large_desc(OpNttInverse, 2);
    d.scratch_addr = (64'h1 << AxiAddrWidth) - (64'h8 << d.log_n);
    submit_job(3, d);
    check(large_check(d) == StOk, "scratch ending at the top is legal");
    wait_quiet();
    // Sizes and jobs that are not large pass through
    d = large_desc(OpPolyCyclic, 2);
    d.log_n = 8'(MaxLogN + 3);
    submit_job(0, d);
    submit_job(1, large_desc(OpNttForward, 1), 1'b0, 1'b1);
    submit_job(2, large_desc(OpNttForward, 1), 1'b1, 1'b0);
    wait_quiet();
  endtask

  // Counts of corrected errors add up, and saturate
  task automatic test_ecc_counts();
    $display("fstep: corrected counts");
    step_ecc_max = 1000;
    repeat (6) begin
      submit_job($urandom_range(NumQueues - 1), large_desc(
                 opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      wait_quiet();
    end
    step_ecc_huge = 1'b1;
    repeat (3) begin
      submit_job($urandom_range(NumQueues - 1), large_desc(OpIntMul, 2));
      wait_quiet();
    end
    step_ecc_huge = 1'b0;
    step_ecc_max  = 3;
  endtask

  // Slow and stalling record acceptance
  task automatic test_back_pressure();
    $display("fstep: back-pressure on records");
    done_ready_pct = 20;
    repeat (10) begin
      repeat ($urandom_range(3)) submit_job($urandom_range(NumQueues - 1), small_desc());
      submit_job($urandom_range(NumQueues - 1), large_desc(
                 opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      repeat ($urandom_range(3)) submit_job($urandom_range(NumQueues - 1), small_desc());
    end
    wait_quiet();
    done_ready_pct = 0;
    repeat (4) submit_job(0, small_desc());
    repeat (200) @(posedge clk);
    done_ready_pct = 100;
    wait_quiet();
    done_ready_pct = 100;
  endtask

  // Random mix of everything, with short sequencer latencies
  task automatic test_random();
    $display("fstep: random mix");
    seq_latency_min = 1;
    seq_latency_max = 8;
    done_ready_pct  = 70;
    repeat (300) begin
      int unsigned pick;
      pick = $urandom_range(99);
      fail_at = ($urandom_range(9) == 0) ? $urandom_range(7) : -1;
      fail_status = error_statuses[$urandom_range(3)];
      if (pick < 55) begin
        submit_job($urandom_range(NumQueues - 1), small_desc());
      end else if (pick < 95) begin
        submit_job($urandom_range(NumQueues - 1), large_desc(
                   opcode_of($urandom_range(4)), $urandom_range(2, 1)));
      end else begin
        abort_after($urandom_range(NumQueues - 1), $urandom_range(30));
      end
    end
    wait_quiet();
    fail_at = -1;
    seq_latency_min = 3;
    seq_latency_max = 20;
    done_ready_pct = 100;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    job_valid = 1'b0;
    job = '0;
    step_done = '0;
    for (int q = 0; q < NumQueues; q++) begin
      next_index[q] = ring_idx_t'($urandom());
      inflight_per_queue[q] = 0;
    end
    apply_reset();

    test_job_types();
    test_pass_through();
    test_mixed_order();
    test_barrier();
    test_step_errors();
    test_aborts();
    test_failed_checks();
    test_ecc_counts();
    test_back_pressure();
    test_random();

    check(max_outstanding == JobSlots, $sformatf(
          "at most %0d items reached the sequencer", max_outstanding));
    $display(
        "fstep: MaxLogN %0d, %0d jobs, %0d records (%0d large), %0d steps compared in %0d cycles",
        MaxLogN, submitted, records_checked, large_records, steps_checked, now);
    $display("fstep: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(64'd10 * TimeoutCycles);
    $error("fstep: timeout");
    $display("fstep: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
