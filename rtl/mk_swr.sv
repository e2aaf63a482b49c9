// Radix-16 switcher with block exchange and the bank-aware write-back buffer

`include "mk_assert.svh"

// This is the radix-r switcher of "Low-Complexity VLSI Design of Large Integer
// Multipliers for Fully Homomorphic Encryption", section IV, with block
// exchange added. Incoming words of a group are written, one row per field
// value, into one of two halves of sixteen skewed point RAMs while the other
// half drains one output word per cycle. An output word is a lane gather
// across the rows, set by the mode and the drain counter, and the skew lets
// it read one point from each RAM. Each output word then waits in the FIFO of
// its destination bank, and every cycle the older head whose bank is not
// being read is popped into the write register, which drives the write port
// in the next cycle. The scratchpad delays its stage reads by one more cycle
// than the writes, so the two still meet at the banks as the pick saw them.
// The backlog in the FIFOs grows only in a cycle in which a stage read keeps
// the only waiting bank from being written, so room_o tells the address
// generator to hold its reads while the backlog is within RoomLead words of
// the depth. A packed transpose drains only the odd rows of a group and packs
// them into half as many locations.
module mk_swr
  import mk_pkg::*;
#(
    // Entries per bank FIFO. Normal passes hold far fewer, so room_o only
    // acts under long twiddle stalls and costs no cycles otherwise.
    parameter int unsigned FifoDepth = 32
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  swr_mode_t mode_i,
    input  logic      in_valid_i,
    input  word_t     in_data_i,
    input  word_tag_t in_tag_i,
    input  logic      rd_valid_i,
    input  logic      rd_bank_i,
    output logic      wr_valid_o,
    output spm_loc_t  wr_loc_o,
    output word_t     wr_data_o,
    output logic      empty_o,
    output logic      room_o,
    input  logic      flush_i
);

  localparam int unsigned Rows = Lanes;
  localparam int unsigned RowIdxWidth = LaneIdxWidth;
  localparam int unsigned Buffers = 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned FieldWidthBits = 3;
  localparam int unsigned FifoCapacity = FifoDepth + 2;
  // Group buffers, read stage, bank FIFOs and write register
  localparam int unsigned Capacity = Buffers * Rows + 1 + Banks * FifoCapacity + 1;
  // Order stamps must cover every word held in both FIFOs
  localparam int unsigned SeqWidth = $clog2(Banks * FifoCapacity) + 1;
  localparam int unsigned TagWidth = SeqWidth + SpmAddrWidth;
  localparam int unsigned LevelWidth = $clog2(FifoCapacity + 1);
  localparam int unsigned BacklogWidth = LevelWidth + 1;
  // Cycles from a backlog sample to the last pick that a read issued on it
  // can block: room_o register, read issue register, the blocked pick
  localparam int unsigned RoomLead = 3;
  localparam int unsigned RoomLimit = FifoDepth - RoomLead;

  typedef logic [RowIdxWidth-1:0] row_idx_t;
  typedef logic [SeqWidth-1:0] seq_t;

  typedef struct packed {
    seq_t      seq;
    spm_addr_t addr;
  } entry_tag_t;

  // Group geometry of the mode
  logic [FieldWidthBits-1:0] field_width;
  row_idx_t last_row;
  loc_t field_mask;

  always_comb begin
    unique case (mode_i.op)
      SwrBypass:    field_width = FieldWidthBits'(0);
      SwrTranspose: field_width = FieldWidthBits'(LaneIdxWidth);
      default:      field_width = FieldWidthBits'(mode_i.radix) + FieldWidthBits'(1);
    endcase
  end

  assign last_row   = row_idx_t'((5'd1 << field_width) - 5'd1);
  assign field_mask = loc_t'(last_row) << mode_i.field;

  // Fill side
  logic fill_sel_q;
  row_idx_t fill_count_q;
  logic [Buffers-1:0] ready_q;
  row_idx_t in_row;
  logic group_done;

  assign in_row = row_idx_t'(in_tag_i.loc >> mode_i.field) & last_row;
  assign group_done = in_valid_i && (fill_count_q == last_row);

  // Drain side
  // A packed transpose steps drain_row_q over the odd rows, and the row
  // counter waits on row 1 while idle. The first row is set in the idle
  // cycles rather than muxed into the bank read addresses, which are the
  // switcher's longest paths.
  logic pack_odd;
  logic drain_sel_q;
  row_idx_t drain_row_q;
  row_idx_t drain_first;
  logic drain_valid;
  logic drain_done;

  assign pack_odd = (mode_i.op == SwrTranspose) && mode_i.pack_odd;
  assign drain_first = row_idx_t'(pack_odd);
  assign drain_valid = ready_q[drain_sel_q];
  assign drain_done = drain_valid && (drain_row_q == last_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_sel_q   <= 1'b0;
      fill_count_q <= '0;
      ready_q      <= '0;
      drain_sel_q  <= 1'b0;
      drain_row_q  <= '0;
    end else if (flush_i) begin
      fill_sel_q   <= 1'b0;
      fill_count_q <= '0;
      ready_q      <= '0;
      drain_sel_q  <= 1'b0;
      drain_row_q  <= '0;
    end else begin
      if (group_done) begin
        fill_sel_q   <= !fill_sel_q;
        fill_count_q <= '0;
      end else if (in_valid_i) begin
        fill_count_q <= fill_count_q + 1'b1;
      end

      if (drain_done) begin
        drain_sel_q <= !drain_sel_q;
        drain_row_q <= drain_first;
      end else if (drain_valid) begin
        drain_row_q <= drain_row_q + 1'b1 + row_idx_t'(pack_odd);
      end else begin
        drain_row_q <= drain_first;
      end

      for (int b = 0; b < Buffers; b++) begin
        if (group_done && (fill_sel_q == 1'(b))) begin
          ready_q[b] <= 1'b1;
        end else if (drain_done && (drain_sel_q == 1'(b))) begin
          ready_q[b] <= 1'b0;
        end
      end
    end
  end

  // Group store
  // Point (row r, lane l) of a group sits in bank (l + r*K) mod 16 at address
  // {buffer, r}, with K = 16/radix in the forward exchange and 1 otherwise.
  // Every row written and every output word then touch sixteen different
  // banks, so each bank is a plain 1R1W RAM.
  localparam int unsigned StoreDepth = Buffers * Rows;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned SkewWidth = 2;

  typedef logic [LaneIdxWidth-1:0] lane_idx_t;
  typedef logic [StoreAddrWidth-1:0] store_addr_t;

  logic [SkewWidth-1:0] skew_shift;
  logic [  SkewWidth:0] radix_bits;

  assign radix_bits = (SkewWidth + 1)'(mode_i.radix) + 1'b1;
  assign skew_shift = (mode_i.op == SwrExchangeForward) ? SkewWidth'(2'd3 - mode_i.radix) : '0;

  // Write rotation
  lane_idx_t fill_skew;
  store_addr_t store_waddr;
  point_t store_wdata[Lanes];
  loc_t group_loc_q[Buffers];

  assign fill_skew   = lane_idx_t'(in_row << skew_shift);
  assign store_waddr = {fill_sel_q, in_row};

  for (genvar b = 0; b < Lanes; b++) begin : g_fill
    assign store_wdata[b] = in_data_i[lane_idx_t'(b)-fill_skew];
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      group_loc_q[fill_sel_q] <= in_tag_i.loc;
    end
  end

  // Read addresses, one row per bank
  lane_idx_t drain_skew;
  store_addr_t store_raddr[Lanes];
  point_t store_rdata[Lanes];

  assign drain_skew = lane_idx_t'(drain_row_q << skew_shift);

  for (genvar b = 0; b < Lanes; b++) begin : g_bank_store
    lane_idx_t offset;
    row_idx_t  row;

    assign offset = lane_idx_t'(b) - drain_skew;
    assign row = (mode_i.op == SwrExchangeForward) ? row_idx_t'(offset >> skew_shift)
                                                   : row_idx_t'(offset) & last_row;
    assign store_raddr[b] = {drain_sel_q, row};

    mk_ram_2p #(
        .Depth(StoreDepth),
        .Width(PointWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (in_valid_i),
        .waddr_i(store_waddr),
        .wdata_i(store_wdata[b]),
        .re_i   (drain_valid),
        .raddr_i(store_raddr[b]),
        .rdata_o(store_rdata[b])
    );
  end

  // Output lane selects
  // Output lane l takes bank (p(l) + d*K) mod 16 for output word d, where p
  // rotates the lane index right by log2(radix) bits in the forward exchange
  // and left in the inverse one.
  lane_idx_t lane_sel[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_sel
    localparam lane_idx_t Lane = lane_idx_t'(l);
    lane_idx_t placed;

    always_comb begin
      unique case (mode_i.op)
        SwrExchangeForward:
        placed = (Lane >> radix_bits) | (Lane << (3'(LaneIdxWidth) - radix_bits));
        SwrExchangeInverse:
        placed = (Lane << radix_bits) | (Lane >> (3'(LaneIdxWidth) - radix_bits));
        default: placed = Lane;
      endcase
    end

    assign lane_sel[l] = placed + drain_skew;
  end

  // Destination of the output word
  loc_t drain_loc;
  logic drain_bank;
  seq_t seq_q;
  entry_tag_t drain_tag;

  loc_t group_loc;
  loc_t transposed_loc;

  assign group_loc = group_loc_q[drain_sel_q];
  assign transposed_loc = (group_loc & ~field_mask)
                        | ((loc_t'(drain_row_q) << mode_i.field) & field_mask);
  assign drain_loc = pack_odd ? (transposed_loc >> 1) : transposed_loc;
  assign drain_bank = ^drain_loc;
  assign drain_tag = '{seq: seq_q, addr: spm_addr_t'(drain_loc >> 1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (flush_i) begin
      seq_q <= '0;
    end else if (drain_valid) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Read stage
  logic out_valid_q;
  logic out_bank_q;
  entry_tag_t out_tag_q;
  lane_idx_t out_sel_q[Lanes];
  word_t out_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_bank_q  <= 1'b0;
      out_sel_q   <= '{default: '0};
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= drain_valid;
      if (drain_valid) begin
        out_bank_q <= drain_bank;
        out_sel_q  <= lane_sel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_valid) begin
      out_tag_q <= drain_tag;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_gather
    assign out_data[l] = store_rdata[out_sel_q[l]];
  end

  // Bank FIFOs
  logic [Banks-1:0] fifo_push;
  logic [Banks-1:0] fifo_pop;
  logic [Banks-1:0] head_valid;
  logic [Banks-1:0] fifo_head_empty;
  logic [Banks-1:0] fifo_empty;
  logic [Banks-1:0] bank_free;
  logic [Banks-1:0] candidate;
  entry_tag_t head_tag[Banks];
  word_t head_data[Banks];
  logic [LevelWidth-1:0] fifo_level[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign fifo_push[b] = out_valid_q && (out_bank_q == 1'(b));

    // verilator lint_off PINCONNECTEMPTY
    mk_fifo_ram #(
        .Width   (WordWidth),
        .TagWidth(TagWidth),
        .Depth   (FifoDepth),
        .FlopHead(1'b0)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .push_i (fifo_push[b]),
        .data_i (out_data),
        .tag_i  (out_tag_q),
        .full_o (),
        .pop_i  (fifo_pop[b]),
        .data_o (head_data[b]),
        .tag_o  (head_tag[b]),
        .empty_o(fifo_head_empty[b]),
        .idle_o (fifo_empty[b]),
        .count_o(fifo_level[b])
    );
    // verilator lint_on PINCONNECTEMPTY

    assign head_valid[b] = !fifo_head_empty[b];
    assign bank_free[b]  = !(rd_valid_i && (rd_bank_i == 1'(b)));
    assign candidate[b]  = head_valid[b] && bank_free[b] && !flush_i;
  end

  // Write pick, older stamp first when both banks are free
  seq_t seq_gap;
  logic pick;

  assign seq_gap = head_tag[1].seq - head_tag[0].seq;
  assign pick = candidate[1] && (!candidate[0] || seq_gap[SeqWidth-1]);

  assign fifo_pop[0] = candidate[0] && !pick;
  assign fifo_pop[1] = pick;

  // Write register
  // The word picked in a cycle leaves in the next, so a flush stops the
  // picks at once but not a word already in the register. That word is one
  // of the aborted pass and lands in the scratchpad in the flush cycle, long
  // before the pass's completion, which waits for 32 quiet cycles.
  logic wr_valid_q;
  spm_loc_t wr_loc_q;
  word_t wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= |candidate;
    end
  end

  // The enable is early, so the late pick only steers the data select
  always_ff @(posedge clk_i) begin
    if (|head_valid) begin
      wr_loc_q  <= '{bank: pick, addr: head_tag[pick].addr};
      wr_data_q <= head_data[pick];
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_loc_o   = wr_loc_q;
  assign wr_data_o  = wr_data_q;

  // Idle flag
  // It leaves a register and lags the last write by one cycle, so it never
  // reports empty while a word is held.
  logic held_none;
  logic empty_q;

  assign held_none = (fill_count_q == '0) && (ready_q == '0) && !out_valid_q && (&fifo_empty)
                   && !wr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else if (flush_i) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= held_none && !in_valid_i;
    end
  end

  assign empty_o = empty_q;

  // Write-back room
  // Both FIFOs count, because a word that loses the pick to the other bank
  // waits without any read. A stage read issued on room_o can block picks
  // RoomLead cycles after the sample, so the backlog stays within FifoDepth.
  logic [BacklogWidth-1:0] backlog;
  logic room_q;

  assign backlog = BacklogWidth'(fifo_level[0]) + BacklogWidth'(fifo_level[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else begin
      room_q <= (32'(backlog) <= RoomLimit);
    end
  end

  assign room_o = room_q;

  // Protocol checks
  `MK_ASSERT(BankRule, rd_valid_i |=> !wr_valid_o || wr_loc_o.bank != $past(rd_bank_i), clk_i,
             rst_ni)
  `MK_ASSERT(NoGroupOverrun, in_valid_i |-> !ready_q[fill_sel_q], clk_i, rst_ni)
  `MK_ASSERT(LastEndsGroup, in_valid_i && in_tag_i.last |-> group_done, clk_i, rst_ni)
  `MK_ASSERT(ModeStable, !empty_o || in_valid_i |=> $stable(mode_i), clk_i, rst_ni)
  `MK_ASSERT(
      ExchangeRadix,
      in_valid_i && (mode_i.op inside {SwrExchangeForward, SwrExchangeInverse}) |-> mode_i.radix != Radix16,
      clk_i, rst_ni)
  `MK_ASSERT(
      FieldInRange,
      in_valid_i && (mode_i.op != SwrBypass) |-> 32'(mode_i.field) + 32'(field_width) <= LocWidth,
      clk_i, rst_ni)
  `MK_ASSERT(
      GroupShared,
      in_valid_i && (fill_count_q != '0) |-> ((in_tag_i.loc ^ group_loc_q[fill_sel_q]) & ~field_mask) == '0,
      clk_i, rst_ni)
  `MK_ASSERT(PackedTransposeOnly,
             in_valid_i && mode_i.pack_odd |-> mode_i.op == SwrTranspose && mode_i.field == '0,
             clk_i, rst_ni)
  `MK_ASSERT(ReadsHonourRoom, rd_valid_i |-> $past(room_o), clk_i, rst_ni)
  `MK_ASSERT(BacklogWithinDepth, 32'(backlog) <= FifoDepth, clk_i, rst_ni)
  `MK_ASSERT(FifoLevelBounded,
             32'(fifo_level[0]) <= FifoCapacity && 32'(fifo_level[1]) <= FifoCapacity, clk_i,
             rst_ni)
  `MK_ASSERT_INIT(DepthCoversLead, FifoDepth > RoomLead)
  `MK_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(RdValidKnown, rd_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(WrLocKnown, wr_valid_o ? wr_loc_o : '0, clk_i, rst_ni)

`ifdef MK_ASSERT_ON
  // Conservation counters of the pass, cleared while idle
  localparam int unsigned CountWidth = 24;

  logic [CountWidth-1:0] words_in_q;
  logic [CountWidth-1:0] words_out_q;
  logic [Rows-1:0] in_seen_q;
  logic [Rows-1:0] out_seen_q;
  logic [Rows-1:0] group_rows;
  logic [CountWidth-1:0] words_dropped;

  assign group_rows = pack_odd ? {(Rows / 2) {2'b10}} : Rows'((32'd1 << (32'(last_row) + 1)) - 1);
  assign words_dropped = (group_done && pack_odd) ? CountWidth'(Rows / 2) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_in_q  <= '0;
      words_out_q <= '0;
      in_seen_q   <= '0;
      out_seen_q  <= '0;
    end else if (flush_i || (empty_o && !in_valid_i)) begin
      words_in_q  <= '0;
      words_out_q <= '0;
      in_seen_q   <= '0;
      out_seen_q  <= '0;
    end else begin
      words_in_q  <= words_in_q + CountWidth'(in_valid_i) - words_dropped;
      words_out_q <= words_out_q + CountWidth'(wr_valid_o);
      if (group_done) begin
        in_seen_q <= '0;
      end else if (in_valid_i) begin
        in_seen_q[in_row] <= 1'b1;
      end
      if (drain_done) begin
        out_seen_q <= '0;
      end else if (drain_valid) begin
        out_seen_q[drain_row_q] <= 1'b1;
      end
    end
  end

  // Every output word must read each store RAM exactly once
  logic [Lanes-1:0] lanes_taken;

  always_comb begin
    lanes_taken = '0;
    for (int l = 0; l < Lanes; l++) begin
      lanes_taken[lane_sel[l]] = 1'b1;
    end
  end

  `MK_ASSERT(GatherOneLanePerRam, drain_valid |-> &lanes_taken, clk_i, rst_ni)

  `MK_ASSERT(InOutBalanced, empty_o |-> words_in_q == words_out_q, clk_i, rst_ni)
  `MK_ASSERT(HeldBounded, words_out_q <= words_in_q && 32'(words_in_q - words_out_q) <= Capacity,
             clk_i, rst_ni)
  `MK_ASSERT(InFieldOnce, in_valid_i |-> !in_seen_q[in_row], clk_i, rst_ni)
  `MK_ASSERT(OutFieldOnce, drain_valid |-> !out_seen_q[drain_row_q], clk_i, rst_ni)
  `MK_ASSERT(OutGroupWhole, drain_done |-> (out_seen_q | (Rows'(1) << drain_row_q)) == group_rows,
             clk_i, rst_ni)
`endif

`ifdef FORMAL
`ifdef MK_SWR_ROOM_KEPT
  // Only where the harness closes the loop through a real address generator
  logic formal_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_room_q <= 1'b1;
    end else begin
      formal_room_q <= room_o;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!rd_valid_i || formal_room_q);
      assert (32'(backlog) <= FifoDepth);
    end
  end
`else
  // Single-expression forms for the model checker
  localparam int unsigned HeldWidth = 16;

  logic [HeldWidth-1:0] formal_held_q;
  logic [HeldWidth-1:0] formal_occupancy;
  logic formal_rd_valid_q;
  logic formal_rd_bank_q;

  // Words held, counted from the control state
  always_comb begin
    formal_occupancy = HeldWidth'(fill_count_q) + HeldWidth'(out_valid_q)
                     + HeldWidth'(fifo_level[0]) + HeldWidth'(fifo_level[1])
                     + HeldWidth'(wr_valid_q);
    for (int b = 0; b < Buffers; b++) begin
      if (ready_q[b]) begin
        formal_occupancy += pack_odd ? HeldWidth'(Rows / 2) : HeldWidth'(last_row) + 1'b1;
        if (drain_sel_q == 1'(b)) begin
          formal_occupancy -= pack_odd ? HeldWidth'(drain_row_q >> 1) : HeldWidth'(drain_row_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_rd_valid_q <= 1'b0;
      formal_rd_bank_q  <= 1'b0;
    end else begin
      formal_rd_valid_q <= rd_valid_i;
      formal_rd_bank_q  <= rd_bank_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_held_q <= '0;
    end else if (flush_i) begin
      formal_held_q <= '0;
    end else begin
      formal_held_q <= formal_held_q + HeldWidth'(in_valid_i) - HeldWidth'(wr_valid_o)
                     - ((group_done && pack_odd) ? HeldWidth'(Rows / 2) : '0);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      assert (!(wr_valid_o && formal_rd_valid_q && (wr_loc_o.bank == formal_rd_bank_q)));
      assert (formal_held_q == formal_occupancy);
      assert (32'(formal_held_q) <= Capacity);
      assert (drain_row_q <= last_row && fill_count_q <= last_row);
      assert (ready_q != 2'b11);
      assert (fill_sel_q == (drain_sel_q ^ (|ready_q)));
      assert (ready_q == '0 || fill_count_q <= drain_row_q);
      assert (ready_q[drain_sel_q] || (!ready_q[!drain_sel_q] && drain_row_q <= drain_first));
      assert (!empty_o || (formal_held_q == '0));
      assert (!empty_q || held_none);
      assert (!in_valid_i || !ready_q[fill_sel_q]);
      assert (32'(fifo_level[0]) <= FifoCapacity && 32'(fifo_level[1]) <= FifoCapacity);
    end
  end
`endif
`endif

endmodule
