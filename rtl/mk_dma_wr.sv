// AXI4 write engine: result bursts (ID 0) and completion records (ID 1)
//
// The packer fills a 32-beat write buffer through a beat register, and a result burst's AW goes
// out only once all of its beats are buffered, so W never waits on upstream data. W beats follow
// the AW order kept in a small FIFO. B responses are registered before they count. A failed or
// aborted store stops issuing, finishes the W beats it owes, waits for its B responses and drops
// what is left in the buffer.

`include "mk_assert.svh"

module mk_dma_wr
  import mk_pkg::*;
#(
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned AxiIdWidth = 4,
    localparam int unsigned BeatAddrWidth = AxiAddrWidth - AxiBeatBytesLog2
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 write channels
    output logic [   AxiIdWidth-1:0] m_axi_awid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_awsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_awburst_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [ AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [ AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_bid_i,
    // verilator lint_off UNUSEDSIGNAL  // SLVERR and DECERR both have bit 1 set
    input  logic [ AxiRespWidth-1:0] m_axi_bresp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,

    // Completion records
    input  logic                     cpl_req_valid_i,
    output logic                     cpl_req_ready_o,
    // verilator lint_off UNUSEDSIGNAL  // records sit below 2^AxiAddrWidth
    input  logic [HostAddrWidth-1:0] cpl_req_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cpl_t                     cpl_req_data_i,
    output logic                     cpl_rsp_valid_o,
    output logic                     cpl_rsp_error_o,

    // Result store
    input  logic        store_valid_i,
    output logic        store_ready_o,
    input  store_cmd_t  store_cmd_i,
    input  chunk_plan_t store_runs_i,
    input  logic        store_abort_i,
    output logic        store_done_o,
    output status_e     store_status_o,

    input  logic                       pts_issue_i,
    input  logic                       pts_valid_i,
    input  word_t                      pts_data_i,
    output logic                       pts_ready_o,
    input  logic                       res_valid_i,
    output logic                       res_ready_o,
    input  logic  [  AxiDataWidth-1:0] res_data_i,
    input  logic  [BeatBytesWidth-1:0] res_bytes_i,
    input  logic                       res_last_i
);

  localparam int unsigned BufferBeats = 2 * MaxBurstBeats;
  localparam int unsigned BufferPtrWidth = $clog2(BufferBeats);
  localparam int unsigned BufferCountWidth = $clog2(BufferBeats + 1);
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned WriteCountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned BurstCountWidth = $clog2(BurstQueueDepth + 1);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned CplQueueDepth = 2;
  localparam int unsigned CplCountWidth = $clog2(CplQueueDepth + 1);
  localparam int unsigned BufferWidth = AxiStrbWidth + AxiDataWidth;

  typedef enum logic [1:0] {
    StoreIdle,
    StoreRun,
    StoreStop
  } store_state_e;

  typedef struct packed {
    logic [BeatAddrWidth-1:0]  beat;
    logic [BurstBeatWidth-1:0] len;
  } burst_t;

  typedef struct packed {
    logic [BeatAddrWidth-1:0] beat;
    logic [CplSlotWidth-1:0]  slot;
    cpl_t                     record;
  } cpl_req_t;

  typedef struct packed {
    logic [CplSlotWidth-1:0] slot;
    cpl_t                    record;
  } cpl_beat_t;

  typedef struct packed {
    logic                      completion;
    logic [BurstBeatWidth-1:0] len;
  } worder_t;

  store_state_e state_q, state_d;
  status_e status_q, status_d;
  logic stopping;
  logic store_end;

  // Packer
  logic pack_start;
  logic pack_done;
  logic beat_valid, beat_ready, beat_burst_end;
  logic [  AxiDataWidth-1:0] beat_data;
  logic [  AxiStrbWidth-1:0] beat_strb;
  logic [ BeatAddrWidth-1:0] beat_burst_addr;
  logic [BurstBeatWidth-1:0] beat_burst_len;

  assign pack_start = (state_q == StoreIdle) && store_valid_i;
  assign stopping   = (state_q == StoreStop);

  mk_dma_pack #(
      .AxiAddrWidth(AxiAddrWidth)
  ) u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (pack_start),
      .cmd_i            (store_cmd_i),
      .runs_i           (store_runs_i),
      .discard_i        (stopping),
      .finish_i         (store_end),
      .packed_o         (pack_done),
      .pts_issue_i      (pts_issue_i),
      .pts_valid_i      (pts_valid_i),
      .pts_data_i       (pts_data_i),
      .pts_ready_o      (pts_ready_o),
      .res_valid_i      (res_valid_i),
      .res_ready_o      (res_ready_o),
      .res_data_i       (res_data_i),
      .res_bytes_i      (res_bytes_i),
      .res_last_i       (res_last_i),
      .beat_valid_o     (beat_valid),
      .beat_ready_i     (beat_ready),
      .beat_data_o      (beat_data),
      .beat_strb_o      (beat_strb),
      .beat_burst_end_o (beat_burst_end),
      .beat_burst_addr_o(beat_burst_addr),
      .beat_burst_len_o (beat_burst_len)
  );

  // Beat register
  // The packer's beat is registered before the buffer and the burst ring, so its byte count and
  // fill decode end at a register. The packer is given room for the beat held here as well.
  logic                         beat_valid_q;
  logic                         beat_burst_end_q;
  logic   [   AxiDataWidth-1:0] beat_data_q;
  logic   [   AxiStrbWidth-1:0] beat_strb_q;
  burst_t                       beat_burst_q;
  logic   [BurstCountWidth-1:0] burst_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q     <= 1'b0;
      beat_burst_end_q <= 1'b0;
    end else begin
      beat_valid_q     <= beat_valid;
      beat_burst_end_q <= beat_valid && beat_burst_end;
    end
  end

  // No enable, because beat_valid_q qualifies them and the emit would drive some 620 enables
  always_ff @(posedge clk_i) begin
    beat_data_q  <= beat_data;
    beat_strb_q  <= beat_strb;
    beat_burst_q <= '{beat: beat_burst_addr, len: beat_burst_len};
  end

  // Write buffer
  logic [BufferPtrWidth-1:0] buf_wr_q, buf_rd_q;
  logic [BufferCountWidth-1:0] buf_count_q;
  logic [BufferCountWidth-1:0] committed_q;
  logic buf_read, buf_read_q;
  logic [BufferWidth-1:0] buf_rdata;
  logic burst_empty, burst_pop;
  burst_t burst_head;
  logic prefetch_empty, prefetch_pop;
  logic [$clog2(PrefetchDepth+1)-1:0] prefetch_count;
  logic [BufferWidth-1:0] prefetch_head;
  logic flush_buffer;

  assign beat_ready = (32'(buf_count_q) + 32'(beat_valid_q) < BufferBeats) &&
      (32'(burst_count) + 32'(beat_burst_end_q) < BurstQueueDepth);

  mk_ram_2p #(
      .Depth(BufferBeats),
      .Width(BufferWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (beat_valid_q),
      .waddr_i(buf_wr_q),
      .wdata_i({beat_strb_q, beat_data_q}),
      .re_i   (buf_read),
      .raddr_i(buf_rd_q),
      .rdata_o(buf_rdata)
  );

  // verilator lint_off PINCONNECTEMPTY  // the room is taken from the count
  mk_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstQueueDepth)
  ) u_bursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_buffer),
      .push_i (beat_burst_end_q),
      .data_i (beat_burst_q),
      .full_o (),
      .pop_i  (burst_pop),
      .data_o (burst_head),
      .empty_o(burst_empty),
      .count_o(burst_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Committed beats are prefetched towards W
  assign buf_read = (committed_q != '0) && (32'(prefetch_count) + 32'(buf_read_q) < PrefetchDepth);

  // verilator lint_off PINCONNECTEMPTY  // the room is taken from the count
  mk_fifo #(
      .Width(BufferWidth),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (buf_read_q),
      .data_i (buf_rdata),
      .full_o (),
      .pop_i  (prefetch_pop),
      .data_o (prefetch_head),
      .empty_o(prefetch_empty),
      .count_o(prefetch_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Completion records
  cpl_req_t cpl_in, cpl_head;
  cpl_beat_t cpl_beat_in, cpl_beat;
  logic cpl_full, cpl_empty, cpl_push, cpl_pop;
  logic cpl_beat_full, cpl_beat_empty, cpl_beat_pop;
  logic [CplCountWidth-1:0] cpl_count;
  logic cpl_ready_q;

  mk_fifo #(
      .Width($bits(cpl_req_t)),
      .Depth(CplQueueDepth)
  ) u_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (cpl_push),
      .data_i (cpl_in),
      .full_o (cpl_full),
      .pop_i  (cpl_pop),
      .data_o (cpl_head),
      .empty_o(cpl_empty),
      .count_o(cpl_count)
  );

  // The ready is a register that follows the queue's room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_ready_q <= 1'b1;
    end else begin
      cpl_ready_q <= (32'(cpl_count) + 32'(cpl_push) - 32'(cpl_pop) < CplQueueDepth);
    end
  end

  assign cpl_push = cpl_req_valid_i && cpl_ready_q;

  assign cpl_in = '{
          beat: cpl_req_addr_i[AxiAddrWidth-1:AxiBeatBytesLog2],
          slot: cpl_req_addr_i[AxiBeatBytesLog2-1:CplBytesLog2],
          record: cpl_req_data_i
      };
  assign cpl_beat_in = '{slot: cpl_head.slot, record: cpl_head.record};
  assign cpl_req_ready_o = cpl_ready_q;

  // verilator lint_off PINCONNECTEMPTY  // the fill count is not needed
  mk_fifo #(
      .Width($bits(cpl_beat_t)),
      .Depth(2)
  ) u_cpl_beat (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (cpl_pop),
      .data_i (cpl_beat_in),
      .full_o (cpl_beat_full),
      .pop_i  (cpl_beat_pop),
      .data_o (cpl_beat),
      .empty_o(cpl_beat_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Write address channel
  logic aw_valid_q;
  logic [AxiIdWidth-1:0] aw_id_q;
  logic [AxiAddrWidth-1:0] aw_addr_q;
  logic [BurstBeatWidth-1:0] aw_len_q;
  logic aw_load;
  logic [WriteCountWidth-1:0] writes_q, results_q;
  logic worder_full, worder_empty, worder_pop;
  worder_t worder_in, worder_head;
  logic b_result, b_completion;

  assign aw_load = (!aw_valid_q || m_axi_awready_i) && (32'(writes_q) < MaxWrites) && !worder_full;
  assign cpl_pop = aw_load && !cpl_empty && !cpl_beat_full;
  assign burst_pop = aw_load && !cpl_pop && !burst_empty && (state_q == StoreRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (cpl_pop || burst_pop) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_pop) begin
      aw_id_q   <= AxiIdWidth'(WrIdCompletion);
      aw_addr_q <= {cpl_head.beat, AxiBeatBytesLog2'(0)};
      aw_len_q  <= '0;
    end else if (burst_pop) begin
      aw_id_q   <= AxiIdWidth'(WrIdResult);
      aw_addr_q <= {burst_head.beat, AxiBeatBytesLog2'(0)};
      aw_len_q  <= burst_head.len;
    end
  end

  assign m_axi_awid_o = aw_id_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = AxiLenWidth'(aw_len_q);
  assign m_axi_awsize_o = AxiSizeWidth'(AxiBeatBytesLog2);
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awvalid_o = aw_valid_q;

  assign worder_in = '{completion: cpl_pop, len: cpl_pop ? BurstBeatWidth'(0) : burst_head.len};

  // verilator lint_off PINCONNECTEMPTY  // the fill count is not needed
  mk_fifo #(
      .Width($bits(worder_t)),
      .Depth(MaxWrites)
  ) u_worder (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (cpl_pop || burst_pop),
      .data_i (worder_in),
      .full_o (worder_full),
      .pop_i  (worder_pop),
      .data_o (worder_head),
      .empty_o(worder_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Write data channel
  logic [BurstBeatWidth-1:0] w_beat_q;
  logic w_fire;

  always_comb begin
    if (worder_head.completion) begin
      m_axi_wvalid_o = !worder_empty && !cpl_beat_empty;
      m_axi_wdata_o  = {(AxiDataWidth / $bits(cpl_t)) {cpl_beat.record}};
      m_axi_wstrb_o  = AxiStrbWidth'({CplBytes{1'b1}}) << {cpl_beat.slot, CplBytesLog2'(0)};
      m_axi_wlast_o  = 1'b1;
    end else begin
      m_axi_wvalid_o = !worder_empty && !prefetch_empty;
      m_axi_wdata_o  = prefetch_head[AxiDataWidth-1:0];
      m_axi_wstrb_o  = prefetch_head[BufferWidth-1:AxiDataWidth];
      m_axi_wlast_o  = (w_beat_q == worder_head.len);
    end
  end

  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign worder_pop = w_fire && m_axi_wlast_o;
  assign cpl_beat_pop = w_fire && worder_head.completion;
  assign prefetch_pop = w_fire && !worder_head.completion;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= m_axi_wlast_o ? '0 : w_beat_q + 1'b1;
    end
  end

  // Buffer pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_count_q <= '0;
      committed_q <= '0;
      buf_read_q <= 1'b0;
    end else if (flush_buffer) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_count_q <= '0;
      committed_q <= '0;
      buf_read_q <= 1'b0;
    end else begin
      buf_read_q <= buf_read;
      if (beat_valid_q) begin
        buf_wr_q <= buf_wr_q + 1'b1;
      end
      if (buf_read) begin
        buf_rd_q <= buf_rd_q + 1'b1;
      end
      buf_count_q <= buf_count_q + BufferCountWidth'(beat_valid_q) - BufferCountWidth'(buf_read);
      committed_q <= committed_q + (burst_pop ? BufferCountWidth'(burst_head.len) + 1'b1 : '0) -
          BufferCountWidth'(buf_read);
    end
  end

  // Write responses
  // A response counts from its register, so that no AXI input reaches the store's end or the
  // outputs to the sequencer. The store therefore ends one cycle after its last response.
  logic b_ready_q;
  logic b_result_q, b_completion_q, b_error_q;
  logic result_error;
  logic results_settled;

  assign b_result = m_axi_bvalid_i && b_ready_q && (m_axi_bid_i == AxiIdWidth'(WrIdResult));
  assign b_completion = m_axi_bvalid_i && b_ready_q && (m_axi_bid_i == AxiIdWidth'(WrIdCompletion));
  assign result_error = b_result_q && b_error_q;
  assign results_settled = (results_q == WriteCountWidth'(b_result_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_result_q <= 1'b0;
      b_completion_q <= 1'b0;
      b_error_q <= 1'b0;
      writes_q <= '0;
      results_q <= '0;
    end else begin
      b_ready_q <= 1'b1;
      b_result_q <= b_result;
      b_completion_q <= b_completion;
      b_error_q <= m_axi_bresp_i[AxiRespErrorBit];
      writes_q <= writes_q + WriteCountWidth'(cpl_pop || burst_pop) -
          WriteCountWidth'(b_result_q || b_completion_q);
      results_q <= results_q + WriteCountWidth'(burst_pop) - WriteCountWidth'(b_result_q);
    end
  end

  assign m_axi_bready_o  = b_ready_q;
  assign cpl_rsp_valid_o = b_completion_q;
  assign cpl_rsp_error_o = b_error_q;

  // Store sequence
  logic store_finished;
  assign store_finished = pack_done && !beat_valid_q && burst_empty && (buf_count_q == '0) &&
      results_settled;
  assign flush_buffer = stopping && results_settled;

  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    unique case (state_q)
      StoreIdle: begin
        if (store_valid_i) begin
          state_d  = StoreRun;
          status_d = StOk;
        end
      end
      StoreRun: begin
        if (result_error) begin
          state_d  = StoreStop;
          status_d = StWriteError;
        end else if (store_abort_i) begin
          state_d  = StoreStop;
          status_d = StAborted;
        end else if (store_finished) begin
          state_d = StoreIdle;
        end
      end
      StoreStop: begin
        if (results_settled) begin
          state_d = StoreIdle;
        end
      end
      default: state_d = StoreIdle;
    endcase
  end

  // The store ends as it returns to idle, after it finished or, once stopped, drained
  assign store_end = (state_q != StoreIdle) && (state_d == StoreIdle);

  logic ready_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StoreIdle;
      status_q <= StOk;
      ready_q  <= 1'b1;
      done_q   <= 1'b0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      ready_q  <= (state_d == StoreIdle);
      done_q   <= store_end;
    end
  end

  assign store_ready_o  = ready_q;
  assign store_done_o   = done_q;
  assign store_status_o = status_q;

  // Assertions
  `MK_ASSERT_HANDSHAKE(AwHandshake, m_axi_awvalid_o, m_axi_awready_i, {
                       m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(WHandshake, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                    m_axi_wlast_o}, clk_i, rst_ni)
  `MK_ASSERT(
      AwNoPageCross,
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[PageBytesLog2-1:AxiBeatBytesLog2]) + 32'(m_axi_awlen_o) < 2 ** PageBeatWidth,
      clk_i, rst_ni)
  `MK_ASSERT(AwAligned, m_axi_awvalid_o |-> m_axi_awaddr_o[AxiBeatBytesLog2-1:0] == '0, clk_i,
             rst_ni)
  `MK_ASSERT(WritesInRange, 32'(writes_q) <= MaxWrites && results_q <= writes_q, clk_i, rst_ni)
  `MK_ASSERT(BufferNoOverflow, 32'(buf_count_q) <= BufferBeats, clk_i, rst_ni)
  `MK_ASSERT(CommittedBuffered, committed_q <= buf_count_q, clk_i, rst_ni)
  `MK_ASSERT(BurstQueueNoOverflow, beat_burst_end_q |-> 32'(burst_count) < BurstQueueDepth, clk_i,
             rst_ni)
  `MK_ASSERT(BeatRoom, beat_valid_q |-> 32'(buf_count_q) < BufferBeats, clk_i, rst_ni)
  `MK_ASSERT(BurstEndWithBeat, beat_burst_end_q |-> beat_valid_q, clk_i, rst_ni)
  `MK_ASSERT(NoBeatWhileStopped, beat_valid |-> !stopping, clk_i, rst_ni)
  `MK_ASSERT(ReadyIsIdle, store_ready_o == (state_q == StoreIdle), clk_i, rst_ni)
  `MK_ASSERT(DoneAfterStore, store_done_o |-> state_q == StoreIdle && $past(state_q) != StoreIdle,
             clk_i, rst_ni)
  `MK_ASSERT(PrefetchNoOverflow, buf_read_q |-> 32'(prefetch_count) < PrefetchDepth, clk_i, rst_ni)
  `MK_ASSERT(WLastPosition,
             w_fire && !worder_head.completion |-> m_axi_wlast_o == (w_beat_q == worder_head.len),
             clk_i, rst_ni)
  `MK_ASSERT(WOnlyAfterAw, m_axi_wvalid_o |-> !worder_empty, clk_i, rst_ni)
  `MK_ASSERT(BResponseExpected,
             m_axi_bvalid_i && m_axi_bready_o |-> 32'(writes_q) > 32'(b_result_q || b_completion_q),
             clk_i, rst_ni)
  `MK_ASSERT(ResultResponseExpected, b_result_q |-> results_q != '0, clk_i, rst_ni)
  `MK_ASSERT(BIdKnown, m_axi_bvalid_i && m_axi_bready_o |-> 32'(m_axi_bid_i) < 2, clk_i, rst_ni)
  `MK_ASSERT(CplReadyIsRoom, cpl_ready_q == !cpl_full, clk_i, rst_ni)
  `MK_ASSERT(CplAligned, cpl_req_valid_i |-> cpl_req_addr_i[CplBytesLog2-1:0] == '0, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(StoreValidKnown, store_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(CplValidKnown, cpl_req_valid_i, clk_i, rst_ni)

endmodule
