// Result byte packer: realigns point words or result chunks to 64-byte beats with strobes
//
// Chunks of up to 64 bytes are rotated to the destination's byte offset and merged into the
// partial beat held in lo_q. A full beat goes to the write buffer, and the chunk's overflow
// becomes the next partial beat. Beats are grouped into bursts that end on 1 KiB boundaries,
// so no burst is longer than 16 beats or crosses 4 KiB. A run store of a large job's pass cuts
// the points into 16 runs, or into one run per segment, each ended and flushed like a store of
// its own before the next run starts at its own address.

`include "mk_assert.svh"

module mk_dma_pack
  import mk_pkg::*;
#(
    parameter  int unsigned AxiAddrWidth  = 48,
    localparam int unsigned BeatAddrWidth = AxiAddrWidth - AxiBeatBytesLog2
) (
    input logic clk_i,
    input logic rst_ni,

    // Store control
    input  logic        start_i,
    // verilator lint_off UNUSEDSIGNAL  // the address above AxiAddrWidth
    input  store_cmd_t  cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  chunk_plan_t runs_i,
    input  logic        discard_i,
    input  logic        finish_i,
    output logic        packed_o,

    // Point words and result bytes
    input  logic                       pts_issue_i,
    input  logic                       pts_valid_i,
    input  word_t                      pts_data_i,
    output logic                       pts_ready_o,
    input  logic                       res_valid_i,
    output logic                       res_ready_o,
    input  logic  [  AxiDataWidth-1:0] res_data_i,
    input  logic  [BeatBytesWidth-1:0] res_bytes_i,
    input  logic                       res_last_i,

    // Beats to the write buffer
    output logic                      beat_valid_o,
    input  logic                      beat_ready_i,
    output logic [  AxiDataWidth-1:0] beat_data_o,
    output logic [  AxiStrbWidth-1:0] beat_strb_o,
    output logic                      beat_burst_end_o,
    output logic [ BeatAddrWidth-1:0] beat_burst_addr_o,
    output logic [BurstBeatWidth-1:0] beat_burst_len_o
);

  // The point FIFO is sized for the usual read latency (the address generator's read register,
  // the scratchpad and the sequencer's strobe register) and the ready's own registers, which
  // keeps the store at full rate. The credit does not rely on it.
  localparam int unsigned StoreReadLatency = SpmReadLatency + 2;
  localparam int unsigned PointGrantLag = 3;
  localparam int unsigned PointFifoDepth = StoreReadLatency + PointGrantLag + 2;
  localparam int unsigned PointFifoCountWidth = $clog2(PointFifoDepth + 1);

  logic run_q;
  logic is_int_q;
  logic flush_q;
  logic packed_q;
  logic [ResultLenWidth-1:0] remaining_q;
  logic [AxiBeatBytesLog2-1:0] fill_q;
  logic [AxiDataWidth-1:0] lo_q;
  logic [AxiStrbWidth-1:0] lo_strb_q;
  logic [BeatAddrWidth-1:0] beat_addr_q, burst_addr_q;
  logic [BurstBeatWidth-1:0] burst_len_q;
  logic half_q;

  // Runs: 2^(log_n-7) chunks of 64 bytes each, run r at addr + (r mod N2) * segment_stride +
  // (r div N2) * quarter_stride + offset, or N2 segment runs of 2^(log_n-split_log-3) chunks. Run positions are kept relative to the store's
  // address, below 2^(PassOffsetWidth+1) bytes, and a carry into the bits above is selected
  // from a precomputed increment.
  localparam int unsigned RunChunkWidth = MaxLogNLimit - 4;
  localparam int unsigned RunRelWidth = PassOffsetWidth + 1;
  localparam int unsigned BaseHighWidth = AxiAddrWidth - RunRelWidth;
  logic split_q;
  logic [RunChunkWidth-1:0] run_chunk_q, run_last_chunk_q;
  logic [SegmentWidth-1:0] group_run_q, group_last_q;
  logic [PassOffsetWidth-1:0] segment_q, quarter_q, offset_q;
  logic [ AxiAddrWidth-1:0] base_q;
  logic [BaseHighWidth-1:0] base_high_inc_q;
  logic [RunRelWidth-1:0] run_rel_q, row_rel_q, row_next_q, segment_next_q, run_rel;
  logic [RunRelWidth:0] run_low_sum;
  logic [AxiAddrWidth-1:0] run_start;
  logic run_last, piece_last, next_run;
  logic group_wrap;
  logic run_setup_q;

  // The cycle after the command places the first run, and no chunk is taken in it. The next
  // run's position is formed a cycle ahead, because a run has at least two chunks.
  assign group_wrap = (group_run_q == group_last_q);
  assign run_rel = run_setup_q ? RunRelWidth'(offset_q) : group_wrap ? row_next_q : segment_next_q;
  assign run_low_sum = (RunRelWidth + 1)'(base_q[RunRelWidth-1:0]) + (RunRelWidth + 1)'(run_rel);
  assign run_start = {
    run_low_sum[RunRelWidth] ? base_high_inc_q : base_q[AxiAddrWidth-1:RunRelWidth],
    run_low_sum[RunRelWidth-1:0]
  };

  logic next_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_fresh_q <= 1'b0;
    end else begin
      next_fresh_q <= !(start_i || run_setup_q || next_run);
    end
  end

  always_ff @(posedge clk_i) begin
    row_next_q <= row_rel_q + RunRelWidth'(quarter_q);
    segment_next_q <= run_rel_q + RunRelWidth'(segment_q);
  end

  // Point words
  word_t point_word;
  logic point_empty;
  logic point_pop;
  logic [PointFifoCountWidth-1:0] point_count;

  // The sequencer sends the strobe from a register, so the word is taken here a cycle after the
  // scratchpad gives it and meets its strobe
  word_t pts_word_q;

  always_ff @(posedge clk_i) begin
    pts_word_q <= pts_data_i;
  end

  // verilator lint_off PINCONNECTEMPTY  // the room is taken from the count
  mk_fifo_ram #(
      .Width         ($bits(word_t)),
      .Depth         (PointFifoDepth),
      .HeadDepth     (2),
      .RegisteredRoom(1'b1)
  ) u_points (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i || discard_i),
      .push_i (pts_valid_i && run_q && !discard_i),
      .data_i (pts_word_q),
      .tag_i  (1'b0),
      .full_o (),
      .pop_i  (point_pop),
      .data_o (point_word),
      .tag_o  (),
      .empty_o(point_empty),
      .idle_o (),
      .count_o(point_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Point credit
  // A read is charged from its ready until its word arrives. The ready leaves a register and
  // reaches the address generator through another in the sequencer, which registers the issue
  // again, so the read shows on pts_issue_i three cycles after the ready. The read shown now,
  // the readies still on their way and the next ready are charged in advance, so the FIFO takes
  // every word whatever the scratchpad latency. A discarding store keeps its FIFO empty, so its
  // remaining reads still go at full rate, and the words of a discarded or finished store are
  // counted out as they arrive.
  localparam int unsigned PointCharges = PointGrantLag + 2;
  localparam int unsigned PointChargeWidth = $clog2(PointCharges);

  logic [PointFifoCountWidth-1:0] point_flight_q;
  logic [PointGrantLag-2:0] point_granted_q;
  logic point_ready_d;
  logic point_ready_q;
  logic [PointCharges-1:0] point_room;
  logic [PointChargeWidth-1:0] point_charges;

  // The charges are compared from registers, so pts_issue_i only adds one to the count
  always_comb begin
    for (int k = 0; k < int'(PointCharges); k++) begin
      point_room[k] = (32'(point_count) + 32'(point_flight_q) + 32'(k) + 1 <= PointFifoDepth);
    end
    point_charges = PointChargeWidth'(pts_issue_i) + PointChargeWidth'(point_ready_q);
    for (int g = 0; g < int'(PointGrantLag) - 1; g++) begin
      point_charges = point_charges + PointChargeWidth'(point_granted_q[g]);
    end
  end

  // The ready falls as the store ends
  assign point_ready_d = run_q && !finish_i && point_room[point_charges];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_flight_q  <= '0;
      point_ready_q   <= 1'b0;
      point_granted_q <= '0;
    end else begin
      point_flight_q <= point_flight_q + PointFifoCountWidth'(pts_issue_i)
                      - PointFifoCountWidth'(pts_valid_i);
      point_ready_q <= point_ready_d;
      point_granted_q <= {point_granted_q[PointGrantLag-3:0], point_ready_q};
    end
  end

  assign pts_ready_o = point_ready_q;

  // Chunk selection
  logic chunk_valid;
  logic [AxiDataWidth-1:0] chunk;
  logic [BeatBytesWidth-1:0] chunk_bytes;
  logic chunk_last;
  logic take;

  always_comb begin
    if (is_int_q) begin
      chunk_valid = res_valid_i;
      chunk = res_data_i;
      chunk_bytes = res_bytes_i;
    end else begin
      chunk_valid = !point_empty;
      chunk = half_q ? point_word[Lanes-1:Lanes/2] : point_word[Lanes/2-1:0];
      chunk_bytes = BeatBytesWidth'(AxiStrbWidth);
    end
    chunk_last = (remaining_q == ResultLenWidth'(chunk_bytes));
  end

  assign run_last   = split_q && (run_chunk_q == run_last_chunk_q);
  assign piece_last = chunk_last || run_last;

  // The count steps by at most 64 bytes, so only its low bits wait for the chunk size
  logic [BeatBytesWidth:0] remaining_low;
  logic [ResultLenWidth-1:BeatBytesWidth] remaining_high_less;

  assign remaining_low = {1'b0, remaining_q[BeatBytesWidth-1:0]} - {1'b0, chunk_bytes};
  assign remaining_high_less = remaining_q[ResultLenWidth-1:BeatBytesWidth] - 1'b1;

  assign take = run_q && !discard_i && !flush_q && !packed_q && chunk_valid && beat_ready_i &&
      !run_setup_q;
  assign point_pop = take && !is_int_q && half_q;
  assign res_ready_o = run_q && is_int_q && (discard_i || (!flush_q && !packed_q && beat_ready_i));

  // Rotate to the fill position and merge
  // verilator lint_off UNUSEDSIGNAL  // the upper halves of the doubled shifts are the rotations
  logic [2*AxiDataWidth-1:0] rotate_wide;
  logic [2*AxiStrbWidth-1:0] mask_wide;
  // verilator lint_on UNUSEDSIGNAL
  logic [  AxiDataWidth-1:0] rotated;
  logic [AxiStrbWidth-1:0] rotated_mask, in_mask, upper, this_part, over_part;
  logic [AxiDataWidth-1:0] merged;
  logic [AxiDataWidth-1:0] lo_next;
  logic [AxiStrbWidth-1:0] merged_strb;
  logic [BeatBytesWidth-1:0] fill_sum;
  logic chunk_emit;

  assign in_mask = (chunk_bytes[AxiBeatBytesLog2]) ? '1
      : ((AxiStrbWidth'(1) << chunk_bytes[AxiBeatBytesLog2-1:0]) - 1'b1);
  assign rotate_wide = {chunk, chunk} << {fill_q, 3'd0};
  assign mask_wide = {in_mask, in_mask} << fill_q;
  assign rotated = rotate_wide[2*AxiDataWidth-1:AxiDataWidth];
  assign rotated_mask = mask_wide[2*AxiStrbWidth-1:AxiStrbWidth];
  assign upper = '1 << fill_q;
  assign this_part = rotated_mask & upper;
  assign over_part = rotated_mask & ~upper;
  assign fill_sum = BeatBytesWidth'(fill_q) + chunk_bytes;
  assign chunk_emit = fill_sum[AxiBeatBytesLog2];

  // The partial beat takes every byte of the chunk. Once a beat goes out, the bytes that stay
  // in this beat lie outside the new strobes, so the data needs no select on the emit, whose
  // fan-out would reach all 512 bits.
  always_comb begin
    for (int unsigned b = 0; b < AxiStrbWidth; b++) begin
      merged[8*b+:8]  = this_part[b] ? rotated[8*b+:8] : lo_q[8*b+:8];
      lo_next[8*b+:8] = rotated_mask[b] ? rotated[8*b+:8] : lo_q[8*b+:8];
    end
    merged_strb = lo_strb_q | this_part;
  end

  // Beat output
  logic emit;
  logic final_beat;
  assign emit = (take && chunk_emit) || (run_q && !discard_i && flush_q && beat_ready_i);
  assign final_beat = flush_q || (piece_last && over_part == '0);

  assign beat_valid_o = emit;
  assign beat_data_o = flush_q ? lo_q : merged;
  assign beat_strb_o = flush_q ? lo_strb_q : merged_strb;
  assign beat_burst_end_o = final_beat || (beat_addr_q[BurstBeatWidth-1:0] == '1);
  assign beat_burst_addr_o = (burst_len_q == '0) ? beat_addr_q : burst_addr_q;
  assign beat_burst_len_o = burst_len_q;
  assign packed_o = packed_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      flush_q <= 1'b0;
      packed_q <= 1'b0;
      half_q <= 1'b0;
      fill_q <= '0;
      lo_strb_q <= '0;
      burst_len_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      flush_q <= 1'b0;
      packed_q <= 1'b0;
      half_q <= 1'b0;
      fill_q <= cmd_i.addr[AxiBeatBytesLog2-1:0];
      lo_strb_q <= '0;
      burst_len_q <= '0;
    end else if (finish_i) begin
      run_q <= 1'b0;
    end else if (!discard_i) begin
      if (take) begin
        half_q <= !half_q;
        fill_q <= fill_sum[AxiBeatBytesLog2-1:0];
        lo_strb_q <= chunk_emit ? over_part : merged_strb;
        if (piece_last) begin
          if (chunk_emit && over_part == '0) begin
            packed_q <= chunk_last;
          end else begin
            flush_q <= 1'b1;
          end
        end
      end else if (emit) begin
        flush_q   <= 1'b0;
        packed_q  <= (remaining_q == '0);
        lo_strb_q <= '0;
      end
      // The next run starts at its own offset. Its beat is already empty, as the last beat of a
      // run carries no bytes over.
      if (next_run || run_setup_q) begin
        fill_q <= run_start[AxiBeatBytesLog2-1:0];
      end
      if (emit) begin
        burst_len_q <= beat_burst_end_o ? '0 : burst_len_q + 1'b1;
      end
    end
  end

  // A run ends with its last chunk when that fills the beat exactly, else with its flush beat.
  // Runs hold points, so a chunk is 64 bytes and fills its beat exactly when the fill is zero.
  assign next_run = run_q && !discard_i && split_q &&
      ((take && run_last && remaining_q != ResultLenWidth'(AxiStrbWidth) && fill_q == '0) ||
       (flush_q && beat_ready_i && remaining_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
      run_setup_q <= 1'b0;
      run_chunk_q <= '0;
      group_run_q <= '0;
    end else if (start_i) begin
      split_q <= (runs_i.split_log != '0);
      run_setup_q <= (runs_i.split_log != '0);
      run_chunk_q <= '0;
      group_run_q <= '0;
    end else if (run_setup_q) begin
      run_setup_q <= 1'b0;
    end else if (next_run) begin
      run_chunk_q <= '0;
      group_run_q <= group_wrap ? '0 : group_run_q + 1'b1;
    end else if (take && !discard_i) begin
      run_chunk_q <= run_chunk_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_q <= cmd_i.addr[AxiAddrWidth-1:0];
      base_high_inc_q <= cmd_i.addr[AxiAddrWidth-1:RunRelWidth] + 1'b1;
      segment_q <= runs_i.segment_stride;
      quarter_q <= runs_i.quarter_stride;
      offset_q <= runs_i.offset;
      group_last_q <= SegmentWidth'((1 << runs_i.split_log) - 1);
      run_last_chunk_q <= (runs_i.order == PlanSegments) ?
          RunChunkWidth'((1 << (cmd_i.log_n - log_n_t'(runs_i.split_log) - log_n_t'(3))) - 1) :
          RunChunkWidth'((1 << (cmd_i.log_n - log_n_t'(7))) - 1);
    end else if (run_setup_q) begin
      run_rel_q <= run_rel;
      row_rel_q <= run_rel;
    end else if (next_run) begin
      run_rel_q <= run_rel;
      if (group_wrap) begin
        row_rel_q <= run_rel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remaining_q <= cmd_i.len;
      is_int_q <= cmd_i.is_int;
      beat_addr_q <= cmd_i.addr[AxiAddrWidth-1:AxiBeatBytesLog2];
    end else if (!discard_i) begin
      if (take) begin
        remaining_q <= {
          remaining_low[BeatBytesWidth] ? remaining_high_less : remaining_q[ResultLenWidth-1:BeatBytesWidth],
          remaining_low[BeatBytesWidth-1:0]
        };
        lo_q <= lo_next;
      end
      if (emit) begin
        beat_addr_q <= beat_addr_q + 1'b1;
        if (burst_len_q == '0) begin
          burst_addr_q <= beat_addr_q;
        end
      end
      if (next_run || run_setup_q) begin
        beat_addr_q <= run_start[AxiAddrWidth-1:AxiBeatBytesLog2];
      end
    end
  end

  // Assertions
  // A read shows three cycles after its ready, through the sequencer's ready register, the
  // address generator's and the sequencer's issue register
  `MK_ASSERT(PointIssuedOnReady, pts_issue_i |-> $past(pts_ready_o, PointGrantLag), clk_i, rst_ni)
  `MK_ASSERT(PointArrivalIssued, pts_valid_i |-> point_flight_q != '0, clk_i, rst_ni)
  `MK_ASSERT(
      PointCommittedBound,
      32'(point_count) + 32'(point_flight_q) + 32'(pts_issue_i) + 32'(point_ready_q) + 32'($countones
      (point_granted_q)) <= PointFifoDepth, clk_i, rst_ni)
  `MK_ASSERT(PointNoOverflow,
             pts_valid_i && run_q && !discard_i |-> 32'(point_count) < PointFifoDepth || point_pop,
             clk_i, rst_ni)
  `MK_ASSERT(ChunkBytesRange,
             take |-> chunk_bytes != '0 && chunk_bytes <= BeatBytesWidth'(AxiStrbWidth), clk_i,
             rst_ni)
  `MK_ASSERT(ChunkWithinLength, take |-> ResultLenWidth'(chunk_bytes) <= remaining_q, clk_i, rst_ni)
  `MK_ASSERT(ResultLastAgrees, take && is_int_q |-> res_last_i == chunk_last, clk_i, rst_ni)
  `MK_ASSERT(ResultFullChunks,
             take && is_int_q && !res_last_i |-> res_bytes_i == BeatBytesWidth'(AxiStrbWidth),
             clk_i, rst_ni)
  `MK_ASSERT(BeatHasStrobes, beat_valid_o |-> beat_strb_o != '0, clk_i, rst_ni)
  `MK_ASSERT(OverflowOnlyOnEmit, take && !chunk_emit |-> over_part == '0, clk_i, rst_ni)
  `MK_ASSERT(BurstLength,
             beat_valid_o |-> BurstBeatWidth'(beat_addr_q - beat_burst_addr_o) == beat_burst_len_o,
             clk_i, rst_ni)
  `MK_ASSERT(
      BurstWithinKiB,
      beat_valid_o |-> beat_addr_q[BeatAddrWidth-1:BurstBeatWidth] == beat_burst_addr_o[BeatAddrWidth-1:BurstBeatWidth],
      clk_i, rst_ni)
  // Runs are whole words of points and fill the store exactly
  `MK_ASSERT(
      RunStoreShape,
      start_i && runs_i.split_log != '0 |-> !cmd_i.is_int && 32'(runs_i.split_log) <= MaxSplitLog && cmd_i.log_n >= log_n_t'(MinLogN) && cmd_i.len == ResultLenWidth'(8) << cmd_i.log_n,
      clk_i, rst_ni)
  `MK_ASSERT(RunOrderKnown,
             start_i && runs_i.split_log != '0 |-> runs_i.order inside {PlanCross, PlanSegments},
             clk_i, rst_ni)
  `MK_ASSERT(NextRunFormed, next_run |-> next_fresh_q, clk_i, rst_ni)
  `MK_ASSERT(RunsInRange, next_run |-> run_rel < RunRelWidth'(1) << PassOffsetWidth, clk_i, rst_ni)
  `MK_ASSERT(RunEndsWithWord, take && run_last |-> half_q, clk_i, rst_ni)
  `MK_ASSERT(RunsFillStore, take && chunk_last && split_q |-> run_last, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PointValidKnown, pts_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(ResultValidKnown, res_valid_i, clk_i, rst_ni)

endmodule
