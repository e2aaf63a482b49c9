// Store phase of the sequencer. It takes finished jobs in table order, sends
// the result store to the DMA and the store pass to address generator 0, and
// for integer products starts carry resolution and routes the scratchpad's
// reads to it. A job that fails during its store drains what it issued
// before the store pointer moves on. A chunk step has stored its chunks
// before the pointer reaches it and is passed over, and while the chunk
// engine runs its store reads are routed by the engine's own flag.

`include "mk_assert.svh"

module mk_seq_store
  import mk_pkg::*;
#(
    parameter int unsigned NumSpms = 2,
    parameter int unsigned StSpmCopies = 5
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Job at the store pointer
    output logic        [   JobIdxWidth-1:0] ptr_o,
    input  logic                             job_valid_i,
    input  logic                             job_computed_i,
    input  logic                             job_stored_i,
    input  status_e                          job_status_i,
    input  logic                             job_loaded_a_i,
    input  logic                             job_chunk_i,
    input  opcode_e                          job_opcode_i,
    input  log_n_t                           job_log_n_i,
    input  digit_bits_t                      job_digit_bits_i,
    input  logic        [ HostAddrWidth-1:0] job_r_addr_i,
    input  logic        [ResultLenWidth-1:0] job_r_len_i,
    // Job table
    output logic        [      JobSlots-1:0] done_set_o,
    output logic        [      JobSlots-1:0] writes_open_o,
    output logic                             active_o,
    // Store pass on address generator 0
    output logic                             pass_open_o,
    input  logic                             pass_pending_i,
    input  logic                             pass_taken_i,
    input  logic                             pass_done_i,
    output logic                             pass_abort_o,
    output logic                             spm0_release_o,
    // Result store
    output logic                             store_valid_o,
    input  logic                             store_ready_i,
    output store_cmd_t                       store_cmd_o,
    output logic                             store_abort_o,
    input  logic                             store_done_i,
    // Carry resolution
    output logic                             crr_start_o,
    output digit_bits_t                      crr_digit_bits_o,
    output log_n_t                           crr_log_n_o,
    output logic        [ResultLenWidth-1:0] crr_out_bytes_o,
    input  logic                             crr_done_i,
    // Store reads of scratchpad 0
    input  logic                             spm_st_issue_i,
    input  logic                             spm_st_valid_i,
    input  logic                             crr_in_ready_i,
    input  logic                             dma_pts_ready_i,
    output logic                             crr_in_issue_o,
    output logic                             crr_in_valid_o,
    output logic                             dma_pts_issue_o,
    output logic                             dma_pts_valid_o,
    output logic        [       NumSpms-1:0] st_ready_o,
    output logic        [   StSpmCopies-1:0] st_spm_o,
    // Chunk engine
    input  logic                             chunk_active_i,
    input  logic                             chunk_int_i,
    input  logic                             chunk_spm_i,
    output logic                             reads_idle_o
);

  localparam int unsigned StoreReadCountWidth = $clog2(SpmReadLatency + 2) + 1;

  typedef enum logic [2:0] {
    StoreIdle,
    StoreIssue,
    StoreRun,
    StoreDrain
  } store_state_e;

  store_state_e store_state_q;
  logic [JobIdxWidth-1:0] store_ptr_q;
  logic store_cmd_sent_q, store_pass_sent_q, store_dma_done_q, store_pass_done_q;
  logic store_crr_done_q;
  logic store_int_q;
  logic store_released_q;
  logic store_pass_end;
  logic store_has_job, store_skip, store_is_int;
  logic [JobSlots-1:0] store_done_set;

  assign store_has_job = job_valid_i && job_computed_i && !job_stored_i;
  assign store_skip = store_has_job && ((job_status_i != StOk) || job_chunk_i);
  assign store_is_int = job_opcode_i == OpIntMul;

  // Store reads in flight
  // The address generator ends a store pass two cycles after its last read,
  // before that read's word leaves the scratchpad. A store that a write error
  // ends at once therefore waits for its words, which would otherwise be
  // routed and counted for the next job's store.
  logic [StoreReadCountWidth-1:0] store_reads_q;
  logic store_reads_idle;
  logic route_int;
  logic crr_in_issue_q, crr_in_valid_q, dma_pts_issue_q, dma_pts_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_reads_q <= '0;
    end else begin
      store_reads_q <= store_reads_q + StoreReadCountWidth'(spm_st_issue_i)
                     - StoreReadCountWidth'(spm_st_valid_i);
    end
  end

  assign store_reads_idle = (store_reads_q == '0) && !spm_st_issue_i && !crr_in_valid_q &&
      !dma_pts_valid_q;
  assign reads_idle_o = store_reads_idle;

  // Store state machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_state_q <= StoreIdle;
      store_cmd_sent_q <= 1'b0;
      store_pass_sent_q <= 1'b0;
      store_dma_done_q <= 1'b0;
      store_pass_done_q <= 1'b0;
      store_crr_done_q <= 1'b0;
      store_int_q <= 1'b0;
      store_ptr_q <= '0;
    end else begin
      unique case (store_state_q)
        StoreIdle: begin
          if (store_skip) begin
            store_ptr_q <= store_ptr_q + 1'b1;
          end else if (store_has_job) begin
            store_state_q <= StoreIssue;
            store_cmd_sent_q <= 1'b0;
            store_pass_sent_q <= 1'b0;
            store_dma_done_q <= 1'b0;
            store_pass_done_q <= 1'b0;
            store_crr_done_q <= !store_is_int;
            store_int_q <= store_is_int;
          end
        end
        StoreIssue, StoreRun: begin
          if (store_valid_o && store_ready_i) begin
            store_cmd_sent_q <= 1'b1;
          end
          if (pass_taken_i) begin
            store_pass_sent_q <= 1'b1;
            store_state_q <= StoreRun;
          end
          if (store_done_i) begin
            store_dma_done_q <= 1'b1;
          end
          if (store_pass_end) begin
            store_pass_done_q <= 1'b1;
          end
          if (crr_done_i) begin
            store_crr_done_q <= 1'b1;
          end
          if (job_status_i != StOk) begin
            store_state_q <= StoreDrain;
          end else if ((store_dma_done_q || store_done_i) &&
                       (store_pass_done_q || store_pass_end) &&
                       (store_crr_done_q || crr_done_i) && store_reads_idle) begin
            store_state_q <= StoreIdle;
            store_ptr_q   <= store_ptr_q + 1'b1;
          end
        end
        StoreDrain: begin
          if (store_done_i) begin
            store_dma_done_q <= 1'b1;
          end
          if (store_pass_end) begin
            store_pass_done_q <= 1'b1;
          end
          if ((store_dma_done_q || store_done_i || !store_cmd_sent_q) &&
              (store_pass_done_q || store_pass_end || !store_pass_sent_q) && store_reads_idle) begin
            store_state_q <= StoreIdle;
            store_ptr_q   <= store_ptr_q + 1'b1;
          end
        end
        default: store_state_q <= StoreIdle;
      endcase
    end
  end

  assign ptr_o = store_ptr_q;
  assign active_o = store_state_q != StoreIdle;

  // A job that fails or is aborted during its store keeps its range closed
  // until the store has drained, because its issued writes still land.
  always_comb begin
    writes_open_o = '0;
    writes_open_o[store_ptr_q] = (store_state_q != StoreIdle);
  end

  always_comb begin
    store_done_set = '0;
    if ((store_state_q == StoreIdle) && store_skip) begin
      store_done_set[store_ptr_q] = 1'b1;
    end
    if ((store_state_q == StoreIssue || store_state_q == StoreRun) &&
        (job_status_i == StOk) && (store_dma_done_q || store_done_i) &&
        (store_pass_done_q || store_pass_end) &&
        (store_crr_done_q || crr_done_i) && store_reads_idle) begin
      store_done_set[store_ptr_q] = 1'b1;
    end
    if ((store_state_q == StoreDrain) &&
        (store_dma_done_q || store_done_i || !store_cmd_sent_q) &&
        (store_pass_done_q || store_pass_end || !store_pass_sent_q) && store_reads_idle) begin
      store_done_set[store_ptr_q] = 1'b1;
    end
  end

  assign done_set_o = store_done_set;

  // DMA store and carry resolution
  // The command follows the job at the pointer while the store is idle and
  // holds from its start, a cycle before it is offered, so no pointer mux
  // sits in front of the DMA and carry resolution.
  store_cmd_t  store_cmd_q;
  digit_bits_t crr_digit_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_cmd_q <= '0;
      crr_digit_bits_q <= '0;
    end else if (store_state_q == StoreIdle) begin
      store_cmd_q.addr <= job_r_addr_i;
      store_cmd_q.len <= job_r_len_i;
      store_cmd_q.is_int <= store_is_int;
      store_cmd_q.log_n <= job_log_n_i;
      crr_digit_bits_q <= job_digit_bits_i;
    end
  end

  assign store_cmd_o = store_cmd_q;
  // The command's valid leaves a register. It is offered in the first
  // cycle of the store and drops once taken or a cycle after the job fails,
  // and the abort waits while it is up, so a command taken in that cycle is
  // aborted like the rest of the store.
  logic store_valid_q;
  logic store_valid_d;

  assign store_valid_d = ((store_state_q == StoreIdle) && store_has_job && !store_skip) ||
      ((store_state_q == StoreIssue) && !store_cmd_sent_q && !(store_valid_q && store_ready_i) &&
       (job_status_i == StOk));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= store_valid_d;
    end
  end

  assign store_valid_o = store_valid_q;
  assign store_abort_o = (store_state_q != StoreIdle) && (job_status_i != StOk);

  assign crr_start_o = store_valid_o && store_ready_i && store_int_q;
  assign crr_digit_bits_o = crr_digit_bits_q;
  assign crr_log_n_o = store_cmd_q.log_n;
  assign crr_out_bytes_o = store_cmd_q.len;

  // Store reads go to carry resolution for integers, to the DMA for points
  // The route comes from a copy taken at the store's start, because the
  // table read at the store pointer is too slow for carry resolution's
  // credit. Store reads happen only between that start and the pointer's
  // next step. The issue and strobe leave from registers, and each consumer
  // registers the store data a cycle after the scratchpad gives it, so the
  // word meets its strobe there.
  assign route_int = chunk_active_i ? chunk_int_i : store_int_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crr_in_issue_q  <= 1'b0;
      crr_in_valid_q  <= 1'b0;
      dma_pts_issue_q <= 1'b0;
      dma_pts_valid_q <= 1'b0;
    end else begin
      crr_in_issue_q  <= spm_st_issue_i && route_int;
      crr_in_valid_q  <= spm_st_valid_i && route_int;
      dma_pts_issue_q <= spm_st_issue_i && !route_int;
      dma_pts_valid_q <= spm_st_valid_i && !route_int;
    end
  end

  assign crr_in_issue_o  = crr_in_issue_q;
  assign crr_in_valid_o  = crr_in_valid_q;
  assign dma_pts_issue_o = dma_pts_issue_q;
  assign dma_pts_valid_o = dma_pts_valid_q;

  // Store read ready, one register per scratchpad
  // The consumers' ready flops reach the address generators through these,
  // so each consumer charges every read that its last readies may still
  // grant. The scratchpad changes only while no store read is in flight and
  // before its store pass is offered, so the ready may follow it a cycle
  // late.
  logic [NumSpms-1:0] st_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_ready_q <= '0;
    end else begin
      for (int s = 0; s < NumSpms; s++) begin
        st_ready_q[s] <= (route_int ? crr_in_ready_i : dma_pts_ready_i) && (chunk_spm_i == 1'(s));
      end
    end
  end

  assign st_ready_o = st_ready_q;

  // Store source, one copy per group of its receivers
  // The copies follow the chunk engine's register a cycle late. It changes
  // only while no store read is in flight, and the next store pass is
  // offered, taken and issued after that, so the lag never meets a word.
  (* keep *) logic [StSpmCopies-1:0] st_spm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_spm_q <= '0;
    end else begin
      st_spm_q <= {StSpmCopies{chunk_spm_i}};
    end
  end

  assign st_spm_o = st_spm_q;

  // Store pass
  assign pass_open_o = (store_state_q == StoreIssue) && store_cmd_sent_q &&
      !store_pass_sent_q && !pass_pending_i;

  // Scratchpad 0 was released when the store pass ended, so the next job's
  // load may already run on address generator 0 while the store drains
  assign pass_abort_o = (store_state_q == StoreDrain) && store_pass_sent_q && !store_pass_done_q;

  // Release of scratchpad 0
  // The owner lets go when its store reads end or it fails. Other passes of
  // address generator 0 end while a store waits for its responses, so only
  // the first done after the store pass is the store's.
  assign store_pass_end = pass_done_i && store_pass_sent_q && !store_pass_done_q;
  assign spm0_release_o = store_pass_end ||
      ((store_done_set[store_ptr_q]) && !store_released_q && job_loaded_a_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_released_q <= 1'b0;
    end else if (|store_done_set) begin
      store_released_q <= 1'b0;
    end else if (store_pass_end) begin
      store_released_q <= 1'b1;
    end
  end

  // Assertions
  `MK_ASSERT(StoreAfterCompute, store_has_job |-> job_computed_i, clk_i, rst_ni)
  `MK_ASSERT(StoreTakenWhileGood,
             pass_taken_i |-> store_state_q == StoreIssue && job_status_i == StOk, clk_i, rst_ni)
  `MK_ASSERT(StoreWordInItsStore, spm_st_valid_i |-> store_state_q != StoreIdle || chunk_active_i,
             clk_i, rst_ni)
  `MK_ASSERT(StoreReadsCounted, spm_st_valid_i |-> store_reads_q != '0, clk_i, rst_ni)
  `MK_ASSERT(StoreRouteKept,
             (spm_st_issue_i || spm_st_valid_i) && !chunk_active_i |-> store_int_q == store_is_int,
             clk_i, rst_ni)
  // The consumer that gave a read's ready is the one that takes it
  `MK_ASSERT(StoreRouteHeldForReady, spm_st_issue_i |-> route_int == $past(route_int, 2), clk_i,
             rst_ni)
  // The source copies change only between store reads, and never split
  `MK_ASSERT(StSpmCopiesAgree, st_spm_q == {StSpmCopies{st_spm_q[0]}}, clk_i, rst_ni)
  `MK_ASSERT(StoreSourceChangesIdle, st_spm_q[0] != chunk_spm_i |-> store_reads_idle, clk_i, rst_ni)
  `MK_ASSERT(StoreSourceSettled, spm_st_issue_i |-> st_spm_q[0] == chunk_spm_i, clk_i, rst_ni)
  // A registered strobe leaves for the consumer of the read's own route
  `MK_ASSERT(StoreStrobeRouted, crr_in_valid_q |-> !dma_pts_valid_q, clk_i, rst_ni)
  `MK_ASSERT(StoreValidInIssue, store_valid_q |-> store_state_q == StoreIssue && !store_cmd_sent_q,
             clk_i, rst_ni)
  `MK_ASSERT(ChunkSkippedIdle, job_chunk_i && store_has_job |-> store_state_q == StoreIdle, clk_i,
             rst_ni)
  // The store read count above is sized for this latency. The check waits
  // for that many cycles after a reset, because a read issued before a short
  // reset is dropped by the scratchpad.
`ifdef MK_ASSERT_ON
  localparam int unsigned SettleWidth = $clog2(SpmReadLatency + 1);

  logic [SettleWidth-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q == SettleWidth'(SpmReadLatency);
`endif
  `MK_ASSERT(StoreReadLatency, settled |-> spm_st_valid_i == $past(spm_st_issue_i, SpmReadLatency),
             clk_i, rst_ni)

endmodule
