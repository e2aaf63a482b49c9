// Job queues: registers, descriptor fetch, arbitration and completion records

`include "mk_assert.svh"

// The host programs four rings through the AXI4-Lite port. A weighted round
// robin picks one eligible queue per cycle and issues its descriptor read,
// which accepts the job, and the descriptor is passed on to the sequencer
// when it arrives. Finished jobs come back in acceptance order, wait in a
// slot of their queue until the queue's previous record write has its
// response, and then have their record written.
module mk_jobq
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // AXI4-Lite subordinate, named as the interface lists them
    // verilator lint_off UNUSEDSIGNAL
    // The two low address bits and the protection attributes are ignored
    input  logic       [AxilAddrWidth-1:0]                        s_axil_awaddr_i,
    input  logic       [ AxiProtWidth-1:0]                        s_axil_awprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  s_axil_awvalid_i,
    output logic                                                  s_axil_awready_o,
    input  logic       [AxilDataWidth-1:0]                        s_axil_wdata_i,
    // verilator lint_off UNUSEDSIGNAL
    // Every write is done as a full word
    input  logic       [AxilStrbWidth-1:0]                        s_axil_wstrb_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  s_axil_wvalid_i,
    output logic                                                  s_axil_wready_o,
    output logic       [ AxiRespWidth-1:0]                        s_axil_bresp_o,
    output logic                                                  s_axil_bvalid_o,
    input  logic                                                  s_axil_bready_i,
    // verilator lint_off UNUSEDSIGNAL
    // The two low address bits and the protection attributes are ignored
    input  logic       [AxilAddrWidth-1:0]                        s_axil_araddr_i,
    input  logic       [ AxiProtWidth-1:0]                        s_axil_arprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  s_axil_arvalid_i,
    output logic                                                  s_axil_arready_o,
    output logic       [AxilDataWidth-1:0]                        s_axil_rdata_o,
    output logic       [ AxiRespWidth-1:0]                        s_axil_rresp_o,
    output logic                                                  s_axil_rvalid_o,
    input  logic                                                  s_axil_rready_i,
    // Descriptor reads
    output logic                                                  desc_req_valid_o,
    input  logic                                                  desc_req_ready_i,
    output host_addr_t                                            desc_req_addr_o,
    input  logic                                                  desc_rsp_valid_i,
    input  desc_t                                                 desc_rsp_data_i,
    input  logic                                                  desc_rsp_error_i,
    // Completion record writes
    output logic                                                  cpl_req_valid_o,
    input  logic                                                  cpl_req_ready_i,
    output host_addr_t                                            cpl_req_addr_o,
    output cpl_t                                                  cpl_req_data_o,
    input  logic                                                  cpl_rsp_valid_i,
    input  logic                                                  cpl_rsp_error_i,
    // Jobs to the sequencer
    output logic                                                  job_valid_o,
    output job_t                                                  job_o,
    // Finished jobs from the sequencer
    input  logic                                                  done_valid_i,
    output logic                                                  done_ready_o,
    input  job_done_t                                             done_i,
    // Abort level per queue
    output logic       [    NumQueues-1:0]                        abort_o,
    // Corrected scratchpad errors
    input  logic       [ MaxDatapaths-1:0][EccWordCountWidth-1:0] ecc_corrected_i,
    output logic       [    NumQueues-1:0]                        irq_o
);

  localparam int unsigned CountWidth = JobIdxWidth + 1;
  localparam int unsigned TotalWidth = CountWidth + QueueIdxWidth;
  localparam int unsigned GrantCountWidth = WeightWidth + 1;
  localparam int unsigned EccPairWidth = EccWordCountWidth + 1;
  localparam int unsigned EccCountHighWidth = EccCountWidth - EccPairWidth;

  typedef struct packed {
    queue_idx_t ring;
    ring_idx_t  index;
  } fetch_t;

  typedef struct packed {
    queue_idx_t             ring;
    logic                   irq;
    ring_idx_t              index;
    logic [StatusWidth-1:0] status;
  } record_tag_t;

  // AXI4-Lite front end
  // One access at a time: the request is held for a cycle and applied, and
  // the next one is taken after its response. Writes win over reads.
  logic                                     alive_q;
  logic                                     write_pending_q;
  logic                                     read_pending_q;
  logic                                     bvalid_q;
  logic                                     rvalid_q;
  logic [AxilAddrWidth-1:AxilWordBytesLog2] addr_q;
  logic [                AxilDataWidth-1:0] wdata_q;
  logic [                AxilDataWidth-1:0] rdata_q;
  logic [                AxilDataWidth-1:0] rdata;
  logic                                     axil_idle;
  logic                                     write_take;
  logic                                     read_take;

  assign axil_idle  = alive_q && !write_pending_q && !read_pending_q && !bvalid_q && !rvalid_q;
  assign write_take = axil_idle && s_axil_awvalid_i && s_axil_wvalid_i;
  assign read_take  = axil_idle && s_axil_arvalid_i && !(s_axil_awvalid_i && s_axil_wvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q         <= 1'b0;
      write_pending_q <= 1'b0;
      read_pending_q  <= 1'b0;
      bvalid_q        <= 1'b0;
      rvalid_q        <= 1'b0;
      addr_q          <= '0;
      wdata_q         <= '0;
      rdata_q         <= '0;
    end else begin
      alive_q         <= 1'b1;
      write_pending_q <= write_take;
      read_pending_q  <= read_take;
      if (write_take) begin
        addr_q  <= s_axil_awaddr_i[AxilAddrWidth-1:AxilWordBytesLog2];
        wdata_q <= s_axil_wdata_i;
      end else if (read_take) begin
        addr_q <= s_axil_araddr_i[AxilAddrWidth-1:AxilWordBytesLog2];
      end
      if (write_pending_q) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
      if (read_pending_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rdata;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_awready_o = write_take;
  assign s_axil_wready_o  = write_take;
  assign s_axil_arready_o = read_take;
  assign s_axil_bvalid_o  = bvalid_q;
  assign s_axil_bresp_o   = AxiRespOkay;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = AxiRespOkay;

  // Register decode
  logic                                           queue_page;
  queue_idx_t                                     reg_queue;
  logic       [              QueueStrideLog2-1:0] reg_offset;
  logic       [                    NumQueues-1:0] reg_write;
  logic       [AxilAddrWidth-1:AxilWordBytesLog2] word_addr;

  assign word_addr = addr_q;
  assign queue_page = (addr_q[AxilAddrWidth-1:QueuePageLsb] == QueueBase[AxilAddrWidth-1:QueuePageLsb]);
  assign reg_queue = addr_q[QueueStrideLog2+:QueueIdxWidth];
  assign reg_offset = {addr_q[QueueStrideLog2-1:AxilWordBytesLog2], AxilWordBytesLog2'(0)};

  for (genvar q = 0; q < NumQueues; q++) begin : g_reg_write
    assign reg_write[q] = write_pending_q && queue_page && (reg_queue == queue_idx_t'(q));
  end

  // Corrected error count
  // The scratchpads' counts are registered before the adds, and the upper
  // part's increment comes from the register alone and is picked by the
  // carry of the low add, so the corrected counts do not ripple through all
  // 32 bits.
  logic [     MaxDatapaths-1:0][EccWordCountWidth-1:0] ecc_corrected_q;
  logic [    EccCountWidth-1:0]                        ecc_count_q;
  logic [     EccPairWidth-1:0]                        ecc_new;
  logic [       EccPairWidth:0]                        ecc_low_sum;
  logic [EccCountHighWidth-1:0]                        ecc_high;
  logic [    EccCountWidth-1:0]                        ecc_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_q <= '0;
    end else begin
      ecc_corrected_q <= ecc_corrected_i;
    end
  end

  assign ecc_new = {1'b0, ecc_corrected_q[0]} + {1'b0, ecc_corrected_q[1]};
  assign ecc_low_sum = {1'b0, ecc_count_q[EccPairWidth-1:0]} + {1'b0, ecc_new};
  assign ecc_high = ecc_count_q[EccCountWidth-1:EccPairWidth];

  always_comb begin
    if (ecc_low_sum[EccPairWidth] && (ecc_high == '1)) begin
      ecc_next = '1;
    end else if (ecc_low_sum[EccPairWidth]) begin
      ecc_next = {ecc_high + 1'b1, ecc_low_sum[EccPairWidth-1:0]};
    end else begin
      ecc_next = {ecc_high, ecc_low_sum[EccPairWidth-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else if (write_pending_q && word_addr == RegEccCount[AxilAddrWidth-1:AxilWordBytesLog2]) begin
      ecc_count_q <= '0;
    end else begin
      ecc_count_q <= ecc_next;
    end
  end

  // Queues
  logic        [NumQueues-1:0]                    eligible;
  logic        [NumQueues-1:0][  WeightWidth-1:0] weight_m1;
  logic        [NumQueues-1:0][HostAddrWidth-1:0] fetch_addr;
  ring_idx_t   [NumQueues-1:0]                    fetch_index;
  logic        [NumQueues-1:0]                    accept;
  logic        [NumQueues-1:0][   CountWidth-1:0] inflight;
  logic        [NumQueues-1:0]                    arrive;
  logic        [NumQueues-1:0]                    queue_done_ready;
  logic        [NumQueues-1:0]                    done_push;
  job_done_t                                      slot_record;
  logic        [NumQueues-1:0]                    record_request;
  logic        [NumQueues-1:0]                    record_load;
  logic        [NumQueues-1:0][HostAddrWidth-1:0] record_addr;
  cpl_t        [NumQueues-1:0]                    record;
  logic        [NumQueues-1:0]                    record_irq;
  logic        [NumQueues-1:0]                    record_okay;
  logic        [NumQueues-1:0]                    record_error;
  logic        [NumQueues-1:0][AxilDataWidth-1:0] queue_rdata;
  record_tag_t                                    response_tag;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    mk_jobq_queue #(
        .Index(q)
    ) u_queue (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .reg_write_i          (reg_write[q]),
        .reg_offset_i         (reg_offset),
        .reg_wdata_i          (wdata_q),
        .reg_rdata_o          (queue_rdata[q]),
        .eligible_o           (eligible[q]),
        .weight_m1_o          (weight_m1[q]),
        .fetch_addr_o         (fetch_addr[q]),
        .fetch_index_o        (fetch_index[q]),
        .accept_i             (accept[q]),
        .inflight_o           (inflight[q]),
        .arrive_i             (arrive[q]),
        .done_ready_o         (queue_done_ready[q]),
        .done_push_i          (done_push[q]),
        .done_i               (slot_record),
        .record_request_o     (record_request[q]),
        .record_load_i        (record_load[q]),
        .record_addr_o        (record_addr[q]),
        .record_o             (record[q]),
        .record_irq_o         (record_irq[q]),
        .record_okay_i        (record_okay[q]),
        .record_error_i       (record_error[q]),
        .record_error_irq_i   (response_tag.irq),
        .record_error_index_i (response_tag.index),
        .record_error_status_i(response_tag.status),
        .abort_o              (abort_o[q]),
        .irq_o                (irq_o[q])
    );
  end

  // Register reads
  always_comb begin
    rdata = '0;
    if (queue_page) begin
      rdata = queue_rdata[reg_queue];
    end else begin
      unique case (word_addr)
        RegId[AxilAddrWidth-1:AxilWordBytesLog2]:       rdata = BlockId;
        RegVersion[AxilAddrWidth-1:AxilWordBytesLog2]:  rdata = BlockVersion;
        RegCapability[AxilAddrWidth-1:AxilWordBytesLog2]: begin
          rdata[CapDatapathsLsb+:CapDatapathsWidth] = CapDatapathsWidth'(NumDatapaths);
          rdata[CapCarryBit] = CarrySupport;
          rdata[CapMaxLogNLsb+:CapMaxLogNWidth] = CapMaxLogNWidth'(MaxLogN);
          rdata[CapQueuesLsb+:CapQueuesWidth] = CapQueuesWidth'(NumQueues);
        end
        RegEccCount[AxilAddrWidth-1:AxilWordBytesLog2]: rdata = ecc_count_q;
        default:                                        rdata = '0;
      endcase
    end
  end

  // Jobs in flight
  logic [TotalWidth-1:0] total_inflight;

  always_comb begin
    total_inflight = '0;
    for (int q = 0; q < NumQueues; q++) begin
      total_inflight += TotalWidth'(inflight[q]);
    end
  end

  // Weighted round robin
  queue_idx_t                       grant_q;
  logic       [GrantCountWidth-1:0] grant_count_q;
  logic                             grant_keep;
  queue_idx_t                       grant_next;
  queue_idx_t                       chosen;
  logic                             take_job;
  logic                             desc_valid_q;
  queue_idx_t                       desc_queue_q;
  ring_idx_t                        desc_index_q;
  logic       [   AxiAddrWidth-1:0] desc_addr_q;

  assign grant_keep = eligible[grant_q] && (grant_count_q <= GrantCountWidth'(weight_m1[grant_q]));

  always_comb begin
    grant_next = grant_q;
    for (int step = NumQueues; step >= 1; step--) begin
      if (eligible[queue_idx_t'(grant_q+queue_idx_t'(step))]) begin
        grant_next = queue_idx_t'(grant_q + queue_idx_t'(step));
      end
    end
  end

  assign chosen = grant_keep ? grant_q : grant_next;
  assign take_job = (!desc_valid_q || desc_req_ready_i) && (|eligible)
                  && (total_inflight < TotalWidth'(JobSlots));

  for (genvar q = 0; q < NumQueues; q++) begin : g_accept
    assign accept[q] = take_job && (chosen == queue_idx_t'(q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q       <= '0;
      grant_count_q <= '0;
      desc_valid_q  <= 1'b0;
      desc_queue_q  <= '0;
      desc_index_q  <= '0;
      desc_addr_q   <= '0;
    end else begin
      if (take_job) begin
        grant_q       <= chosen;
        grant_count_q <= grant_keep ? grant_count_q + 1'b1 : GrantCountWidth'(1);
        desc_valid_q  <= 1'b1;
        desc_queue_q  <= chosen;
        desc_index_q  <= fetch_index[chosen];
        desc_addr_q   <= fetch_addr[chosen][AxiAddrWidth-1:0];
      end else begin
        if (desc_req_ready_i) begin
          desc_valid_q <= 1'b0;
        end
        // A holder that is no longer eligible has ended its run, and the grant
        // moves on. With no queue eligible, grant_next is the holder itself,
        // which keeps the grant and starts a new run at its next acceptance.
        if (!eligible[grant_q]) begin
          grant_q       <= grant_next;
          grant_count_q <= '0;
        end
      end
    end
  end

  assign desc_req_valid_o = desc_valid_q;
  assign desc_req_addr_o  = HostAddrWidth'(desc_addr_q);

  // Descriptor reads in flight
  logic fetch_push;
  logic fetch_full;
  logic fetch_empty;
  fetch_t fetch_head;
  logic [CountWidth-1:0] fetch_count;

  assign fetch_push = desc_valid_q && desc_req_ready_i;

  mk_fifo #(
      .Width($bits(fetch_t)),
      .Depth(JobSlots)
  ) u_fetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (fetch_push),
      .data_i ({desc_queue_q, desc_index_q}),
      .full_o (fetch_full),
      .pop_i  (desc_rsp_valid_i),
      .data_o (fetch_head),
      .empty_o(fetch_empty),
      .count_o(fetch_count)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : g_arrive
    assign arrive[q] = desc_rsp_valid_i && (fetch_head.ring == queue_idx_t'(q));
  end

  // Job hand-over
  logic job_valid_q;
  job_t job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= desc_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_rsp_valid_i) begin
      job_q.queue         <= fetch_head.ring;
      job_q.sq_index      <= fetch_head.index;
      job_q.desc_error    <= desc_rsp_error_i;
      job_q.fetch_aborted <= abort_o[fetch_head.ring];
      job_q.desc          <= desc_rsp_data_i;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // Finished jobs
  // A record goes straight into its queue's slot when nothing waits and the
  // slot is free, and otherwise into a two-entry buffer that drains into the
  // slots in arrival order. done_ready_o is a register that says the buffer
  // takes a record in this cycle. It is worked out from the buffer's count
  // after the previous cycle's push and pop, so it never looks at the
  // queue that the record names.
  localparam int unsigned WaitDepth = 2;
  localparam int unsigned WaitCountWidth = $clog2(WaitDepth + 1);

  logic                           done_take;
  logic                           done_direct;
  logic                           wait_push;
  logic                           wait_pop;
  logic                           wait_full;
  logic                           wait_empty;
  job_done_t                      wait_head;
  logic      [WaitCountWidth-1:0] wait_count;
  logic      [WaitCountWidth-1:0] wait_count_next;
  logic                           done_ready_q;

  assign done_take = done_valid_i && done_ready_q;
  assign done_direct = done_take && wait_empty && queue_done_ready[done_i.queue];
  assign wait_push = done_take && !done_direct;
  assign wait_pop = !wait_empty && queue_done_ready[wait_head.queue];
  assign wait_count_next = wait_count + WaitCountWidth'(wait_push) - WaitCountWidth'(wait_pop);
  assign slot_record = wait_empty ? done_i : wait_head;

  mk_fifo #(
      .Width   ($bits(job_done_t)),
      .Depth   (WaitDepth),
      .FlopHead(1'b1)
  ) u_done_wait (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (wait_push),
      .data_i (done_i),
      .full_o (wait_full),
      .pop_i  (wait_pop),
      .data_o (wait_head),
      .empty_o(wait_empty),
      .count_o(wait_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ready_q <= 1'b0;
    end else begin
      done_ready_q <= 32'(wait_count_next) < WaitDepth;
    end
  end

  assign done_ready_o = done_ready_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_done
    assign done_push[q] = (done_direct && (done_i.queue == queue_idx_t'(q)))
                        || (wait_pop && (wait_head.queue == queue_idx_t'(q)));
  end

  // Record writes
  // Rotating priority between the queues' slots: records of different queues
  // go out in any order, and a queue waiting for its B response does not
  // hold up the issue of other queues' records.
  queue_idx_t                     record_rr_q;
  queue_idx_t                     record_pick;
  logic                           record_take;
  logic                           cpl_valid_q;
  logic        [AxiAddrWidth-1:0] cpl_addr_q;
  cpl_t                           cpl_data_q;
  logic                           response_full;
  logic                           response_empty;
  record_tag_t                    record_tag;
  logic        [  CountWidth-1:0] response_count;

  always_comb begin
    record_pick = record_rr_q;
    for (int step = NumQueues; step >= 1; step--) begin
      if (record_request[queue_idx_t'(record_rr_q+queue_idx_t'(step))]) begin
        record_pick = queue_idx_t'(record_rr_q + queue_idx_t'(step));
      end
    end
  end

  assign record_take = (!cpl_valid_q || cpl_req_ready_i) && (|record_request);

  for (genvar q = 0; q < NumQueues; q++) begin : g_record_load
    assign record_load[q] = record_take && (record_pick == queue_idx_t'(q));
  end

  always_comb begin
    record_tag.ring  = record_pick;
    record_tag.irq    = record_irq[record_pick];
    record_tag.index  = record[record_pick].sq_index;
    record_tag.status = record[record_pick].status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_rr_q <= '0;
      cpl_valid_q <= 1'b0;
    end else begin
      if (record_take) begin
        record_rr_q <= record_pick;
        cpl_valid_q <= 1'b1;
      end else if (cpl_req_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_take) begin
      cpl_addr_q <= record_addr[record_pick][AxiAddrWidth-1:0];
      cpl_data_q <= record[record_pick];
    end
  end

  assign cpl_req_valid_o = cpl_valid_q;
  assign cpl_req_addr_o  = HostAddrWidth'(cpl_addr_q);
  assign cpl_req_data_o  = cpl_data_q;

  // Record responses, in request order
  mk_fifo #(
      .Width($bits(record_tag_t)),
      .Depth(NumQueues)
  ) u_response (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (record_take),
      .data_i (record_tag),
      .full_o (response_full),
      .pop_i  (cpl_rsp_valid_i),
      .data_o (response_tag),
      .empty_o(response_empty),
      .count_o(response_count)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : g_response
    assign record_okay[q]  = cpl_rsp_valid_i && !cpl_rsp_error_i
                           && (response_tag.ring == queue_idx_t'(q));
    assign record_error[q] = cpl_rsp_valid_i && cpl_rsp_error_i
                           && (response_tag.ring == queue_idx_t'(q));
  end

  // Assertions
  `MK_ASSERT_HANDSHAKE(AxilB, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(AxilR, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o},
                       clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(DescRequest, desc_req_valid_o, desc_req_ready_i, desc_req_addr_o, clk_i,
                       rst_ni)
  `MK_ASSERT_HANDSHAKE(CplRequest, cpl_req_valid_o, cpl_req_ready_i, {
                       cpl_req_addr_o, cpl_req_data_o}, clk_i, rst_ni)
  `MK_ASSERT(AxilOneAccess, !(s_axil_awready_o && s_axil_arready_o), clk_i, rst_ni)
  `MK_ASSERT_IN_RESET(
      AxilQuietInReset,
      !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o || s_axil_bvalid_o || s_axil_rvalid_o),
      clk_i, rst_ni)
  `MK_ASSERT(JobSlotLimit, total_inflight <= TotalWidth'(JobSlots), clk_i, rst_ni)
  `MK_ASSERT(FetchRoom, fetch_push |-> !fetch_full, clk_i, rst_ni)
  `MK_ASSERT(DescResponseExpected, desc_rsp_valid_i |-> !fetch_empty, clk_i, rst_ni)
  `MK_ASSERT(ResponseRoom, record_take |-> !response_full, clk_i, rst_ni)
  `MK_ASSERT(CplResponseExpected, cpl_rsp_valid_i |-> !response_empty, clk_i, rst_ni)
  `MK_ASSERT(FetchWithinInflight, TotalWidth'(fetch_count) <= total_inflight, clk_i, rst_ni)
  `MK_ASSERT(ResponsePerQueue, 32'(response_count) <= NumQueues, clk_i, rst_ni)
  `MK_ASSERT(OneAcceptance, $onehot0(accept), clk_i, rst_ni)
  `MK_ASSERT(GrantLeavesIneligible,
             !eligible[grant_q] && (|eligible) |=> grant_q != $past(grant_q), clk_i, rst_ni)
  `MK_ASSERT(RunEndsWhenIneligible, !eligible[grant_q] |=> grant_count_q <= GrantCountWidth'(1),
             clk_i, rst_ni)
  `MK_ASSERT(DoneReadyWithRoom, done_ready_o |-> !wait_full, clk_i, rst_ni)
  `MK_ASSERT(DoneWaitRoom, wait_push |-> !wait_full, clk_i, rst_ni)
  `MK_ASSERT(DoneDirectInOrder, done_direct |-> wait_empty && !wait_pop, clk_i, rst_ni)
  `MK_ASSERT(OneSlotLoad, $onehot0(done_push), clk_i, rst_ni)
  `MK_ASSERT(DoneWaitingInflight, 32'(wait_count) <= 32'(total_inflight), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(DoneValidKnown, done_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(DescRspValidKnown, desc_rsp_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(CplRspValidKnown, cpl_rsp_valid_i, clk_i, rst_ni)

`ifdef MK_ASSERT_ON
  // The record ready comes out of reset low for one cycle
  logic ready_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_armed_q <= 1'b0;
    end else begin
      ready_armed_q <= 1'b1;
    end
  end

  `MK_ASSERT(DoneReadyNotStale,
             ready_armed_q && (32'(wait_count_next) < WaitDepth) |=> done_ready_o, clk_i, rst_ni)

  // Finished jobs must come back in acceptance order
  logic order_full;
  logic order_empty;
  fetch_t order_head;
  logic [CountWidth-1:0] order_count;

  mk_fifo #(
      .Width($bits(fetch_t)),
      .Depth(JobSlots)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (take_job),
      .data_i ({chosen, fetch_index[chosen]}),
      .full_o (order_full),
      .pop_i  (done_valid_i && done_ready_o),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  `MK_ASSERT(
      DoneInOrder,
      done_valid_i && done_ready_o |-> !order_empty && done_i.queue == order_head.ring && done_i.sq_index == order_head.index,
      clk_i, rst_ni)
  `MK_ASSERT(OrderRoom, take_job |-> !order_full, clk_i, rst_ni)
  `MK_ASSERT(OrderWithinInflight, TotalWidth'(order_count) <= total_inflight, clk_i, rst_ni)
`endif

endmodule
