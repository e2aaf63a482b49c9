// Load placement: plain loads to the bank ports, twisted loads into the datapath

`include "mk_assert.svh"

// A plain load registers each slot on the load port of its bank. A twisted
// load parks up to two words in the same registers and sends them one per
// cycle, lowest location first, to the butterfly's load port once the
// twist factor of that word is available. Twist requests run ahead from
// their own counter because the unpacker delivers words in location order.
// A chunk load takes one word per cycle on slot 0 and sends it on, tagged
// with its row in the chunk, once its stage-channel factor is available.
module mk_agu_load
  import mk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      twist_i,
    input  logic                      chunk_i,
    input  logic                      chunk_avail_i,
    input  log_n_t                    log_n_i,
    input  loc_t                      last_word_i,
    input  logic                      start_i,
    input  logic                      go_i,
    // The pass and its kind in the next cycle, for the registered ready
    input  logic                      go_next_i,
    input  logic                      twist_next_i,
    input  logic                      chunk_next_i,
    input  logic                      kill_i,
    output logic                      last_o,
    output logic                      busy_o,
    // Words from the unpacker
    input  logic      [LoadSlots-1:0] ld_valid_i,
    output logic                      ld_ready_o,
    input  loc_t      [LoadSlots-1:0] ld_index_i,
    input  word_t     [LoadSlots-1:0] ld_data_i,
    // Scratchpad load ports, index = bank
    output logic      [LoadSlots-1:0] ld_wr_valid_o,
    output spm_addr_t [LoadSlots-1:0] ld_wr_addr_o,
    output word_t     [LoadSlots-1:0] ld_wr_data_o,
    // Twisted words into the datapath
    output logic                      send_o,
    output logic                      tl_valid_o,
    output word_t                     tl_data_o,
    output loc_t                      tl_loc_o,
    // Load-twist channel
    output logic                      tw_ld_req_valid_o,
    input  logic                      tw_ld_req_ready_i,
    output tw_req_t                   tw_ld_req_o,
    input  logic                      tw_ld_avail_i,
    output logic                      tw_ld_claim_o,
    output logic                      tw_ld_pop_o
);

  localparam int unsigned Slots = LoadSlots;
  localparam int unsigned CountWidth = LocWidth + 1;
  localparam int unsigned TwistAmountWidth = $clog2(MaxLogNLimit);

  typedef logic [CountWidth-1:0] count_t;

  logic   plain;
  count_t words;
  logic   run;
  logic   avail;

  // go_i comes from registers and kill_i carries the abort, so the abort and
  // the factor handshake join each path last
  assign plain = !twist_i && !chunk_i;
  assign words = count_t'(last_word_i) + 1'b1;
  assign run   = go_i && !kill_i;
  assign avail = chunk_i ? chunk_avail_i : tw_ld_avail_i;

  // Staging registers, one per bank for plain loads and one per slot for twisted loads.
  // A chunk word goes to the free entry and carries its arrival count as its
  // location, so the oldest word is always the lowest.
  logic              ready_q;
  logic  [Slots-1:0] taken;
  logic  [Slots-1:0] accept;
  logic  [Slots-1:0] staged_d;
  loc_t              arrived_q;
  loc_t              arrived;
  logic  [Slots-1:0] slot_bank;
  logic  [Slots-1:0] entry_load;
  logic  [Slots-1:0] entry_from_one;
  logic  [Slots-1:0] staged_q;
  logic  [Slots-1:0] wr_valid_q;
  loc_t  [Slots-1:0] entry_loc_q;
  word_t [Slots-1:0] entry_data_q;
  logic              head;
  logic              send;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assign slot_bank[s] = ^ld_index_i[s];
  end

  // Words taken while the abort arrives are dropped with the pass
  assign taken  = ld_valid_i & {Slots{ready_q}} & (chunk_i ? Slots'(1) : '1);
  assign accept = taken & {Slots{run}};

  for (genvar e = 0; e < Slots; e++) begin : g_entry
    logic plain_load;

    assign plain_load = (accept[0] && (slot_bank[0] == 1'(e)))
                     || (accept[1] && (slot_bank[1] == 1'(e)));

    if (e == 0) begin : g_plain_zero
      assign entry_from_one[e] = plain ? accept[1] && (slot_bank[1] == 1'b0) : 1'b0;
      assign entry_load[e] = plain ? plain_load : chunk_i ? accept[0] && !staged_q[0] : accept[e];
    end else begin : g_plain_one
      assign entry_from_one[e] = plain ? !(accept[0] && slot_bank[0]) : !chunk_i;
      assign entry_load[e] = plain ? plain_load : chunk_i ? accept[0] && staged_q[0] : accept[e];
    end

    always_ff @(posedge clk_i) begin
      if (entry_load[e]) begin
        entry_loc_q[e]  <= chunk_i ? arrived : entry_from_one[e] ? ld_index_i[1] : ld_index_i[0];
        entry_data_q[e] <= entry_from_one[e] ? ld_data_i[1] : ld_data_i[0];
      end
    end

    assign staged_d[e] = !kill_i && ((staged_q[e] && !(send && head == 1'(e)))
                       || (!plain && entry_load[e]));

    `MK_ASSERT(EntryFree, !plain && entry_load[e] |-> !staged_q[e], clk_i, rst_ni)

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_valid_q[e] <= 1'b0;
        staged_q[e]   <= 1'b0;
      end else begin
        wr_valid_q[e] <= plain && entry_load[e];
        staged_q[e]   <= staged_d[e];
      end
    end

    assign ld_wr_valid_o[e] = wr_valid_q[e];
    assign ld_wr_addr_o[e]  = spm_addr_t'(entry_loc_q[e] >> 1);
    assign ld_wr_data_o[e]  = entry_data_q[e];
  end

  assign head = !(staged_q[0] && (!staged_q[1] || entry_loc_q[0] < entry_loc_q[1]));
  assign send = run && (|staged_q) && avail;

  // Load ready
  // The ready is a register, so it cannot know whether a staged word goes
  // out next cycle. A twisted load therefore takes a pair only into empty
  // staging, and a chunk load takes its one word while an entry is free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      arrived_q <= '0;
    end else begin
      ready_q <= go_next_i && ((!twist_next_i && !chunk_next_i)
               || (twist_next_i ? staged_d == '0 : !(&staged_d)));
      arrived_q <= arrived + loc_t'(accept[0] && chunk_i);
    end
  end

  assign arrived = start_i ? '0 : arrived_q;

  assign ld_ready_o = ready_q;

  // Rows sent, the tag of a chunk load word
  loc_t order_q;
  loc_t order_loc;

  assign order_loc = start_i ? '0 : order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else begin
      order_q <= send ? order_loc + 1'b1 : order_loc;
    end
  end

  // Words into the datapath
  // The word, its location and its twist claim leave registers a cycle after
  // the send, so the factor pop below counts from the registered claim.
  logic  tl_valid_q;
  word_t tl_data_q;
  loc_t  tl_loc_q;
  loc_t  send_loc;

  assign send_loc = chunk_i ? order_loc : entry_loc_q[head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tl_valid_q <= 1'b0;
    end else begin
      tl_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      tl_data_q <= entry_data_q[head];
      tl_loc_q  <= send_loc;
    end
  end

  assign send_o     = send;
  assign tl_valid_o = tl_valid_q;
  assign tl_data_o  = tl_data_q;
  assign tl_loc_o   = tl_loc_q;

  // Twist claims
  logic ld_claim;
  logic ld_claim_q;

  assign ld_claim = send && !chunk_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_claim_q <= 1'b0;
    end else begin
      ld_claim_q <= ld_claim;
    end
  end

  assign tw_ld_claim_o = ld_claim_q;

  // Word count of the pass
  // Both sums and their compares come from registers, and the words taken
  // this cycle pick one. last_o leaves out the kill, which the issue slot
  // applies on its own.
  count_t done_q;
  count_t done_base;
  count_t done_one;
  count_t done_two;
  count_t done_next;
  logic   take_one;
  logic   take_two;

  assign done_base = start_i ? '0 : done_q;
  assign done_one  = done_base + count_t'(1);
  assign done_two  = done_base + count_t'(2);
  assign take_one  = plain ? ^taken : (|staged_q) && avail;
  assign take_two  = plain && (&taken);
  assign done_next = !run ? done_base : take_two ? done_two : take_one ? done_one : done_base;
  assign last_o    = go_i && (take_two ? done_two == words : take_one && done_one == words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_next;
    end
  end

  assign busy_o = (|staged_q) || (|wr_valid_q) || tl_valid_q;

  // Twist requests
  logic                        req_active_q;
  loc_t                        req_count_q;
  logic                        req_valid_q;
  logic [     PsiExpWidth-1:0] req_exp_q;
  logic [TwistAmountWidth-1:0] twist_amount;

  assign twist_amount = TwistAmountWidth'(log_n_t'(MaxLogNLimit) - log_n_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
      req_count_q  <= '0;
      req_valid_q  <= 1'b0;
      req_exp_q    <= '0;
    end else if (kill_i) begin
      req_active_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else if (start_i) begin
      req_active_q <= twist_i;
      req_count_q  <= '0;
    end else if (!req_valid_q || tw_ld_req_ready_i) begin
      req_valid_q <= req_active_q;
      req_exp_q   <= (PsiExpWidth'(req_count_q) << twist_amount) << TwRuleExpScale;
      if (req_active_q) begin
        req_active_q <= (req_count_q != last_word_i);
        req_count_q  <= req_count_q + 1'b1;
      end
    end
  end

  assign tw_ld_req_valid_o = req_valid_q;
  always_comb begin
    tw_ld_req_o       = '0;
    tw_ld_req_o.op    = TwShift;
    tw_ld_req_o.exp   = req_exp_q;
    tw_ld_req_o.radix = Radix16;
    tw_ld_req_o.step  = ShiftWidth'(78);
  end

  // Factor pop when the word reaches the multipliers
  logic [BuStages-1:0] pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= '0;
    end else begin
      pop_q <= {pop_q[BuStages-2:0], ld_claim_q};
    end
  end

  assign tw_ld_pop_o = pop_q[BuStages-1];

  // Load words
  // The unpacker holds an offered word unchanged while the load runs, except
  // that the DMA withdraws it when it stops the load on a read error or a
  // noncanonical point. The pass only learns of that when the DMA has
  // drained, so after a withdrawal no word may be offered until the pass ends.
  logic [Slots-1:0] offered_q;
  logic [Slots-1:0] withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q   <= '0;
      withdrawn_q <= '0;
    end else begin
      offered_q <= ld_valid_i & {Slots{!ld_ready_o && run}};
      for (int s = 0; s < Slots; s++) begin
        if (!run) begin
          withdrawn_q[s] <= 1'b0;
        end else if (offered_q[s] && !ld_valid_i[s]) begin
          withdrawn_q[s] <= 1'b1;
        end
      end
    end
  end

  `MK_ASSERT(Ld0Hold, offered_q[0] && run && ld_valid_i[0] |-> $stable
                      ({ld_index_i[0], ld_data_i[0]}), clk_i, rst_ni)
  `MK_ASSERT(Ld1Hold, offered_q[1] && run && ld_valid_i[1] |-> $stable
                      ({ld_index_i[1], ld_data_i[1]}), clk_i, rst_ni)
  `MK_ASSERT(Ld0StaysWithdrawn, withdrawn_q[0] && run |-> !ld_valid_i[0], clk_i, rst_ni)
  `MK_ASSERT(Ld1StaysWithdrawn, withdrawn_q[1] && run |-> !ld_valid_i[1], clk_i, rst_ni)
  // An abort stops the load and flushes the twist channel, so a request may be withdrawn then
  `MK_ASSERT(TwLdReqHold,
             tw_ld_req_valid_o && !tw_ld_req_ready_i && run |=> !run || tw_ld_req_valid_o && $stable
             (tw_ld_req_o), clk_i, rst_ni)
  `MK_ASSERT(SlotBanksDiffer, accept == 2'b11 |-> slot_bank[0] != slot_bank[1], clk_i, rst_ni)
  `MK_ASSERT(Slot0InRange, accept[0] && !chunk_i |-> (ld_index_i[0] & ~last_word_i) == '0, clk_i,
             rst_ni)
  `MK_ASSERT(Slot1InRange, accept[1] |-> (ld_index_i[1] & ~last_word_i) == '0, clk_i, rst_ni)
  `MK_ASSERT(NoExtraWords, done_base == words |-> accept == '0 && !send, clk_i, rst_ni)
  `MK_ASSERT(TwistInOrder, send |-> send_loc == order_loc, clk_i, rst_ni)
  `MK_ASSERT(ChunkOneSlot, run && chunk_i |-> !ld_valid_i[1], clk_i, rst_ni)
  `MK_ASSERT(ChunkNotTwisted, !(chunk_i && twist_i), clk_i, rst_ni)
  `MK_ASSERT(ClaimOnlyAvailable, tw_ld_claim_o |-> $past(tw_ld_avail_i), clk_i, rst_ni)
  `MK_ASSERT(NoLoadWhileStopped, !run |-> accept == '0 && !send, clk_i, rst_ni)
  `MK_ASSERT(ReadyOnlyRunning, ld_ready_o |-> go_i, clk_i, rst_ni)
  `MK_ASSERT(ReadyFollowsState,
             ld_ready_o == (go_i && (plain || (twist_i ? staged_q == '0 : !(&staged_q)))), clk_i,
             rst_ni)

endmodule
