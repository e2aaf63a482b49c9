// Carry resolution of an integer product

`include "mk_assert.svh"

// Every input word holds sixteen coefficients c_i, and the product is
// R = sum c_i * 2^(b*i). We add each word's coefficients into one group value,
// pass the part above 16*b bits on to the next group, and resolve the single
// carry bit left between groups in one cycle, so a word goes in every cycle.
// A gearbox packs the 16*b result bits of each group into 64-byte chunks up to
// the job's byte count, and every bit beyond that must be zero. A long product
// can come in chunks of 2^log_n coefficients: a chained start keeps the carry,
// the high part and the gearbox of the chunk before, and the carry past the
// result is checked at the end of the last chunk only. An abort of the store
// empties the pipeline and the chunk queue.
module mk_crr
  import mk_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Job
    input  logic                             start_i,
    input  logic                             abort_i,
    input  digit_bits_t                      digit_bits_i,
    input  log_n_t                           log_n_i,
    input  logic        [ResultLenWidth-1:0] out_bytes_i,
    input  logic                             chain_i,
    input  logic                             more_i,
    // Coefficient words
    input  logic                             in_issue_i,
    input  logic                             in_valid_i,
    input  word_t                            in_data_i,
    output logic                             in_ready_o,
    // Result chunks
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output logic        [  AxiDataWidth-1:0] out_data_o,
    output logic        [BeatBytesWidth-1:0] out_bytes_o,
    output logic                             out_last_o,
    // End of job
    output logic                             done_o,
    output logic                             overflow_o
);

  localparam int unsigned ChunkWidth = 32;
  localparam int unsigned QuadWidth = 160;
  localparam int unsigned GroupWidth = 512;
  localparam int unsigned SumWidth = 480;
  localparam int unsigned SumChunks = SumWidth / ChunkWidth;
  localparam int unsigned DigitsWidth = Lanes * MaxDigitBits;
  localparam int unsigned DigitChunks = DigitsWidth / ChunkWidth;
  localparam int unsigned HighWidth = 64;
  localparam int unsigned LowPartWidth = 16;
  localparam int unsigned LowParts = HighWidth / LowPartWidth;
  localparam int unsigned TreeLatency = 5;
  localparam int unsigned WordCountWidth = MaxLogNLimit - LaneIdxWidth + 1;
  localparam int unsigned RemainWidth = 36;
  localparam int unsigned SlotWidth = 16;
  localparam int unsigned ChunkSlots = AxiDataWidth / SlotWidth;
  localparam int unsigned SlotIdxWidth = 5;
  localparam int unsigned UnitsWidth = 16;
  localparam int unsigned OutDepth = 32;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 3);
  localparam int unsigned OutBytesWidth = BeatBytesWidth;
  localparam int unsigned SplitBase = Lanes * MinDigitBits;
  localparam int unsigned ShiftChoices = MaxDigitBits - MinDigitBits + 1;
  localparam int unsigned QuadSize = 4;
  localparam int unsigned Quads = Lanes / QuadSize;
  localparam int unsigned GroupBitsWidth = $clog2(DigitsWidth + 1);

  typedef logic [DigitsWidth-1:0] digits_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [RemainWidth-1:0] remain_t;
  typedef logic [UnitsWidth-1:0] units_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [OutBytesWidth-1:0] bytes;
    logic last;
  } chunk_t;

  // Job registers
  logic                             active_q;
  digit_bits_t                      digit_bits_q;
  digit_bits_t                      digit_shift_q;
  logic        [  ShiftChoices-1:0] shift_select_q;
  logic        [WordCountWidth-1:0] last_word_q;
  logic        [WordCountWidth-1:0] word_count_q;
  logic                             words_left_q;
  logic                             more_q;
  logic                             job_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      digit_bits_q   <= digit_bits_t'(MinDigitBits);
      digit_shift_q  <= '0;
      shift_select_q <= ShiftChoices'(1);
      last_word_q    <= '0;
      word_count_q   <= '0;
      words_left_q   <= 1'b0;
      more_q         <= 1'b0;
    end else begin
      if (start_i) begin
        active_q       <= 1'b1;
        digit_bits_q   <= digit_bits_i;
        digit_shift_q  <= digit_bits_i - digit_bits_t'(MinDigitBits);
        shift_select_q <= ShiftChoices'(1) << (digit_bits_i - digit_bits_t'(MinDigitBits));
        last_word_q    <= (WordCountWidth'(1) << (log_n_i - log_n_t'(LaneIdxWidth))) - 1'b1;
        word_count_q   <= '0;
        words_left_q   <= 1'b1;
        more_q         <= more_i;
      end else begin
        if (job_done || abort_i) begin
          active_q <= 1'b0;
        end
        if (abort_i) begin
          more_q <= 1'b0;
        end
        if (in_valid_i) begin
          word_count_q <= word_count_q + 1'b1;
          if (word_count_q == last_word_q) begin
            words_left_q <= 1'b0;
          end
        end
        if (abort_i) begin
          words_left_q <= 1'b0;
        end
      end
    end
  end

  logic in_last;
  logic in_take;
  logic abort_q;
  logic fresh_start;

  // A chained start carries the state of the run over, a fresh one clears it
  assign fresh_start = start_i && !chain_i;

  assign in_last = (word_count_q == last_word_q);
  assign in_take = in_valid_i && active_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
    end
  end

  // Bits below 16*b
  function automatic sum_t group_mask(input digit_bits_t digit_bits);
    for (int i = 0; i < int'(SumWidth); i++) begin
      group_mask[i] = (i < int'(Lanes) * int'(digit_bits));
    end
  endfunction

  sum_t split_mask;
  assign split_mask = group_mask(digit_bits_q);

  // Store data
  // The sequencer sends the strobe from a register, so the word is taken here
  // a cycle after the scratchpad gives it and meets its strobe.
  word_t in_word_q;

  always_ff @(posedge clk_i) begin
    in_word_q <= in_data_i;
  end

  // Coefficient quads
  logic [Quads-1:0] quad_valid;
  logic [Quads-1:0][QuadWidth-1:0] quad_sum;

  for (genvar j = 0; j < Quads; j++) begin : g_quad
    mk_crr_sum4 #(
        .InWidth (PointWidth),
        .OutWidth(QuadWidth),
        .Step    (1)
    ) u_sum4 (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .valid_i       (in_valid_i),
        .shift_select_i(shift_select_q),
        .operand_i     (in_word_q[QuadSize*j+:QuadSize]),
        .valid_o       (quad_valid[j]),
        .sum_o         (quad_sum[j])
    );
  end

  // Group value
  logic                  group_valid;
  logic [GroupWidth-1:0] group_sum;

  mk_crr_sum4 #(
      .InWidth   (QuadWidth),
      .OutWidth  (GroupWidth),
      .Step      (4),
      .SplitCarry(1'b1)
  ) u_group (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (quad_valid[0]),
      .shift_select_i(shift_select_q),
      .operand_i     (quad_sum),
      .valid_o       (group_valid),
      .sum_o         (group_sum)
  );

  // Words in the adder trees when an abort comes are marked dead and dropped
  // as they leave, because the trees themselves are not flushed.
  logic [TreeLatency-1:0] tree_last_q;
  logic [TreeLatency-1:0] tree_live_q;
  logic                   group_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_last_q <= '0;
      tree_live_q <= '0;
    end else if (abort_i) begin
      tree_last_q <= '0;
      tree_live_q <= '0;
    end else begin
      tree_last_q <= {tree_last_q[TreeLatency-2:0], in_take && in_last};
      tree_live_q <= {tree_live_q[TreeLatency-2:0], in_take};
    end
  end

  assign group_live = group_valid && tree_live_q[TreeLatency-1] && !abort_i;

  // Split at 16*b and add the previous group's high part
  logic [HighWidth-1:0] high;
  sum_t                 low_part;
  logic [HighWidth-1:0] low_sum;
  logic [ LowParts-1:0] low_generate;
  logic [ LowParts-1:0] low_propagate;
  logic [SumChunks-3:0] upper_ones;
  logic [HighWidth-1:0] high_prev_q;

  always_comb begin
    logic [GroupWidth-1:0] shifted;
    shifted = group_sum >> SplitBase;
    for (int i = 0; i < DigitWidthBits; i++) begin
      if (digit_shift_q[i]) begin
        shifted = shifted >> (int'(Lanes) * (1 << i));
      end
    end
    high = shifted[HighWidth-1:0];
    low_part = group_sum[SumWidth-1:0] & split_mask;
    // The split is at 16*b >= 128 bits, so the low add takes the group sum
    // unmasked and keeps the mask's compare off its carry chain. Its 16-bit
    // parts are added separately and their carries resolved in the next
    // stage, because synthesis builds a 64-bit add within one cycle as a
    // ripple chain whatever form it is written in.
    for (int k = 0; k < int'(LowParts); k++) begin
      {low_generate[k], low_sum[k*LowPartWidth+:LowPartWidth]} =
          {1'b0, group_sum[k*LowPartWidth+:LowPartWidth]}
          + {1'b0, high_prev_q[k*LowPartWidth+:LowPartWidth]};
      low_propagate[k] = &(group_sum[k*LowPartWidth+:LowPartWidth]
                         ^ high_prev_q[k*LowPartWidth+:LowPartWidth]);
    end
    for (int j = 2; j < int'(SumChunks); j++) begin
      upper_ones[j-2] = &low_part[j*ChunkWidth+:ChunkWidth];
    end
  end

  logic                          add_valid_q;
  logic                          add_last_q;
  logic                          add_high_nonzero_q;
  logic [         HighWidth-1:0] add_low_q;
  logic [          LowParts-1:0] add_low_generate_q;
  logic [          LowParts-1:0] add_low_propagate_q;
  logic [SumWidth-HighWidth-1:0] add_upper_q;
  logic [         SumChunks-3:0] add_upper_ones_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
      add_last_q  <= 1'b0;
      high_prev_q <= '0;
    end else begin
      add_valid_q <= group_live;
      add_last_q  <= group_live && tree_last_q[TreeLatency-1];
      if (fresh_start) begin
        high_prev_q <= '0;
      end else if (group_live) begin
        high_prev_q <= high;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid) begin
      add_high_nonzero_q  <= |high;
      add_low_q           <= low_sum;
      add_low_generate_q  <= low_generate;
      add_low_propagate_q <= low_propagate;
      add_upper_q         <= low_part[SumWidth-1:HighWidth];
      add_upper_ones_q    <= upper_ones;
    end
  end

  // Carries of the low parts and on through the upper chunks
  sum_t sum_zero;

  always_comb begin
    logic ripple;
    ripple = 1'b0;
    for (int k = 0; k < int'(LowParts); k++) begin
      sum_zero[k*LowPartWidth+:LowPartWidth] = add_low_q[k*LowPartWidth+:LowPartWidth]
                                             + LowPartWidth'(ripple);
      ripple = add_low_generate_q[k] | (add_low_propagate_q[k] & ripple);
    end
    for (int j = 2; j < int'(SumChunks); j++) begin
      sum_zero[j*ChunkWidth+:ChunkWidth] = add_upper_q[(j-2)*ChunkWidth+:ChunkWidth]
                                         + ChunkWidth'(ripple);
      ripple = ripple & add_upper_ones_q[j-2];
    end
  end

  logic sum_valid_q;
  logic sum_last_q;
  logic sum_high_nonzero_q;
  sum_t sum_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
    end else if (abort_i) begin
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
    end else begin
      sum_valid_q <= add_valid_q;
      sum_last_q  <= add_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_valid_q) begin
      sum_zero_q         <= sum_zero;
      sum_high_nonzero_q <= add_high_nonzero_q;
    end
  end

  // Group generate and propagate
  logic                      group_generate;
  logic                      group_propagate;
  logic    [DigitChunks-1:0] chunk_below;
  digits_t                   sum_digits;

  always_comb begin
    sum_t saturated;
    logic ripple;
    saturated = sum_zero_q | ~split_mask;
    group_generate = 1'b0;
    for (int shift = 0; shift <= int'(MaxDigitBits - MinDigitBits); shift++) begin
      if (digit_shift_q == digit_bits_t'(shift)) begin
        group_generate = sum_zero_q[int'(SplitBase)+int'(Lanes)*shift];
      end
    end
    sum_digits = digits_t'(sum_zero_q & split_mask);
    ripple = 1'b1;
    for (int j = 0; j < int'(DigitChunks); j++) begin
      chunk_below[j] = ripple;
      ripple = ripple & (&saturated[j*ChunkWidth+:ChunkWidth]);
    end
    group_propagate = ripple;
  end

  logic                      resolve_valid_q;
  logic                      resolve_last_q;
  logic                      resolve_high_nonzero_q;
  logic                      resolve_generate_q;
  logic                      resolve_propagate_q;
  logic    [DigitChunks-1:0] resolve_below_q;
  digits_t                   resolve_digits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid_q <= 1'b0;
      resolve_last_q  <= 1'b0;
    end else if (abort_i) begin
      resolve_valid_q <= 1'b0;
      resolve_last_q  <= 1'b0;
    end else begin
      resolve_valid_q <= sum_valid_q;
      resolve_last_q  <= sum_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      resolve_high_nonzero_q <= sum_high_nonzero_q;
      resolve_generate_q     <= group_generate;
      resolve_propagate_q    <= group_propagate;
      resolve_below_q        <= chunk_below;
      resolve_digits_q       <= sum_digits;
    end
  end

  // Carry between groups
  // This is the only loop: one AND-OR per cycle.
  logic    carry_q;
  logic    carry_next;
  digits_t digits;

  assign carry_next = resolve_generate_q || (resolve_propagate_q && carry_q);

  // Only the last chunk of a run checks for a carry past the result
  logic carry_past_end;

  assign carry_past_end = !more_q && (carry_next || resolve_high_nonzero_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= 1'b0;
    end else if (fresh_start) begin
      carry_q <= 1'b0;
    end else if (resolve_valid_q) begin
      carry_q <= carry_next;
    end
  end

  always_comb begin
    for (int j = 0; j < int'(DigitChunks); j++) begin
      digits[j*ChunkWidth+:ChunkWidth] = resolve_digits_q[j*ChunkWidth+:ChunkWidth]
                                       + ChunkWidth'(carry_q && resolve_below_q[j]);
    end
    digits = digits & split_mask[DigitsWidth-1:0];
  end

  logic    digits_valid_q;
  logic    digits_last_q;
  logic    digits_final_nonzero_q;
  digits_t digits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      digits_valid_q         <= 1'b0;
      digits_last_q          <= 1'b0;
      digits_final_nonzero_q <= 1'b0;
    end else if (abort_i) begin
      digits_valid_q         <= 1'b0;
      digits_last_q          <= 1'b0;
      digits_final_nonzero_q <= 1'b0;
    end else begin
      digits_valid_q         <= resolve_valid_q;
      digits_last_q          <= resolve_last_q;
      digits_final_nonzero_q <= resolve_last_q && carry_past_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_valid_q) begin
      digits_q <= digits;
    end
  end

  // Byte limit
  remain_t                      remain_q;
  logic    [GroupBitsWidth-1:0] group_bits;
  logic    [GroupBitsWidth-1:0] keep_bits;
  digits_t                      keep_mask;
  logic                         keep_push;
  logic                         keep_final;
  logic                         keep_overflow;

  always_comb begin
    group_bits = GroupBitsWidth'(Lanes * digit_bits_q);
    if (remain_q >= remain_t'(group_bits)) begin
      keep_bits = group_bits;
    end else begin
      keep_bits = remain_q[GroupBitsWidth-1:0];
    end
    for (int i = 0; i < int'(DigitsWidth); i++) begin
      keep_mask[i] = (i < int'(keep_bits));
    end
    keep_push     = (remain_q != '0);
    keep_final    = keep_push && (remain_q <= remain_t'(group_bits));
    keep_overflow = (|(digits_q & ~keep_mask)) || digits_final_nonzero_q;
  end

  logic    pack_valid_q;
  logic    pack_push_q;
  logic    pack_final_q;
  logic    pack_last_q;
  digits_t pack_digits_q;
  logic    overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q     <= '0;
      pack_valid_q <= 1'b0;
      pack_push_q  <= 1'b0;
      pack_final_q <= 1'b0;
      pack_last_q  <= 1'b0;
      overflow_q   <= 1'b0;
    end else if (abort_i) begin
      remain_q     <= '0;
      pack_valid_q <= 1'b0;
      pack_push_q  <= 1'b0;
      pack_final_q <= 1'b0;
      pack_last_q  <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      pack_valid_q <= digits_valid_q;
      pack_push_q  <= digits_valid_q && keep_push;
      pack_final_q <= digits_valid_q && keep_final;
      pack_last_q  <= digits_valid_q && digits_last_q;
      if (fresh_start) begin
        remain_q   <= remain_t'(out_bytes_i) << 3;
        overflow_q <= 1'b0;
      end else if (digits_valid_q) begin
        remain_q   <= remain_q - remain_t'(keep_bits);
        overflow_q <= overflow_q || keep_overflow;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (digits_valid_q) begin
      pack_digits_q <= digits_q & keep_mask;
    end
  end

  // Gearbox in 16-bit slots
  logic   [            SlotIdxWidth-1:0] fill_q;
  logic   [            AxiDataWidth-1:0] stash_q;
  logic                                  flush_q;
  logic   [          ResultLenWidth-1:0] bytes_left_q;
  logic                                  groups_done_q;
  logic   [2*AxiDataWidth-SlotWidth-1:0] merged;
  logic   [              SlotIdxWidth:0] fill_total;
  logic                                  chunk_full;
  logic                                  out_push;
  logic                                  out_full;
  logic                                  out_empty;
  logic   [           OutCountWidth-1:0] out_count;
  chunk_t                                out_chunk_in;
  chunk_t                                out_chunk;

  always_comb begin
    logic [2*AxiDataWidth-SlotWidth-1:0] shifted;
    shifted = (2 * AxiDataWidth - SlotWidth)'(pack_digits_q);
    for (int i = 0; i < int'(SlotIdxWidth); i++) begin
      if (fill_q[i]) begin
        shifted = shifted << (int'(SlotWidth) * (1 << i));
      end
    end
    merged = shifted | (2 * AxiDataWidth - SlotWidth)'(stash_q);
    fill_total = {1'b0, fill_q} + (SlotIdxWidth + 1)'(digit_bits_q);
    chunk_full = fill_total[SlotIdxWidth];
    out_push = flush_q || (pack_push_q && (bytes_left_q != '0) && (chunk_full || pack_final_q));
    out_chunk_in.data = flush_q ? stash_q : merged[AxiDataWidth-1:0];
    if (bytes_left_q >= ResultLenWidth'(AxiStrbWidth)) begin
      out_chunk_in.bytes = OutBytesWidth'(AxiStrbWidth);
    end else begin
      out_chunk_in.bytes = OutBytesWidth'(bytes_left_q);
    end
    out_chunk_in.last = (bytes_left_q <= ResultLenWidth'(AxiStrbWidth));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      flush_q       <= 1'b0;
      bytes_left_q  <= '0;
      groups_done_q <= 1'b0;
    end else if (abort_i) begin
      fill_q        <= '0;
      flush_q       <= 1'b0;
      bytes_left_q  <= '0;
      groups_done_q <= 1'b0;
    end else if (fresh_start) begin
      fill_q        <= '0;
      flush_q       <= 1'b0;
      bytes_left_q  <= out_bytes_i;
      groups_done_q <= 1'b0;
    end else begin
      if (out_push) begin
        bytes_left_q <= bytes_left_q - ResultLenWidth'(out_chunk_in.bytes);
      end
      if (flush_q) begin
        fill_q  <= '0;
        flush_q <= 1'b0;
      end else if (pack_push_q) begin
        fill_q  <= fill_total[SlotIdxWidth-1:0];
        flush_q <= pack_final_q && chunk_full && (bytes_left_q > ResultLenWidth'(AxiStrbWidth));
      end
      if (start_i) begin
        groups_done_q <= 1'b0;
      end else if (pack_last_q) begin
        groups_done_q <= 1'b1;
      end
    end
  end

  // The stash is ORed in whole, so it must be empty when the fill is zero
  always_ff @(posedge clk_i) begin
    if (fresh_start || abort_i || flush_q) begin
      stash_q <= '0;
    end else if (pack_push_q) begin
      stash_q <= chunk_full ? AxiDataWidth'(merged[2*AxiDataWidth-SlotWidth-1:AxiDataWidth])
                            : merged[AxiDataWidth-1:0];
    end
  end

  // Output queue
  // The chunks are held in a register-file macro behind a two-entry flop head.
  // An abort empties it from its second cycle on, once the DMA has seen the
  // abort and discards, so a chunk it was offered stays put for that cycle.
  logic out_head_empty;
  logic out_flush;

  assign out_flush = abort_i && abort_q;

  // verilator lint_off PINCONNECTEMPTY
  mk_fifo_ram #(
      .Width      ($bits(chunk_t)),
      .Depth      (OutDepth),
      .ClaimedRoom(1'b0),
      .FlushGated (1'b1)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(out_flush),
      .push_i (out_push),
      .data_i (out_chunk_in),
      .tag_i  (1'b0),
      .full_o (out_full),
      .pop_i  (out_valid_o && out_ready_i),
      .data_o (out_chunk),
      .tag_o  (),
      .empty_o(out_head_empty),
      .idle_o (),
      .count_o(out_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The head can run dry for a cycle while a read is in flight, so the job
  // end waits for no chunk at all
  assign out_empty   = out_count == '0;
  assign out_valid_o = !out_head_empty;
  assign out_data_o  = out_chunk.data;
  assign out_bytes_o = out_chunk.bytes;
  assign out_last_o  = out_chunk.last;

  // Input credit in 16-bit slots
  // A word is charged 16*b bits from its read until the gearbox takes it, so
  // any read latency works. Our ready leaves a register and reaches the
  // address generator through another in the sequencer, and the sequencer
  // registers the issue again, so a read granted on the ready shows on
  // in_issue_i three cycles after it. The next ready therefore charges the
  // read shown now, the three readies still on their way and itself. Reads
  // still in flight at an abort are counted out as they land. The extra
  // chunk covers the partial last chunk. The sum of both counts is kept in
  // its own register to keep the ready path short.
  localparam int unsigned GrantLag = 3;
  localparam int unsigned ChargeChoices = GrantLag + 2;
  localparam int unsigned ChargeWidth = $clog2(ChargeChoices);

  units_t                     flight_units_q;
  units_t                     flight_units_d;
  units_t                     pipe_units_q;
  units_t                     pipe_units_d;
  units_t                     held_units_q;
  units_t                     committed;
  logic   [ChargeChoices-1:0] room;
  logic   [  ChargeWidth-1:0] charges;
  logic   [     GrantLag-2:0] granted_q;
  logic                       ready_d;
  logic                       ready_q;

  always_comb begin
    unique case ({
      in_issue_i, in_valid_i
    })
      2'b10:   flight_units_d = flight_units_q + units_t'(digit_bits_q);
      2'b01:   flight_units_d = flight_units_q - units_t'(digit_bits_q);
      default: flight_units_d = flight_units_q;
    endcase
    if (abort_i) begin
      pipe_units_d = '0;
    end else begin
      unique case ({
        in_take, pack_valid_q
      })
        2'b10:   pipe_units_d = pipe_units_q + units_t'(digit_bits_q);
        2'b01:   pipe_units_d = pipe_units_q - units_t'(digit_bits_q);
        default: pipe_units_d = pipe_units_q;
      endcase
    end
  end

  // The charges are compared from registers and the issue only adds one to
  // the count of readies, so that in_issue_i reaches the ready through a
  // short select.
  assign committed = (units_t'(out_count) << SlotIdxWidth) + held_units_q + units_t'(fill_q)
                   + units_t'(ChunkSlots - 1) + units_t'(digit_bits_q);

  always_comb begin
    for (int k = 0; k < int'(ChargeChoices); k++) begin
      room[k] = committed + units_t'(k) * units_t'(digit_bits_q) <= units_t'(OutDepth * ChunkSlots);
    end
    charges = ChargeWidth'(in_issue_i) + ChargeWidth'(ready_q);
    for (int g = 0; g < int'(GrantLag) - 1; g++) begin
      charges = charges + ChargeWidth'(granted_q[g]);
    end
  end

  assign ready_d = active_q && !abort_i && !job_done && words_left_q && room[charges];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_units_q <= '0;
      pipe_units_q   <= '0;
      held_units_q   <= '0;
      ready_q        <= 1'b0;
      granted_q      <= '0;
    end else begin
      flight_units_q <= flight_units_d;
      pipe_units_q   <= pipe_units_d;
      held_units_q   <= flight_units_d + pipe_units_d;
      ready_q        <= ready_d;
      granted_q      <= {granted_q[GrantLag-3:0], ready_q};
    end
  end

  assign in_ready_o = ready_q;

  // Job end
  // A chunk with more to come ends once its last group is in the gearbox, and
  // its chunks may still be in the queue when the next one starts.
  assign job_done   = active_q && groups_done_q && !flush_q && (more_q || out_empty);

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= job_done;
    end
  end

  assign done_o = done_q;
  assign overflow_o = overflow_q;

  // Assertions
  // A chunk's byte count is that of the whole product, so only a product in one chunk is checked
  logic start_whole;

  assign start_whole = start_i && !chain_i && !more_i;

  `MK_ASSERT(StartIdle, start_i |-> !active_q, clk_i, rst_ni)
  // The done leaves a register, so the next start comes after it
  `MK_ASSERT(StartAfterDone, start_i |-> !done_q, clk_i, rst_ni)
  `MK_ASSERT(
      StartDigits,
      start_i |-> digit_bits_i >= digit_bits_t'(MinDigitBits) && digit_bits_i <= digit_bits_t'(MaxDigitBits),
      clk_i, rst_ni)
  `MK_ASSERT(StartSize,
             start_i |-> log_n_i >= log_n_t'(MinLogN) && log_n_i <= log_n_t'(MaxLogNLimit), clk_i,
             rst_ni)
  `MK_ASSERT(
      StartBytesFit,
      start_whole |-> ((remain_t'(out_bytes_i) << 3) <= (remain_t'(digit_bits_i) << log_n_i)),
      clk_i, rst_ni)
  // A chunked run goes on with the same digit width until its last chunk,
  // unless an abort ends it
  `MK_ASSERT(ChainAfterMore, start_i && chain_i |-> more_q && digit_bits_i == digit_bits_q, clk_i,
             rst_ni)
  `MK_ASSERT(FreshAfterLast, start_i && !chain_i |-> !more_q, clk_i, rst_ni)
  // Store reads issued before an abort still land while it is held
  `MK_ASSERT(InputExpected, in_valid_i && !abort_i |-> active_q && words_left_q && !start_i, clk_i,
             rst_ni)
  `MK_ASSERT(AbortNotStart, !(abort_i && start_i), clk_i, rst_ni)
  `MK_ASSERT(IssueExpected, in_issue_i |-> active_q || abort_q, clk_i, rst_ni)
  // Every read lands before the next job starts, as its digit width may differ
  `MK_ASSERT(StartNoFlight, start_i |-> flight_units_q == '0, clk_i, rst_ni)
  `MK_ASSERT(FlightNoUnderflow, in_valid_i |-> flight_units_q >= units_t'(digit_bits_q), clk_i,
             rst_ni)
  `MK_ASSERT(
      CreditWithinRoom,
      (units_t'(out_count) << SlotIdxWidth) + held_units_q <= units_t'(OutDepth * ChunkSlots),
      clk_i, rst_ni)
  // A read shows three cycles after the ready it was granted on, through the
  // sequencer's ready register, the address generator's and the sequencer's
  // issue register
  `MK_ASSERT(IssueOnReady, in_issue_i |-> $past(in_ready_o, GrantLag), clk_i, rst_ni)
  // The room also holds the read shown now and every read the readies on
  // their way may still grant
  `MK_ASSERT(
      CreditCoversGranted,
      (units_t'(out_count) << SlotIdxWidth) + held_units_q + (units_t'(in_issue_i) + units_t'(ready_q) + units_t'($countones
      (granted_q))) * units_t'(digit_bits_q) <= units_t'(OutDepth * ChunkSlots), clk_i, rst_ni)
  `MK_ASSERT(OutputRoom, out_push |-> !out_full, clk_i, rst_ni)
  `MK_ASSERT(QuadsInStep, quad_valid == {Quads{quad_valid[0]}}, clk_i, rst_ni)
  `MK_ASSERT(GroupLatency, in_valid_i |-> ##TreeLatency group_valid, clk_i, rst_ni)
  // A low part that carries out has a one in both operands, so it never propagates as well
  `MK_ASSERT(LowPartsExclusive, add_valid_q |-> (add_low_generate_q & add_low_propagate_q) == '0,
             clk_i, rst_ni)
  `MK_ASSERT(OneSource, !(flush_q && pack_push_q), clk_i, rst_ni)
  `MK_ASSERT(OutputBytes,
             out_valid_o |-> out_bytes_o != '0 && out_bytes_o <= OutBytesWidth'(AxiStrbWidth),
             clk_i, rst_ni)
  `MK_ASSERT(OutputFullChunk,
             out_valid_o && !out_last_o |-> out_bytes_o == OutBytesWidth'(AxiStrbWidth), clk_i,
             rst_ni)
  // A chunk is held until taken, except that the abort's flush drops it
  `MK_ASSERT(OutHold, out_valid_o && !out_ready_i && !out_flush |=> out_valid_o && $stable
                      ({out_data_o, out_bytes_o, out_last_o}), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(IssueKnown, in_issue_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(OutReadyKnown, out_ready_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(StartKnown, start_i, clk_i, rst_ni)
  `MK_ASSERT(ChainKnown, start_i |-> !$isunknown({chain_i, more_i}), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(AbortKnown, abort_i, clk_i, rst_ni)

endmodule
