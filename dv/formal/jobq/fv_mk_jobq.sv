// Proof harness of mk_jobq: one completion per accepted descriptor, in order per queue

`include "mk_assert.svh"

// The host, the DMA and the sequencer are free inputs, made legal by
// construction. Every accepted descriptor is given a tag that names its
// queue, its ring index and its number among the queue's acceptances, and
// the DMA returns it in the descriptor. The sequencer model hands each job
// back in order with a free status, and a completion is either a record
// write or a job retired in the ERROR state. The acceptance and retire
// events and the queues' in-flight counts are read inside the unit.
module fv_mk_jobq
  import mk_pkg::*;
#(
    // Largest ring size the host may program, as log2 of the entries
    parameter int unsigned MaxRingLog = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Host register writes
    input  logic                     host_valid_i,
    input  logic [QueueIdxWidth-1:0] host_queue_i,
    input  logic [              3:0] host_reg_i,
    input  logic [AxilDataWidth-1:0] host_data_i,
    input  logic                     host_bready_i,
    // Descriptor reads
    input  logic                     desc_req_ready_i,
    input  logic                     desc_rsp_valid_i,
    input  logic                     desc_rsp_error_i,
    // Sequencer
    input  logic                     done_valid_i,
    input  logic [              3:0] done_status_i,
    input  logic                     done_irq_i,
    // Record writes
    input  logic                     cpl_req_ready_i,
    input  logic                     cpl_rsp_valid_i,
    input  logic                     cpl_rsp_error_i,
    // Completions seen, per queue
    output logic [    NumQueues-1:0] completed_o
);

  // A queue holds at most JobSlots + 1 open jobs, so four bits of
  // acceptance number tell them apart
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned Slots = JobSlots;
  localparam int unsigned SlotIdxWidth = $clog2(Slots);
  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [QueueIdxWidth-1:0] queue_t;
  typedef logic [RingIdxWidth-1:0] index_t;
  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;

  typedef logic [1:0] ptr_t;

  // An entry of the unit's descriptor read list
  typedef struct packed {
    queue_t ring;
    index_t index;
  } fetch_t;

  // The descriptor tag of one acceptance
  typedef struct packed {
    logic [31-QueueIdxWidth-RingIdxWidth-SeqWidth:0] zero;
    queue_t                                          queue;
    index_t                                          index;
    seq_t                                            seq;
  } tag_t;

  // Host writes, queue registers only
  logic [AxilAddrWidth-1:0] host_addr;
  logic [5:0] host_offset;
  logic [AxilDataWidth-1:0] host_data;

  assign host_offset = {host_reg_i, 2'b00};
  assign host_addr   = QueueBase + AxilAddrWidth'({host_queue_i, host_offset});

  always_comb begin
    host_data = host_data_i;
    if (host_offset == QregSqSize || host_offset == QregCqSize) begin
      host_data = AxilDataWidth'(host_data_i[RingLogSizeWidth-1:0] % (MaxRingLog + 1));
    end
  end

  // Device under test
  logic                      desc_req_valid;
  logic                      desc_rsp_valid;
  desc_t                     desc_rsp_data;
  logic                      cpl_req_valid;
  cpl_t                      cpl_req_data;
  logic                      cpl_rsp_valid;
  logic                      job_valid;
  job_t                      job;
  logic                      done_valid;
  logic                      done_ready;
  job_done_t                 done;
  logic      [NumQueues-1:0] abort;

  /* verilator lint_off PINCONNECTEMPTY */
  mk_jobq u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (host_addr),
      .s_axil_awprot_i ('0),
      .s_axil_awvalid_i(host_valid_i),
      .s_axil_awready_o(),
      .s_axil_wdata_i  (host_data),
      .s_axil_wstrb_i  ('1),
      .s_axil_wvalid_i (host_valid_i),
      .s_axil_wready_o (),
      .s_axil_bresp_o  (),
      .s_axil_bvalid_o (),
      .s_axil_bready_i (host_bready_i),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (),
      .s_axil_rvalid_o (),
      .s_axil_rready_i (1'b1),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_ready_i(desc_req_ready_i),
      .desc_req_addr_o (),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_data_i (desc_rsp_data),
      .desc_rsp_error_i(desc_rsp_error_i),
      .cpl_req_valid_o (cpl_req_valid),
      .cpl_req_ready_i (cpl_req_ready_i),
      .cpl_req_addr_o  (),
      .cpl_req_data_o  (cpl_req_data),
      .cpl_rsp_valid_i (cpl_rsp_valid),
      .cpl_rsp_error_i (cpl_rsp_error_i),
      .job_valid_o     (job_valid),
      .job_o           (job),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .abort_o         (abort),
      .ecc_corrected_i ('0),
      .irq_o           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Acceptances, numbered per queue
  logic accept;
  queue_t accept_queue;
  index_t accept_index;
  seq_t [NumQueues-1:0] accepted_q;
  seq_t [NumQueues-1:0] completed_q;

  assign accept = u_dut.take_job;
  assign accept_queue = u_dut.chosen;
  assign accept_index = u_dut.fetch_index[u_dut.chosen];

  // Descriptor reads: the tag of every acceptance waits here until its
  // descriptor returns, and a response needs a request already taken
  tag_t        [Slots-1:0] fetch_tag_q;
  slot_t                   fetch_rd_q;
  slot_t                   fetch_wr_q;
  slot_count_t             fetch_count_q;
  slot_count_t             fetch_sent_q;
  logic                    fetch_send;

  assign fetch_send = desc_req_valid && desc_req_ready_i;
  assign desc_rsp_valid = desc_rsp_valid_i && (fetch_sent_q != '0);

  always_comb begin
    desc_rsp_data     = '0;
    desc_rsp_data.tag = fetch_tag_q[fetch_rd_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_tag_q   <= '0;
      fetch_rd_q    <= '0;
      fetch_wr_q    <= '0;
      fetch_count_q <= '0;
      fetch_sent_q  <= '0;
      accepted_q    <= '0;
    end else begin
      if (accept) begin
        fetch_tag_q[fetch_wr_q] <= '{
            zero: '0,
            queue: accept_queue,
            index: accept_index,
            seq: accepted_q[accept_queue]
        };
        fetch_wr_q <= fetch_wr_q + 1'b1;
        accepted_q[accept_queue] <= accepted_q[accept_queue] + 1'b1;
      end
      if (desc_rsp_valid) begin
        fetch_rd_q <= fetch_rd_q + 1'b1;
      end
      fetch_count_q <= fetch_count_q + slot_count_t'(accept) - slot_count_t'(desc_rsp_valid);
      fetch_sent_q  <= fetch_sent_q + slot_count_t'(fetch_send) - slot_count_t'(desc_rsp_valid);
    end
  end

  // Sequencer: jobs come back in the order they were handed over
  tag_t        [Slots-1:0] job_tag_q;
  slot_t                   job_rd_q;
  slot_t                   job_wr_q;
  slot_count_t             job_count_q;
  tag_t                    job_tag;
  tag_t                    done_tag;
  logic                    done_take;

  assign job_tag = tag_t'(job.desc.tag);
  assign done_tag = job_tag_q[job_rd_q];
  assign done_valid = done_valid_i && (job_count_q != '0);
  assign done_take = done_valid && done_ready;

  always_comb begin
    done           = '0;
    done.queue     = done_tag.queue;
    done.sq_index  = done_tag.index;
    done.tag       = 32'(done_tag);
    done.irq       = done_irq_i;
    done.status    = status_e'((done_status_i > 4'(StAborted)) ? 4'(StAborted) : done_status_i);
    done.ecc_count = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_tag_q   <= '0;
      job_rd_q    <= '0;
      job_wr_q    <= '0;
      job_count_q <= '0;
    end else begin
      if (job_valid) begin
        job_tag_q[job_wr_q] <= job_tag;
        job_wr_q <= job_wr_q + 1'b1;
      end
      if (done_take) begin
        job_rd_q <= job_rd_q + 1'b1;
      end
      job_count_q <= job_count_q + slot_count_t'(job_valid) - slot_count_t'(done_take);
    end
  end

  // Record writes, answered in order
  logic        cpl_send;
  tag_t        cpl_tag;
  slot_count_t cpl_sent_q;

  assign cpl_send = cpl_req_valid && cpl_req_ready_i;
  assign cpl_tag = tag_t'(cpl_req_data.tag);
  assign cpl_rsp_valid = cpl_rsp_valid_i && (cpl_sent_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_sent_q <= '0;
    end else begin
      cpl_sent_q <= cpl_sent_q + slot_count_t'(cpl_send) - slot_count_t'(cpl_rsp_valid);
    end
  end

  // Completions per queue: a record sent, or a job retired in the ERROR state
  logic   [NumQueues-1:0]                retire;
  tag_t   [NumQueues-1:0]                retire_tag;
  logic   [NumQueues-1:0]                record_sent;
  logic   [NumQueues-1:0]                record_waiting;
  logic   [NumQueues-1:0]                in_order;
  logic   [NumQueues-1:0]                none_lost;

  // Views of each queue's slot and counts inside the unit
  logic   [NumQueues-1:0]                slot_valid;
  tag_t   [NumQueues-1:0]                slot_tag;
  index_t [NumQueues-1:0]                slot_index;
  queue_t [NumQueues-1:0]                slot_queue;
  logic   [NumQueues-1:0]                outstanding;
  logic   [NumQueues-1:0][JobIdxWidth:0] inflight;
  queue_t [NumQueues-1:0]                response_entry;

  for (genvar i = 0; i < NumQueues; i++) begin : g_response_entry
    logic [QueueIdxWidth+RingIdxWidth+8:0] entry;
    assign entry = u_dut.u_response.g_ring.mem_q[ptr_t'(u_dut.u_response.g_ring.rd_ptr_q+ptr_t'(i))];
    assign response_entry[i] = entry[RingIdxWidth+9+:QueueIdxWidth];
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    tag_t complete_tag;
    seq_t open_jobs;
    seq_t held_jobs;

    assign slot_valid[q] = u_dut.g_queue[q].u_queue.slot_valid_q;
    assign slot_tag[q] = tag_t'(u_dut.g_queue[q].u_queue.slot_q.tag);
    assign slot_index[q] = u_dut.g_queue[q].u_queue.slot_q.sq_index;
    assign slot_queue[q] = u_dut.g_queue[q].u_queue.slot_q.queue;
    assign outstanding[q] = u_dut.g_queue[q].u_queue.outstanding_q;
    assign inflight[q] = u_dut.g_queue[q].u_queue.inflight_q;

    assign retire[q] = u_dut.g_queue[q].u_queue.retire;
    assign retire_tag[q] = tag_t'(u_dut.g_queue[q].u_queue.slot_q.tag);
    assign record_sent[q] = cpl_send && (cpl_tag.queue == queue_t'(q));
    assign record_waiting[q] = cpl_req_valid && (cpl_tag.queue == queue_t'(q));
    assign completed_o[q] = retire[q] || record_sent[q];
    assign complete_tag = retire[q] ? retire_tag[q] : cpl_tag;

    // The next completion of the queue is its oldest open acceptance
    assign in_order[q] = !completed_o[q] || (complete_tag.zero == '0
                       && complete_tag.queue == queue_t'(q) && complete_tag.seq == completed_q[q]
                       && complete_tag.seq != accepted_q[q]
                       && (retire[q] || cpl_req_data.sq_index == complete_tag.index));

    // Accepted and not yet completed, as the harness and the unit count them
    assign open_jobs = accepted_q[q] - completed_q[q];
    assign held_jobs = seq_t'(u_dut.g_queue[q].u_queue.inflight_q) + seq_t'(record_waiting[q]);
    assign none_lost[q] = (open_jobs == held_jobs);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        completed_q[q] <= '0;
      end else if (completed_o[q]) begin
        completed_q[q] <= completed_q[q] + 1'b1;
      end
    end
  end

  // Checks as plain expressions
  logic job_matches;
  logic completion_order;
  logic nothing_lost;
  logic model_room;

  assign job_matches = !job_valid || (job_tag.zero == '0 && job.queue == job_tag.queue
                     && job.sq_index == job_tag.index);
  assign completion_order = &in_order;
  assign nothing_lost = &none_lost;
  assign model_room = 32'(fetch_count_q) <= Slots && 32'(job_count_q) <= Slots
                    && 32'(cpl_sent_q) <= NumQueues && fetch_sent_q <= fetch_count_q
                    && !(accept && 32'(fetch_count_q) == Slots && !desc_rsp_valid)
                    && !(job_valid && 32'(job_count_q) == Slots && !done_take);

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Host writes that cannot change what the checks see are left out. A base
  // address write clears the ring pointers as rewriting the size does, and
  // the base, interrupt and read-only registers feed only outputs the harness
  // leaves open. Data bits that no kept register uses are zero, and the
  // write response is taken at once, since a host that waits is the same as
  // a later write.
  localparam logic [AxilDataWidth-1:0] HostDataUsed = 32'h0000_0F03;

  always_comb begin
    assume (host_bready_i);
    if (host_valid_i) begin
      assume (host_offset inside {QregSqSize, QregSqTail, QregCqSize, QregCqHead, QregControl,
                                  QregAbort});
      assume ((host_data_i & ~HostDataUsed) == '0);
    end
  end

  // Immediate assertions check the state of their own cycle, so an induction
  // of depth k assumes them in k whole cycles. A clocked assertion samples
  // the cycle before and would leave the first cycle of the step free.
  always_comb begin
    if (rst_ni) begin
      JobMatches : assert (job_matches);
      CompletionOrder : assert (completion_order);
      NothingLost : assert (nothing_lost);
      ModelRoom : assert (model_room);
    end
  end

`ifndef FV_JOBQ_BOUNDED
  // Strengthening invariants for the induction proof. Every open job sits
  // in exactly one place, and the places in age order are: the record being
  // sent, the queue's completion slot, the unit's record wait buffer, the
  // sequencer model, the job register of the unit, the descriptor reads. Per
  // queue, the jobs met in that order carry consecutive numbers from the
  // next completion on.
  logic                        pipeline_ok;
  seq_t        [NumQueues-1:0] next_seq;
  slot_count_t [NumQueues-1:0] held_count;
  logic        [NumQueues-1:0] response_ring;
  slot_count_t [NumQueues-1:0] response_per_queue;
  logic                        fifos_ok;
  fetch_t                      fetch_entry;
  job_done_t                   wait_entry;

  function automatic logic tag_ok(input tag_t tag, input seq_t seq);
    return tag.zero == '0 && tag.seq == seq;
  endfunction

  always_comb begin
    tag_t tag;
    pipeline_ok = 1'b1;
    next_seq = completed_q;
    held_count = '0;
    if (cpl_req_valid) begin
      pipeline_ok &= tag_ok(
          cpl_tag, next_seq[cpl_tag.queue]
      ) && cpl_req_data.sq_index == cpl_tag.index;
      next_seq[cpl_tag.queue] += 1'b1;
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (slot_valid[q]) begin
        tag = slot_tag[q];
        pipeline_ok &= tag_ok(
            tag, next_seq[q]
        ) && tag.queue == queue_t'(q) && slot_index[q] == tag.index && slot_queue[q] == queue_t'(q);
        next_seq[q] += 1'b1;
        held_count[q] += 1'b1;
      end
    end
    for (int i = 0; i < u_dut.WaitDepth; i++) begin
      wait_entry = u_dut.u_done_wait.g_shift.entry_q[i];
      if (i < int'(u_dut.u_done_wait.count_q)) begin
        tag = tag_t'(wait_entry.tag);
        pipeline_ok &= tag_ok(
            tag, next_seq[tag.queue]
        ) && wait_entry.queue == tag.queue && wait_entry.sq_index == tag.index;
        next_seq[tag.queue] += 1'b1;
        held_count[tag.queue] += 1'b1;
      end
    end
    for (int i = 0; i < Slots; i++) begin
      if (i < int'(job_count_q)) begin
        tag = job_tag_q[slot_t'(job_rd_q+slot_t'(i))];
        pipeline_ok &= tag_ok(tag, next_seq[tag.queue]);
        next_seq[tag.queue] += 1'b1;
        held_count[tag.queue] += 1'b1;
      end
    end
    if (job_valid) begin
      pipeline_ok &= tag_ok(job_tag, next_seq[job_tag.queue]);
      next_seq[job_tag.queue] += 1'b1;
      held_count[job_tag.queue] += 1'b1;
    end
    for (int i = 0; i < Slots; i++) begin
      if (i < int'(fetch_count_q)) begin
        tag = fetch_tag_q[slot_t'(fetch_rd_q+slot_t'(i))];
        pipeline_ok &= tag_ok(tag, next_seq[tag.queue]);
        next_seq[tag.queue] += 1'b1;
        held_count[tag.queue] += 1'b1;
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      pipeline_ok &= next_seq[q] == accepted_q[q] && held_count[q] == slot_count_t'(inflight[q]);
    end
  end

  // The unit's descriptor reads, its record responses and the model's lists
  always_comb begin
    tag_t tag;
    fifos_ok = ptr_t'(fetch_wr_q - fetch_rd_q) == ptr_t'(fetch_count_q)
             && ptr_t'(job_wr_q - job_rd_q) == ptr_t'(job_count_q)
             && 32'(fetch_count_q) <= Slots && 32'(job_count_q) <= Slots
             && fetch_sent_q <= fetch_count_q
             && u_dut.u_fetch.count_q == fetch_sent_q
             && slot_count_t'(fetch_count_q - fetch_sent_q) == slot_count_t'(desc_req_valid)
             && ptr_t'(u_dut.u_fetch.g_ring.wr_ptr_q - u_dut.u_fetch.g_ring.rd_ptr_q)
                == ptr_t'(u_dut.u_fetch.count_q)
             && ptr_t'(u_dut.u_response.g_ring.wr_ptr_q - u_dut.u_response.g_ring.rd_ptr_q)
                == ptr_t'(u_dut.u_response.count_q)
             && u_dut.u_response.count_q == cpl_sent_q + slot_count_t'(cpl_req_valid)
             && 32'(u_dut.u_response.count_q) <= NumQueues
             && 32'(u_dut.total_inflight) <= Slots
             && 32'(u_dut.u_done_wait.count_q) <= u_dut.WaitDepth
             && (!u_dut.done_ready_q || 32'(u_dut.u_done_wait.count_q) < u_dut.WaitDepth);
    for (int i = 0; i < Slots; i++) begin
      tag = fetch_tag_q[slot_t'(fetch_rd_q+slot_t'(i))];
      fetch_entry = fetch_t'(u_dut.u_fetch.g_ring.mem_q[ptr_t'(u_dut.u_fetch.g_ring.rd_ptr_q+ptr_t'(i))]);
      if (i < int'(fetch_sent_q)) begin
        fifos_ok &= fetch_entry.ring == tag.queue && fetch_entry.index == tag.index;
      end else if (i == int'(fetch_sent_q) && desc_req_valid) begin
        fifos_ok &= u_dut.desc_queue_q == tag.queue && u_dut.desc_index_q == tag.index;
      end
    end
    response_per_queue = '0;
    for (int i = 0; i < NumQueues; i++) begin
      if (i < int'(u_dut.u_response.count_q)) begin
        response_per_queue[response_entry[i]] += 1'b1;
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      fifos_ok &= response_per_queue[q] == slot_count_t'(outstanding[q]);
    end
    if (cpl_req_valid) begin
      fifos_ok &= u_dut.record_rr_q == cpl_tag.queue && outstanding[cpl_tag.queue]
                && u_dut.u_response.count_q != '0
                && response_entry[ptr_t'(u_dut.u_response.count_q - 1'b1)] == cpl_tag.queue;
    end
  end

  always_comb begin
    if (rst_ni) begin
      InvPipeline : assert (pipeline_ok);
      InvLists : assert (fifos_ok);
    end
  end
`endif

  // Reachability: a second completion of every queue, a record written
  // after an abort, a retired job and an error response of each kind
  logic desc_error_seen_q;
  logic record_error_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_error_seen_q   <= 1'b0;
      record_error_seen_q <= 1'b0;
    end else begin
      desc_error_seen_q   <= desc_error_seen_q || (desc_rsp_valid && desc_rsp_error_i);
      record_error_seen_q <= record_error_seen_q || (cpl_rsp_valid && cpl_rsp_error_i);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (completed_o != '0);
      cover (record_sent[0] && completed_q[0] == seq_t'(1));
      cover (record_sent[1] && completed_q[1] == seq_t'(1));
      cover (record_sent[2] && completed_q[2] == seq_t'(1));
      cover (record_sent[3] && completed_q[3] == seq_t'(1));
      cover (record_sent[3] && completed_q[3] == seq_t'(1) && abort[3]);
      cover (retire[1]);
      cover (completed_o[2] && desc_error_seen_q);
      cover (completed_o[0] && completed_q[0] == seq_t'(1) && record_error_seen_q);
    end
  end
`else
  int unsigned failures = 0;

  JobMatchesSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid |-> job_tag.zero == '0 && job.queue == job_tag.queue
      && job.sq_index == job_tag.index)
  else begin
    failures++;
    $error("%m: job of queue %0d index %0d handed over with tag %h", job.queue, job.sq_index,
           job_tag);
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_check
    CompletionOrderSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) completed_o[q] |-> in_order[q])
    else begin
      failures++;
      $error("%m: completion %0d of queue %0d out of order", completed_q[q], q);
    end

    NothingLostSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) none_lost[q])
    else begin
      failures++;
      $error("%m: queue %0d has %0d open acceptances and holds %0d", q,
             accepted_q[q] - completed_q[q], u_dut.g_queue[q].u_queue.inflight_q);
    end
  end

  ModelRoomSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_room)
  else begin
    failures++;
    $error("%m: environment model overflow");
  end

  logic unused_checks;
  assign unused_checks = ^{job_matches, completion_order, nothing_lost};
`endif

  logic unused_abort;
  assign unused_abort = ^abort;

endmodule
