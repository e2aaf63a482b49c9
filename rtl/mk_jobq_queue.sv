// Registers, state and completion slot of one job queue

`include "mk_assert.svh"

// Holds the ring registers of one queue, decides whether the queue may have
// another job accepted, and keeps the finished job whose record is waiting
// for the queue's previous record write. The enclosing unit arbitrates
// between queues and owns the AXI4-Lite port, the descriptor reads and the
// record writes.
module mk_jobq_queue
  import mk_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Register access
    input  logic                             reg_write_i,
    input  logic       [QueueStrideLog2-1:0] reg_offset_i,
    input  logic       [  AxilDataWidth-1:0] reg_wdata_i,
    output logic       [  AxilDataWidth-1:0] reg_rdata_o,
    // Acceptance
    output logic                             eligible_o,
    output logic       [    WeightWidth-1:0] weight_m1_o,
    output host_addr_t                       fetch_addr_o,
    output ring_idx_t                        fetch_index_o,
    input  logic                             accept_i,
    output logic       [      JobIdxWidth:0] inflight_o,
    // Descriptor arrival
    input  logic                             arrive_i,
    // Finished job
    output logic                             done_ready_o,
    input  logic                             done_push_i,
    input  job_done_t                        done_i,
    // Record write
    output logic                             record_request_o,
    input  logic                             record_load_i,
    output host_addr_t                       record_addr_o,
    output cpl_t                             record_o,
    output logic                             record_irq_o,
    input  logic                             record_okay_i,
    input  logic                             record_error_i,
    input  logic                             record_error_irq_i,
    input  ring_idx_t                        record_error_index_i,
    input  logic       [    StatusWidth-1:0] record_error_status_i,
    // Abort level and interrupt
    output logic                             abort_o,
    output logic                             irq_o
);

  localparam int unsigned SqBaseLow = DescBytesLog2;
  localparam int unsigned CqBaseLow = CplBytesLog2;
  localparam int unsigned CountWidth = JobIdxWidth + 1;
  localparam int unsigned SpanWidth = RingIdxWidth + 1;
  localparam int unsigned RetiredWidth = 8;

  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [CountWidth-1:0] count_t;

  // Ring registers
  logic         [HostAddrWidth-1:SqBaseLow] sq_base_q;
  logic         [     RingLogSizeWidth-1:0] sq_size_q;
  ring_idx_t                                sq_tail_q;
  ring_idx_t                                sq_head_q;
  ring_idx_t                                fetch_q;
  logic         [HostAddrWidth-1:CqBaseLow] cq_base_q;
  logic         [     RingLogSizeWidth-1:0] cq_size_q;
  ring_idx_t                                cq_head_q;
  ring_idx_t                                cq_tail_q;
  logic                                     cq_phase_q;
  logic         [HostAddrWidth-1:CqBaseLow] record_addr_q;
  logic         [HostAddrWidth-1:SqBaseLow] fetch_addr_q;

  // Control and status
  logic                                     enable_q;
  logic         [          WeightWidth-1:0] weight_m1_q;
  queue_state_e                             state_q;
  logic                                     abort_q;
  logic         [              IrqBits-1:0] irq_status_q;
  logic         [              IrqBits-1:0] irq_enable_q;
  logic                                     irq_q;
  ring_idx_t                                error_index_q;
  logic         [          StatusWidth-1:0] error_status_q;
  logic         [         RetiredWidth-1:0] retired_q;

  // Jobs
  count_t                                   inflight_q;
  logic                                     outstanding_q;
  logic                                     slot_valid_q;
  job_done_t                                slot_q;

  // Ring geometry
  function automatic ring_idx_t ring_mask(input logic [RingLogSizeWidth-1:0] log_size);
    return ring_idx_t'((span_t'(1) << log_size) - 1'b1);
  endfunction

  function automatic logic size_ok(input logic [RingLogSizeWidth-1:0] log_size);
    return (log_size != '0);
  endfunction

  ring_idx_t sq_mask;
  ring_idx_t cq_mask;
  assign sq_mask = ring_mask(sq_size_q);
  assign cq_mask = ring_mask(cq_size_q);

  ring_idx_t fetch_next;

  assign fetch_next = (fetch_q + 1'b1) & sq_mask;

  // Completion ring space
  // The occupied span runs from the head to the record whose write was issued
  // last, one past CQ_TAIL while a write is outstanding. A host that finds
  // that record by its phase may consume it before the response comes back.
  // Acceptance reads the span from a register that follows the tail, the
  // head and the outstanding write, and compares the jobs in flight with the
  // free part of the ring, so that no ring arithmetic sits in front of the
  // arbiter. The free part is the complement within the mask because the
  // span never exceeds it.
  ring_idx_t cq_issued;
  span_t cq_used;
  span_t cq_reserved;
  span_t cq_capacity;
  ring_idx_t cq_issued_q;
  ring_idx_t cq_used_q;
  ring_idx_t cq_free;
  logic cq_room;

  assign cq_issued = (cq_tail_q + ring_idx_t'(outstanding_q)) & cq_mask;
  assign cq_used = span_t'(ring_idx_t'((cq_issued - cq_head_q) & cq_mask));
  assign cq_reserved = cq_used + span_t'(inflight_q);
  assign cq_capacity = span_t'(cq_mask);
  assign cq_free = ~cq_used_q & cq_mask;
  assign cq_room = (span_t'(inflight_q) < span_t'(cq_free));

  // Acceptance
  logic quiet;
  logic sq_config_ok;
  logic cq_config_ok;

  assign quiet = (inflight_q == '0) && !outstanding_q && !slot_valid_q;
  assign sq_config_ok = quiet && (state_q == QueueIdle || state_q == QueueStopped);
  assign cq_config_ok = quiet && (state_q != QueueRunning);

  assign eligible_o = (state_q == QueueRunning) && enable_q && !abort_q
                    && (fetch_q != sq_tail_q) && cq_room;
  assign weight_m1_o = weight_m1_q;
  assign fetch_addr_o = {fetch_addr_q, SqBaseLow'(0)};
  assign fetch_index_o = fetch_q;
  assign inflight_o = inflight_q;

  // Register writes
  logic write_sq_config;
  logic write_cq_config;
  logic write_control;
  logic write_abort;

  assign write_sq_config = reg_write_i && sq_config_ok
                         && (reg_offset_i == QregSqBaseLo || reg_offset_i == QregSqBaseHi
                          || reg_offset_i == QregSqSize);
  assign write_cq_config = reg_write_i && cq_config_ok
                         && (reg_offset_i == QregCqBaseLo || reg_offset_i == QregCqBaseHi
                          || reg_offset_i == QregCqSize);
  assign write_control = reg_write_i && (reg_offset_i == QregControl);
  assign write_abort = reg_write_i && (reg_offset_i == QregAbort) && reg_wdata_i[AbortBit];

  logic head_write;

  assign head_write = reg_write_i && reg_offset_i == QregCqHead && !write_cq_config
                    && span_t'(reg_wdata_i[RingIdxWidth-1:0]) <= span_t'(cq_mask);

  // Finished jobs and their records
  logic retire;
  logic complete;
  logic record_status_aborted;
  ring_idx_t cq_tail_next;

  assign done_ready_o = !slot_valid_q;
  assign retire = slot_valid_q && !outstanding_q && (state_q == QueueError);
  assign record_request_o = slot_valid_q && !outstanding_q && (state_q != QueueError);
  assign complete = retire || record_load_i;
  assign record_status_aborted = abort_q && (slot_q.status == StOk);
  assign cq_tail_next = (cq_tail_q + 1'b1) & cq_mask;

  always_comb begin
    record_o           = '0;
    record_o.tag       = slot_q.tag;
    record_o.sq_index  = slot_q.sq_index;
    record_o.status    = record_status_aborted ? StAborted : slot_q.status;
    record_o.phase     = cq_phase_q;
    record_o.ecc_count = slot_q.ecc_count;
  end

  assign record_addr_o = {record_addr_q, CqBaseLow'(0)};
  assign record_irq_o  = slot_q.irq;

  // Queue state
  // An ENABLE write in the cycle that a cleared queue drains keeps it running,
  // because the write sees RUNNING and would otherwise leave ENABLE set in IDLE
  logic enter_stopped;
  logic enter_idle;
  logic enable_set;

  assign enable_set = write_control && reg_wdata_i[CtrlEnableBit];
  assign enter_stopped = abort_q && quiet;
  assign enter_idle = (state_q == QueueRunning) && !enable_q && !abort_q && quiet && !enable_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= QueueIdle;
      enable_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      if (record_error_i) begin
        state_q  <= QueueError;
        enable_q <= 1'b0;
      end else if (enter_stopped) begin
        state_q <= QueueStopped;
        abort_q <= 1'b0;
      end else if (enter_idle) begin
        state_q <= QueueIdle;
      end else if (write_cq_config && state_q == QueueError) begin
        state_q <= QueueIdle;
      end
      if (write_abort) begin
        abort_q  <= 1'b1;
        enable_q <= 1'b0;
      end else if (write_control && !record_error_i) begin
        if (!reg_wdata_i[CtrlEnableBit]) begin
          enable_q <= 1'b0;
        end else if (state_q == QueueRunning && !abort_q) begin
          enable_q <= 1'b1;
        end else if ((state_q == QueueIdle || state_q == QueueStopped) && !abort_q && size_ok(
                sq_size_q
            ) && size_ok(
                cq_size_q
            )) begin
          enable_q <= 1'b1;
          state_q  <= QueueRunning;
        end
      end
    end
  end

  // Ring registers and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_base_q   <= '0;
      sq_size_q   <= '0;
      sq_tail_q   <= '0;
      sq_head_q   <= '0;
      fetch_q     <= '0;
      cq_base_q   <= '0;
      cq_size_q   <= '0;
      cq_head_q   <= '0;
      cq_tail_q   <= '0;
      cq_phase_q  <= 1'b0;
      weight_m1_q <= '0;
      inflight_q  <= '0;
    end else begin
      // Submission ring
      if (write_sq_config) begin
        unique case (reg_offset_i)
          QregSqBaseLo: sq_base_q[BaseHighLsb-1:SqBaseLow] <= reg_wdata_i[BaseHighLsb-1:SqBaseLow];
          QregSqBaseHi: sq_base_q[HostAddrWidth-1:BaseHighLsb] <= reg_wdata_i;
          default: sq_size_q <= reg_wdata_i[RingLogSizeWidth-1:0];
        endcase
        sq_tail_q <= '0;
        sq_head_q <= '0;
        fetch_q   <= '0;
      end else begin
        if (reg_write_i && reg_offset_i == QregSqTail
            && span_t'(reg_wdata_i[RingIdxWidth-1:0]) <= span_t'(sq_mask)) begin
          sq_tail_q <= reg_wdata_i[RingIdxWidth-1:0];
        end
        if (accept_i) begin
          fetch_q <= fetch_next;
        end
        if (arrive_i) begin
          sq_head_q <= (sq_head_q + 1'b1) & sq_mask;
        end
      end

      // Completion ring
      if (write_cq_config) begin
        unique case (reg_offset_i)
          QregCqBaseLo: cq_base_q[BaseHighLsb-1:CqBaseLow] <= reg_wdata_i[BaseHighLsb-1:CqBaseLow];
          QregCqBaseHi: cq_base_q[HostAddrWidth-1:BaseHighLsb] <= reg_wdata_i;
          default: cq_size_q <= reg_wdata_i[RingLogSizeWidth-1:0];
        endcase
        cq_head_q  <= '0;
        cq_tail_q  <= '0;
        cq_phase_q <= 1'b1;
      end else begin
        if (reg_write_i && reg_offset_i == QregCqHead
            && span_t'(reg_wdata_i[RingIdxWidth-1:0]) <= span_t'(cq_mask)) begin
          cq_head_q <= reg_wdata_i[RingIdxWidth-1:0];
        end
        if (record_okay_i) begin
          cq_tail_q <= cq_tail_next;
          if (cq_tail_next == '0) begin
            cq_phase_q <= !cq_phase_q;
          end
        end
      end

      if (write_control) begin
        weight_m1_q <= reg_wdata_i[CtrlWeightLsb+:WeightWidth];
      end

      unique case ({
        accept_i, complete
      })
        2'b10:   inflight_q <= inflight_q + 1'b1;
        2'b01:   inflight_q <= inflight_q - 1'b1;
        default: inflight_q <= inflight_q;
      endcase
    end
  end

  // Issued index and occupied span
  ring_idx_t cq_used_written;
  ring_idx_t cq_used_held;

  assign cq_used_written = (cq_issued_q - reg_wdata_i[RingIdxWidth-1:0]) & cq_mask;
  assign cq_used_held = head_write ? cq_used_written : cq_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_issued_q <= '0;
      cq_used_q   <= '0;
    end else if (write_cq_config) begin
      cq_issued_q <= '0;
      cq_used_q   <= '0;
    end else if (record_load_i) begin
      cq_issued_q <= (cq_issued_q + 1'b1) & cq_mask;
      cq_used_q   <= (cq_used_held + 1'b1) & cq_mask;
    end else if (record_error_i) begin
      cq_issued_q <= (cq_issued_q - 1'b1) & cq_mask;
      cq_used_q   <= (cq_used_held - 1'b1) & cq_mask;
    end else begin
      cq_used_q <= cq_used_held;
    end
  end

  // Record address
  // The address of the record at CQ_TAIL is kept in a register and steps by
  // one record as the tail moves, so the ring base add stays off the path
  // into the record write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_addr_q <= '0;
    end else if (write_cq_config) begin
      unique case (reg_offset_i)
        QregCqBaseLo:
        record_addr_q <= {
          cq_base_q[HostAddrWidth-1:BaseHighLsb], reg_wdata_i[BaseHighLsb-1:CqBaseLow]
        };
        QregCqBaseHi: record_addr_q <= {reg_wdata_i, cq_base_q[BaseHighLsb-1:CqBaseLow]};
        default: record_addr_q <= cq_base_q;
      endcase
    end else if (record_okay_i) begin
      record_addr_q <= (cq_tail_next == '0) ? cq_base_q : record_addr_q + 1'b1;
    end
  end

  // Descriptor address
  // The address of the descriptor at the fetch index is kept in a register
  // that steps with fetch_q, so the ring base add stays off the path from
  // the arbiter's grant into the descriptor request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_addr_q <= '0;
    end else if (write_sq_config) begin
      unique case (reg_offset_i)
        QregSqBaseLo:
        fetch_addr_q <= {
          sq_base_q[HostAddrWidth-1:BaseHighLsb], reg_wdata_i[BaseHighLsb-1:SqBaseLow]
        };
        QregSqBaseHi: fetch_addr_q <= {reg_wdata_i, sq_base_q[BaseHighLsb-1:SqBaseLow]};
        default: fetch_addr_q <= sq_base_q;
      endcase
    end else if (accept_i) begin
      fetch_addr_q <= (fetch_next == '0) ? sq_base_q : fetch_addr_q + 1'b1;
    end
  end

  // Completion slot and record write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      outstanding_q <= 1'b0;
    end else begin
      if (done_push_i) begin
        slot_valid_q <= 1'b1;
      end else if (complete) begin
        slot_valid_q <= 1'b0;
      end
      if (record_load_i) begin
        outstanding_q <= 1'b1;
      end else if (record_okay_i || record_error_i) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_push_i) begin
      slot_q <= done_i;
    end
  end

  // Record error and retired jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_index_q  <= '0;
      error_status_q <= '0;
      retired_q      <= '0;
    end else if (record_error_i) begin
      error_index_q  <= record_error_index_i;
      error_status_q <= record_error_status_i;
      retired_q      <= '0;
    end else if (write_cq_config) begin
      error_index_q  <= '0;
      error_status_q <= '0;
      retired_q      <= '0;
    end else if (retire && retired_q != '1) begin
      retired_q <= retired_q + 1'b1;
    end
  end

  // Interrupts
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IrqBitCompletion] = record_okay_i && record_error_irq_i;
    irq_set[IrqBitStopped] = enter_stopped;
    irq_set[IrqBitError] = record_error_i;
    irq_clear = (reg_write_i && reg_offset_i == QregIrqStatus) ? reg_wdata_i[IrqBits-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (reg_write_i && reg_offset_i == QregIrqEnable) begin
        irq_enable_q <= reg_wdata_i[IrqBits-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign abort_o = abort_q;
  assign irq_o   = irq_q;

  // Register reads
  always_comb begin
    reg_rdata_o = '0;
    unique case (reg_offset_i)
      QregSqBaseLo: reg_rdata_o[BaseHighLsb-1:SqBaseLow] = sq_base_q[BaseHighLsb-1:SqBaseLow];
      QregSqBaseHi: reg_rdata_o = sq_base_q[HostAddrWidth-1:BaseHighLsb];
      QregSqSize: reg_rdata_o[RingLogSizeWidth-1:0] = sq_size_q;
      QregSqTail: reg_rdata_o[RingIdxWidth-1:0] = sq_tail_q;
      QregSqHead: reg_rdata_o[RingIdxWidth-1:0] = sq_head_q;
      QregCqBaseLo: reg_rdata_o[BaseHighLsb-1:CqBaseLow] = cq_base_q[BaseHighLsb-1:CqBaseLow];
      QregCqBaseHi: reg_rdata_o = cq_base_q[HostAddrWidth-1:BaseHighLsb];
      QregCqSize: reg_rdata_o[RingLogSizeWidth-1:0] = cq_size_q;
      QregCqHead: reg_rdata_o[RingIdxWidth-1:0] = cq_head_q;
      QregCqTail: reg_rdata_o[RingIdxWidth:0] = {cq_phase_q, cq_tail_q};
      QregControl: begin
        reg_rdata_o[CtrlEnableBit] = enable_q;
        reg_rdata_o[CtrlWeightLsb+:WeightWidth] = weight_m1_q;
      end
      QregStatus: begin
        reg_rdata_o[StatusStateLsb+:$bits(queue_state_e)] = state_q;
        reg_rdata_o[StatusInflightLsb+:CountWidth] = inflight_q;
      end
      QregIrqStatus: reg_rdata_o[IrqBits-1:0] = irq_status_q;
      QregIrqEnable: reg_rdata_o[IrqBits-1:0] = irq_enable_q;
      QregCplError: reg_rdata_o = {retired_q, error_status_q, error_index_q};
      default: reg_rdata_o = '0;
    endcase
  end

  // Assertions
  // A CQ_HEAD written outside the occupied span is taken as written and may
  // leave more entries reserved than the ring holds, and so may a failed
  // record write that the host had already consumed. The queue then accepts
  // nothing until its records bring the reservation back within the ring,
  // and from there on it must stay within.
  logic head_in_span;
  logic reservation_kept_q;

  assign head_in_span = span_t'(ring_idx_t'((reg_wdata_i[RingIdxWidth-1:0] - cq_head_q) & cq_mask))
                      <= cq_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation_kept_q <= 1'b1;
    end else if ((head_write && !head_in_span) || record_error_i) begin
      reservation_kept_q <= 1'b0;
    end else if (cq_reserved <= cq_capacity) begin
      reservation_kept_q <= 1'b1;
    end
  end

  `MK_ASSERT(InflightWithinReservation, reservation_kept_q |-> cq_reserved <= cq_capacity, clk_i,
             rst_ni)
  `MK_ASSERT(AcceptWithRoom, accept_i |-> cq_reserved < cq_capacity, clk_i, rst_ni)
  `MK_ASSERT(InflightWithinSlots, 32'(inflight_q) <= JobSlots, clk_i, rst_ni)
  `MK_ASSERT(AcceptEligible, accept_i |-> eligible_o, clk_i, rst_ni)
  `MK_ASSERT(CompleteInflight, complete |-> inflight_q != '0, clk_i, rst_ni)
  `MK_ASSERT(SlotQueue, slot_valid_q |-> 32'(slot_q.queue) == Index, clk_i, rst_ni)
  `MK_ASSERT(SlotFree, done_push_i |-> !slot_valid_q, clk_i, rst_ni)
  `MK_ASSERT(LoadRequested, record_load_i |-> record_request_o, clk_i, rst_ni)
  `MK_ASSERT(ResponseOutstanding, record_okay_i || record_error_i |-> outstanding_q, clk_i, rst_ni)
  `MK_ASSERT(ArriveFetched, arrive_i |-> sq_head_q != fetch_q, clk_i, rst_ni)
  `MK_ASSERT(RunningSizes, state_q == QueueRunning |-> size_ok(sq_size_q) && size_ok(cq_size_q),
             clk_i, rst_ni)
  `MK_ASSERT(
      RecordAddrAtTail,
      {record_addr_q, CqBaseLow'(0)} == {cq_base_q, CqBaseLow'(0)} + (HostAddrWidth'(cq_tail_q) << CqBaseLow),
      clk_i, rst_ni)
  `MK_ASSERT(
      FetchAddrAtIndex,
      {fetch_addr_q, SqBaseLow'(0)} == {sq_base_q, SqBaseLow'(0)} + (HostAddrWidth'(fetch_q) << SqBaseLow),
      clk_i, rst_ni)
  `MK_ASSERT(IssuedKept, cq_issued_q == cq_issued, clk_i, rst_ni)
  `MK_ASSERT(UsedKept, span_t'(cq_used_q) == cq_used, clk_i, rst_ni)
  `MK_ASSERT(StoppedQuiet, state_q == QueueStopped |-> !enable_q, clk_i, rst_ni)
  `MK_ASSERT(IdleDisabled, state_q == QueueIdle |-> !enable_q, clk_i, rst_ni)

endmodule
