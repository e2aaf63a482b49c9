// Chunk engine of the sequencer. It runs one chunk step of a large job (a
// cross, interleave, de-interleave or carry pass) as a stream of chunks.
// Chunk c is loaded on DMA slot and address generator s = c mod 2 and then
// stored from scratchpad s, while chunk c + 1 loads on the other side.
// Datapath 0 turns to a chunk's scratchpad only after the previous chunk's
// load pass has ended. An error or abort stops the issue and drains what
// was issued before the step ends.

`include "mk_assert.svh"

module mk_seq_chunk
  import mk_pkg::*;
#(
    parameter  int unsigned MaxLogN = 16,
    localparam int unsigned NumSpms = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Step at the head of the job table
    input  logic                              start_i,
    input  step_kind_e                        kind_i,
    input  logic                              negacyclic_i,
    input  log_n_t                            big_log_n_i,
    input  logic                              is_int_i,
    input  digit_bits_t                       digit_bits_i,
    input  logic        [  HostAddrWidth-1:0] src_addr_i,
    input  logic        [OperandLenWidth-1:0] src_len_i,
    input  logic        [  HostAddrWidth-1:0] dst_addr_i,
    input  logic        [ ResultLenWidth-1:0] out_bytes_i,
    // Step status: good now and after this edge, or failed already
    input  logic                              ok_i,
    input  logic                              failed_i,
    output logic                              active_o,
    output logic                              done_o,
    // DMA loads, with the next values for the sequencer's port registers.
    // A new command is given on load_cmd_o and load_plan_o with ld_issue_o.
    output logic        [        NumSpms-1:0] load_valid_o,
    output logic        [        NumSpms-1:0] ld_valid_next_o,
    input  logic        [        NumSpms-1:0] load_ready_i,
    output logic        [        NumSpms-1:0] ld_issue_o,
    output load_cmd_t                         load_cmd_o,
    output load_plan_t                        load_plan_o,
    output logic        [        NumSpms-1:0] load_abort_o,
    output logic        [        NumSpms-1:0] ld_abort_next_o,
    input  logic        [        NumSpms-1:0] load_done_i,
    // Address generator passes
    output logic        [        NumSpms-1:0] pass_offer_o,
    output pass_cmd_t   [        NumSpms-1:0] pass_cmd_o,
    input  logic        [        NumSpms-1:0] pass_grant_i,
    input  logic        [        NumSpms-1:0] pass_taken_i,
    output logic        [        NumSpms-1:0] pass_abort_o,
    input  logic        [        NumSpms-1:0] pass_done_i,
    // DMA store
    output logic                              store_valid_o,
    input  logic                              store_ready_i,
    output store_cmd_t                        store_cmd_o,
    output chunk_plan_t                       store_runs_o,
    output logic                              store_abort_o,
    input  logic                              store_done_i,
    // Carry resolution
    output logic                              crr_start_o,
    output logic                              crr_chain_o,
    output logic                              crr_more_o,
    output logic                              crr_last_o,
    output digit_bits_t                       crr_digit_bits_o,
    output log_n_t                            crr_log_n_o,
    output logic        [ ResultLenWidth-1:0] crr_out_bytes_o,
    input  logic                              crr_done_i,
    // Store reads
    input  logic                              reads_idle_i,
    output logic                              st_spm_o,
    output logic                              st_int_o,
    // Datapath 0 and its twiddles
    output logic                              route_turn_o,
    output logic                              route_spm_o,
    output logic                              tw_flush_o,
    output logic                              tw_flush_next_o
);

  // Chunks of 16,384 points, or N1 where that is smaller
  localparam int unsigned ChunkLogLimit = 14;
  localparam int unsigned ChunkLog = (MaxLogN < ChunkLogLimit) ? MaxLogN : ChunkLogLimit;
  localparam int unsigned ChunkCountWidth = ChunkIdxWidth + 1;
  localparam int unsigned PointBytesLog2 = 3;
  localparam int unsigned ByteBitsLog2 = 3;
  localparam int unsigned LanesLog2 = LaneIdxWidth;
  localparam logic [OperandLenWidth-1:0] ChunkBytes = OperandLenWidth'(1) << (ChunkLog + 3);
  localparam logic [PassOffsetWidth-1:0] SegmentBytes =
      PassOffsetWidth'(1) << (MaxLogN + PointBytesLog2);

  typedef enum logic [1:0] {
    ChunkIdle,
    ChunkRun,
    ChunkDrain,
    ChunkFlush
  } chunk_state_e;

  typedef logic [ChunkCountWidth-1:0] chunk_count_t;
  typedef logic [PassOffsetWidth-1:0] offset_t;

  chunk_state_e state_q;
  logic active_q;

  // Step
  chunk_pass_e pass_q;
  chunk_order_e order_q;
  logic negacyclic_q, carry_q, interleave_q, linear_q, via_dp_q, digits_q;
  digit_bits_t digit_bits_q;
  log_n_t load_log_n_q;
  logic [SplitLogWidth-1:0] split_q;
  chunk_count_t chunks_q;
  logic [HostAddrWidth-1:0] src_addr_q, dst_addr_q;
  logic [OperandLenWidth-1:0] src_len_q;
  logic [ ResultLenWidth-1:0] out_bytes_q;
  offset_t segment_stride_q, group_stride_q, chunk_stride_q, run_stride_q;

  // Chunk counters: next DMA load, next load pass, next store
  chunk_count_t ld_next_q, lp_next_q, st_next_q;
  offset_t ld_offset_q, st_offset_q;
  // Operand bytes left for the de-interleave's linear loads
  logic [OperandLenWidth-1:0] ld_left_q;
  logic ld_cut_q;
  logic ld_full;
  logic [HostAddrWidth-1:0] ld_addr_q, st_addr_q;

  // Per scratchpad
  logic [NumSpms-1:0] claimed_q, dma_busy_q, dma_done_q, filled_q;
  logic [NumSpms-1:0] agu_busy_q, agu_taken_q, agu_store_q;
  logic dp_busy_q;

  // Offers
  logic ld_valid_q, ld_valid_d;
  logic ld_slot_q, ld_slot_d;
  logic [NumSpms-1:0] dma_busy_d;
  logic [NumSpms-1:0] pass_offer_q;
  pass_cmd_t [NumSpms-1:0] pass_cmd_q;

  // Store phase of one chunk, and the carry step's one store
  logic st_busy_q, st_pass_q, st_pass_done_q, st_sent_q;
  logic st_valid_q, st_dma_busy_q, st_dma_done_q;
  store_cmd_t  st_cmd_q;
  chunk_plan_t st_runs_q;
  logic crr_start_q, crr_chain_q, crr_more_q, crr_last_q, crr_wait_q;
  // Carry resolution keeps a chain from its first chunk to the end of its last
  logic crr_open_q;
  logic st_spm_q;
  logic route_turn_q, route_spm_q;

  logic run;
  logic ld_s, lp_s, st_s;
  logic ld_want, ld_take, lp_want, st_want, st_pass_want, st_end, st_take;
  logic all_stored, drained;
  pass_cmd_t load_pass, store_pass;
  load_cmd_t   next_load;
  load_plan_t  next_plan;
  store_cmd_t  next_store;
  chunk_plan_t next_runs;

  assign run = state_q == ChunkRun;
  assign ld_s = ld_next_q[0];
  assign lp_s = lp_next_q[0];
  assign st_s = st_next_q[0];

  // Issue conditions
  // A chunk's DMA load claims its scratchpad, which the store two chunks
  // back has emptied, and its load pass waits for the previous chunk's load
  // pass to end when both go through datapath 0. Issue stops on the
  // registered status, a cycle after an error, so that the error inputs do
  // not reach the wide command enables. What is offered in that cycle is
  // aborted like the rest, and pass offers are also held back by ok_i.
  assign ld_want = run && !failed_i && !ld_valid_q && (ld_next_q != chunks_q) && !claimed_q[ld_s];
  assign ld_take = ld_valid_q && load_ready_i[ld_slot_q];
  assign lp_want = run && !failed_i && (lp_next_q != ld_next_q) && !agu_busy_q[lp_s] &&
      (!via_dp_q || !dp_busy_q);
  assign st_want = run && !failed_i && !st_busy_q && (st_next_q != chunks_q) && filled_q[st_s] &&
      dma_done_q[st_s] && (!carry_q || st_sent_q);
  assign st_pass_want = run && !failed_i && st_busy_q && !st_pass_q && !agu_busy_q[st_s] &&
      (carry_q ? crr_wait_q : st_sent_q);
  assign st_take = st_valid_q && store_ready_i;
  assign ld_full = !ld_cut_q || (ld_left_q >= ChunkBytes);
  assign st_end = run && st_busy_q && st_pass_done_q && reads_idle_i &&
      (carry_q ? !crr_wait_q : st_dma_done_q) && !crr_start_q;
  assign all_stored = st_next_q == chunks_q;

  // Commands
  always_comb begin
    load_pass = '0;
    load_pass.op = AguLoad;
    load_pass.xform = XformMulForward;
    load_pass.log_n = log_n_t'(MaxLogN);
    load_pass.chunk = '{pass: pass_q, split_log: split_q};
    load_pass.large_job.negacyclic = negacyclic_q;
    load_pass.large_job.chunk = lp_next_q[ChunkIdxWidth-1:0];

    store_pass = '0;
    store_pass.op = AguStore;
    store_pass.xform = XformMulForward;
    store_pass.log_n = log_n_t'(MaxLogN);
    store_pass.chunk = '{pass: pass_q, split_log: split_q};
    store_pass.large_job.negacyclic = negacyclic_q;
    store_pass.large_job.chunk = st_next_q[ChunkIdxWidth-1:0];

    next_load = '0;
    next_load.addr = linear_q ? ld_addr_q : src_addr_q;
    next_load.len = !linear_q ? src_len_q : ld_full ? ChunkBytes : ld_left_q;
    next_load.is_int = digits_q;
    next_load.digit_bits = digits_q ? digit_bits_q : '0;
    next_load.log_n = load_log_n_q;

    next_plan = '0;
    next_plan.datapath = via_dp_q;
    next_plan.linear = linear_q;
    if (!linear_q) begin
      next_plan.chunk = '{
          order: order_q,
          split_log: split_q,
          segment_stride: segment_stride_q,
          quarter_stride: group_stride_q,
          offset: ld_offset_q
      };
    end

    next_store = '0;
    next_store.addr = interleave_q ? st_addr_q : dst_addr_q;
    next_store.len = ResultLenWidth'(ChunkBytes);
    next_store.log_n = log_n_t'(ChunkLog);

    next_runs = '0;
    if (!interleave_q) begin
      next_runs = '{
          order: PlanSegments,
          split_log: split_q,
          segment_stride: SegmentBytes,
          quarter_stride: '0,
          offset: st_offset_q
      };
    end
  end

  // Strides of a step, in bytes: 8 per point, b/8 per digit
  function automatic offset_t point_or_digit_bytes(input logic digits, input digit_bits_t bits,
                                                   input int unsigned count_log2);
    if (digits) begin
      return offset_t'(bits) << (count_log2 - ByteBitsLog2);
    end
    return offset_t'(1) << (count_log2 + PointBytesLog2);
  endfunction

  // Step state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ChunkIdle;
      active_q <= 1'b0;
      pass_q <= ChunkOff;
      order_q <= PlanCross;
      negacyclic_q <= 1'b0;
      carry_q <= 1'b0;
      interleave_q <= 1'b0;
      linear_q <= 1'b0;
      via_dp_q <= 1'b0;
      digits_q <= 1'b0;
      digit_bits_q <= '0;
      load_log_n_q <= '0;
      split_q <= '0;
      chunks_q <= '0;
      src_addr_q <= '0;
      dst_addr_q <= '0;
      src_len_q <= '0;
      out_bytes_q <= '0;
      segment_stride_q <= '0;
      group_stride_q <= '0;
      chunk_stride_q <= '0;
      run_stride_q <= '0;
    end else begin
      unique case (state_q)
        ChunkIdle: begin
          if (start_i) begin
            automatic logic [SplitLogWidth-1:0] split;
            automatic logic neg_cross, digits;
            split = SplitLogWidth'(big_log_n_i - log_n_t'(MaxLogN));
            neg_cross = (kind_i == StepCrossForward) && negacyclic_i;
            digits = (kind_i == StepCrossForward) && is_int_i;
            state_q  <= ChunkRun;
            active_q <= 1'b1;
            unique case (kind_i)
              StepCrossForward: pass_q <= negacyclic_i ? ChunkCrossNegacyclic : ChunkCross;
              StepCrossInverse: pass_q <= ChunkCrossInverse;
              StepInterleave: pass_q <= ChunkInterleave;
              StepDeinterleave: pass_q <= ChunkDeinterleave;
              default: pass_q <= ChunkCarry;
            endcase
            if (neg_cross) begin
              order_q <= PlanNegacyclic;
            end else if (kind_i == StepInterleave) begin
              order_q <= PlanInterleave;
            end else begin
              order_q <= PlanCross;
            end
            negacyclic_q <= negacyclic_i;
            carry_q <= kind_i == StepCarry;
            interleave_q <= kind_i == StepInterleave;
            linear_q <= (kind_i == StepDeinterleave) || (kind_i == StepCarry);
            via_dp_q <= kind_i != StepCarry;
            digits_q <= digits;
            digit_bits_q <= digit_bits_i;
            load_log_n_q <= log_n_t'(ChunkLog) + log_n_t'(neg_cross);
            split_q <= split;
            chunks_q <= chunk_count_t'(1) << (big_log_n_i - log_n_t'(ChunkLog));
            src_addr_q <= src_addr_i;
            dst_addr_q <= dst_addr_i;
            src_len_q <= src_len_i;
            out_bytes_q <= out_bytes_i;
            // Lanes of segments N1 apart, groups R (or R') apart, chunks Q apart
            segment_stride_q <= point_or_digit_bytes(digits, digit_bits_i, MaxLogN);
            group_stride_q <= neg_cross ? point_or_digit_bytes(
                1'b0, '0, ChunkLog - 3
            ) : point_or_digit_bytes(
                digits, digit_bits_i, ChunkLog - LanesLog2
            );
            chunk_stride_q <= point_or_digit_bytes(digits, digit_bits_i, ChunkLog) >> split;
            run_stride_q <= point_or_digit_bytes(1'b0, '0, ChunkLog) >> split;
          end
        end
        ChunkRun: begin
          if (failed_i) begin
            state_q <= ChunkDrain;
          end else if (all_stored && (!carry_q || st_dma_done_q)) begin
            state_q  <= ChunkIdle;
            active_q <= 1'b0;
          end
        end
        ChunkDrain: begin
          if (drained) begin
            state_q <= ChunkFlush;
          end
        end
        ChunkFlush: begin
          state_q  <= ChunkIdle;
          active_q <= 1'b0;
        end
        default: state_q <= ChunkIdle;
      endcase
    end
  end

  // Loads and passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_next_q <= '0;
      lp_next_q <= '0;
      ld_offset_q <= '0;
      ld_addr_q <= '0;
      ld_left_q <= '0;
      ld_cut_q <= 1'b0;
      claimed_q <= '0;
      dma_busy_q <= '0;
      dma_done_q <= '0;
      filled_q <= '0;
      agu_busy_q <= '0;
      agu_taken_q <= '0;
      agu_store_q <= '0;
      dp_busy_q <= 1'b0;
      ld_valid_q <= 1'b0;
      ld_slot_q <= 1'b0;
      pass_offer_q <= '0;
      pass_cmd_q <= '0;
      route_turn_q <= 1'b0;
      route_spm_q <= 1'b0;
    end else begin
      route_turn_q <= 1'b0;
      if ((state_q == ChunkIdle) && start_i) begin
        ld_next_q <= '0;
        lp_next_q <= '0;
        ld_offset_q <= '0;
        ld_addr_q <= src_addr_i;
        // The de-interleave reads the operand up to its end, the carry all of R1
        ld_left_q <= src_len_i;
        ld_cut_q <= kind_i == StepDeinterleave;
        claimed_q <= '0;
        dma_done_q <= '0;
        filled_q <= '0;
        agu_store_q <= '0;
        dp_busy_q <= 1'b0;
      end

      // DMA loads: the offer holds until taken, and an abort follows
      ld_valid_q <= ld_valid_d;
      ld_slot_q  <= ld_slot_d;
      dma_busy_q <= dma_busy_d;
      if (ld_want) begin
        claimed_q[ld_s] <= 1'b1;
        ld_next_q <= ld_next_q + 1'b1;
        ld_offset_q <= ld_offset_q + chunk_stride_q;
        ld_addr_q <= ld_addr_q + HostAddrWidth'(ChunkBytes);
        ld_left_q <= ld_full ? ld_left_q - ChunkBytes : '0;
      end
      for (int s = 0; s < NumSpms; s++) begin
        if (!(ld_take && (ld_slot_q == 1'(s))) && load_done_i[s] && dma_busy_q[s]) begin
          dma_done_q[s] <= 1'b1;
        end
      end

      // Passes, one at a time on each address generator
      if (lp_want) begin
        pass_offer_q[lp_s] <= 1'b1;
        pass_cmd_q[lp_s] <= load_pass;
        agu_busy_q[lp_s] <= 1'b1;
        agu_store_q[lp_s] <= 1'b0;
        lp_next_q <= lp_next_q + 1'b1;
        if (via_dp_q) begin
          dp_busy_q <= 1'b1;
          route_turn_q <= 1'b1;
          route_spm_q <= lp_s;
        end
      end
      if (st_pass_want) begin
        pass_offer_q[st_s] <= 1'b1;
        pass_cmd_q[st_s]   <= store_pass;
        agu_busy_q[st_s]   <= 1'b1;
        agu_store_q[st_s]  <= 1'b1;
      end
      for (int s = 0; s < NumSpms; s++) begin
        if (pass_grant_i[s]) begin
          pass_offer_q[s] <= 1'b0;
        end
        if (pass_taken_i[s]) begin
          agu_taken_q[s] <= 1'b1;
        end
        if (pass_done_i[s] && agu_taken_q[s]) begin
          agu_busy_q[s]  <= 1'b0;
          agu_taken_q[s] <= 1'b0;
          if (!agu_store_q[s]) begin
            filled_q[s] <= 1'b1;
            dp_busy_q   <= 1'b0;
          end
        end
        // An offer not granted before the step failed is withdrawn
        if ((state_q == ChunkDrain) && pass_offer_q[s] && !pass_grant_i[s]) begin
          pass_offer_q[s] <= 1'b0;
          agu_busy_q[s]   <= 1'b0;
        end
      end

      // A stored chunk frees its scratchpad
      if (st_end) begin
        claimed_q[st_s]  <= 1'b0;
        filled_q[st_s]   <= 1'b0;
        dma_done_q[st_s] <= 1'b0;
      end
    end
  end

  // Stores
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_next_q <= '0;
      st_offset_q <= '0;
      st_addr_q <= '0;
      st_busy_q <= 1'b0;
      st_pass_q <= 1'b0;
      st_pass_done_q <= 1'b0;
      st_sent_q <= 1'b0;
      st_valid_q <= 1'b0;
      st_dma_busy_q <= 1'b0;
      st_dma_done_q <= 1'b0;
      st_cmd_q <= '0;
      st_runs_q <= '0;
      crr_start_q <= 1'b0;
      crr_chain_q <= 1'b0;
      crr_more_q <= 1'b0;
      crr_last_q <= 1'b0;
      crr_wait_q <= 1'b0;
      crr_open_q <= 1'b0;
      st_spm_q <= 1'b0;
    end else begin
      crr_start_q <= 1'b0;
      crr_chain_q <= 1'b0;
      crr_more_q  <= 1'b0;
      if ((state_q == ChunkIdle) && start_i) begin
        st_next_q <= '0;
        st_offset_q <= '0;
        st_addr_q <= dst_addr_i;
        st_busy_q <= 1'b0;
        st_pass_q <= 1'b0;
        st_pass_done_q <= 1'b0;
        st_sent_q <= 1'b0;
        st_dma_done_q <= 1'b0;
        crr_last_q <= 1'b0;
        crr_wait_q <= 1'b0;
        // The carry step stores the whole result as one integer store
        if (kind_i == StepCarry) begin
          st_valid_q <= 1'b1;
          st_cmd_q   <= '{addr: dst_addr_i, len: out_bytes_i, is_int: 1'b1, log_n: big_log_n_i};
          st_runs_q  <= '0;
        end
      end

      if (st_want) begin
        st_busy_q <= 1'b1;
        st_spm_q  <= st_s;
        // Carry resolution never starts in the cycle its abort begins
        if (carry_q && ok_i) begin
          crr_start_q <= 1'b1;
          crr_chain_q <= st_next_q != '0;
          crr_more_q  <= st_next_q != (chunks_q - 1'b1);
          crr_last_q  <= st_next_q == (chunks_q - 1'b1);
          crr_wait_q  <= 1'b1;
        end else if (!carry_q) begin
          st_valid_q <= 1'b1;
          st_cmd_q   <= next_store;
          st_runs_q  <= next_runs;
          st_sent_q  <= 1'b0;
        end
      end

      if (st_take) begin
        st_valid_q <= 1'b0;
        st_dma_busy_q <= 1'b1;
        st_sent_q <= 1'b1;
      end else if (store_done_i && st_dma_busy_q) begin
        st_dma_busy_q <= 1'b0;
        st_dma_done_q <= 1'b1;
      end

      if (crr_done_i && crr_wait_q && !crr_start_q) begin
        crr_wait_q <= 1'b0;
      end
      if (crr_start_q) begin
        crr_open_q <= 1'b1;
      end else if (crr_done_i && crr_wait_q && crr_last_q) begin
        crr_open_q <= 1'b0;
      end
      if (st_pass_want) begin
        st_pass_q <= 1'b1;
      end
      for (int s = 0; s < NumSpms; s++) begin
        if (pass_done_i[s] && agu_taken_q[s] && agu_store_q[s]) begin
          st_pass_done_q <= 1'b1;
        end
      end

      if (st_end) begin
        st_busy_q <= 1'b0;
        st_pass_q <= 1'b0;
        st_pass_done_q <= 1'b0;
        st_next_q <= st_next_q + 1'b1;
        st_offset_q <= st_offset_q + run_stride_q;
        st_addr_q <= st_addr_q + HostAddrWidth'(ChunkBytes);
        if (!carry_q) begin
          st_dma_done_q <= 1'b0;
        end
      end

      // The abort is held until the store pass has ended and its reads have
      // landed, because carry resolution still takes them while aborted
      if (state_q == ChunkDrain) begin
        crr_wait_q <= 1'b0;
        if (reads_idle_i && ((agu_busy_q & agu_store_q) == '0)) begin
          crr_open_q <= 1'b0;
        end
      end
      if (done_o) begin
        st_spm_q <= 1'b0;
      end
    end
  end

  // Next load offer and DMA occupancy
  always_comb begin
    ld_valid_d = ld_valid_q;
    ld_slot_d  = ld_slot_q;
    dma_busy_d = dma_busy_q;
    if (ld_want) begin
      ld_valid_d = 1'b1;
      ld_slot_d  = ld_s;
    end else if (ld_take) begin
      ld_valid_d = 1'b0;
    end
    for (int s = 0; s < NumSpms; s++) begin
      if (ld_take && (ld_slot_q == 1'(s))) begin
        dma_busy_d[s] = 1'b1;
      end else if (load_done_i[s] && dma_busy_q[s]) begin
        dma_busy_d[s] = 1'b0;
      end
    end
  end

  // A failed step waits for every load, pass, store and store read it issued
  assign drained = !ld_valid_q && (dma_busy_q == '0) && ((agu_busy_q & ~pass_offer_q) == '0) &&
      !st_valid_q && !st_dma_busy_q && !crr_open_q && reads_idle_i;

  assign active_o = active_q;
  assign done_o = (run && !failed_i && all_stored && (!carry_q || st_dma_done_q)) ||
      (state_q == ChunkFlush);

  // The step's status after this edge is ok_i, so the abort's next value
  // uses it where the abort itself uses failed_i
  for (genvar s = 0; s < NumSpms; s++) begin : g_out
    assign load_valid_o[s] = ld_valid_q && (ld_slot_q == 1'(s));
    assign ld_valid_next_o[s] = ld_valid_d && (ld_slot_d == 1'(s));
    assign ld_issue_o[s] = ld_want && (ld_s == 1'(s));
    assign load_abort_o[s] = failed_i && dma_busy_q[s];
    assign ld_abort_next_o[s] = !ok_i && dma_busy_d[s];
    assign pass_abort_o[s] = failed_i && agu_taken_q[s];
  end

  assign load_cmd_o = next_load;
  assign load_plan_o = next_plan;
  assign pass_offer_o = pass_offer_q & {NumSpms{ok_i}};
  assign pass_cmd_o = pass_cmd_q;

  assign store_valid_o = st_valid_q;
  assign store_cmd_o = st_cmd_q;
  assign store_runs_o = st_runs_q;
  // Carry resolution takes the store's abort, so it is held while a chain is open
  assign store_abort_o = failed_i && (st_dma_busy_q || crr_open_q);

  assign crr_start_o = crr_start_q;
  assign crr_chain_o = crr_chain_q;
  assign crr_more_o = crr_more_q;
  assign crr_last_o = crr_last_q;
  assign crr_digit_bits_o = digit_bits_q;
  assign crr_log_n_o = log_n_t'(ChunkLog);
  assign crr_out_bytes_o = out_bytes_q;

  assign st_spm_o = st_spm_q;
  assign st_int_o = carry_q && active_q;
  assign route_turn_o = route_turn_q;
  assign route_spm_o = route_spm_q;
  assign tw_flush_o = state_q == ChunkFlush;
  assign tw_flush_next_o = (state_q == ChunkDrain) && drained;

  // Assertions
  `MK_ASSERT_HANDSHAKE(ChunkLoad, ld_valid_q, load_ready_i[ld_slot_q], ld_slot_q, clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(ChunkStore, st_valid_q, store_ready_i, {st_cmd_q, st_runs_q}, clk_i, rst_ni)
  // An abort raised beside an offer is raised for the command taken in that cycle
  for (genvar s = 0; s < NumSpms; s++) begin : g_abort_gap_check
    `MK_ASSERT(AbortGapOwnCommand, load_valid_o[s] && ld_abort_next_o[s] |-> ld_take, clk_i, rst_ni)
  end
  `MK_ASSERT(StartWhenIdle, start_i |-> state_q == ChunkIdle, clk_i, rst_ni)
  `MK_ASSERT(OnePassPerGenerator, !(lp_want && st_pass_want && (lp_s == st_s)), clk_i, rst_ni)
  `MK_ASSERT(GrantOnlyOffered, (pass_grant_i & ~pass_offer_o) == '0, clk_i, rst_ni)
  `MK_ASSERT(RouteTurnsWhenEmpty, route_turn_q |-> $past(!dp_busy_q), clk_i, rst_ni)
  `MK_ASSERT(LoadsInChunkOrder, lp_next_q <= ld_next_q && st_next_q <= lp_next_q, clk_i, rst_ni)
  `MK_ASSERT(ChunksInRange, 32'(ld_next_q) <= (32'd1 << ChunkIdxWidth), clk_i, rst_ni)
  `MK_ASSERT(StoreReadsOwnSpm, !reads_idle_i && active_q |-> st_busy_q || state_q != ChunkRun,
             clk_i, rst_ni)

endmodule
