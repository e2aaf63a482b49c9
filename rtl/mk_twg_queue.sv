// Credits, claims and storage of one twiddle channel

`include "mk_assert.svh"

// A request is accepted only while the words in flight plus the words queued
// stay below Depth, so the storage never overflows. A shift register of valid
// bits follows every accepted request through the generator and pushes its
// word when the bit falls out, and a flush clears it together with the
// storage. The consumer claims a queued word before it pops it. avail_o is a
// register that says a claim in this cycle finds an unclaimed word, so it
// counts every earlier avail_o whose claim may still be on its way here.
module mk_twg_queue
  import mk_pkg::*;
#(
    parameter int unsigned Depth        = 64,
    parameter int unsigned Latency      = 15,
    parameter int unsigned ClaimLatency = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  req_valid_i,
    output logic  req_ready_o,
    output logic  accept_o,
    input  logic  gen_valid_i,
    input  word_t gen_word_i,
    output logic  avail_o,
    input  logic  claim_i,
    input  logic  pop_i,
    output word_t factor_o,
    input  logic  flush_i
);

  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned FifoCountWidth = $clog2(Depth + 1);
  localparam int unsigned HeadDepth = 3;
  // Claims are counted from their own register, a cycle after they come
  localparam int unsigned SeenLatency = ClaimLatency + 1;

  logic [Latency-1:0] live_q;
  logic [FifoCountWidth-1:0] fifo_count;
  logic push, pop, fifo_pop, fifo_empty, fifo_full;
  logic ready_q;

  // The flush clears every count and the FIFO itself, so the push and pop
  // that reach the FIFO need no gating by it, which keeps the flush off the
  // head registers. A pop can come in the flush cycle of a load channel's
  // abort, after the FIFO has emptied, so the FIFO's pop is held back while
  // it is empty instead. PopNotEmpty still checks every other pop.
  assign req_ready_o = ready_q;
  assign accept_o = req_valid_i && ready_q && !flush_i;
  assign push = live_q[Latency-1];
  assign pop = pop_i && !flush_i;
  assign fifo_pop = pop_i && !fifo_empty;

  // Words in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (flush_i) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[Latency-2:0], accept_o};
    end
  end

  // Credits
  // The request valid and the pop come late, after the hold buffers of the
  // unit's long clock tree, so they reach only the ready register, which
  // picks among compares worked out ahead, and registers of their own. The
  // count follows a cycle behind, from the registered accept and pop.
  logic [CreditWidth-1:0] credits_q, outstanding;
  logic pop_q;
  logic ready_if_accept, ready_if_none;

  assign outstanding = credits_q + CreditWidth'(live_q[0]) - CreditWidth'(pop_q);
  assign ready_if_accept = 32'(outstanding) + 1 < Depth;
  assign ready_if_none = 32'(outstanding) < Depth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      pop_q     <= 1'b0;
      ready_q   <= 1'b1;
    end else if (flush_i) begin
      credits_q <= '0;
      pop_q     <= 1'b0;
      ready_q   <= 1'b1;
    end else begin
      credits_q <= outstanding;
      pop_q     <= pop_i;
      unique case ({
        accept_o, pop_i
      })
        2'b10:   ready_q <= ready_if_accept;
        2'b01:   ready_q <= 1'b1;
        default: ready_q <= ready_if_none;
      endcase
    end
  end

  // Unclaimed words and the registered avail
  // A claim arrives ClaimLatency cycles after the avail_o that allowed it and
  // is counted a cycle later still, so each avail_o of those cycles is taken
  // as a claim that is still coming.
  logic [CreditWidth-1:0] unclaimed_q;
  logic [CreditWidth:0] unclaimed_push;
  logic [CreditWidth:0] in_transit;
  logic [SeenLatency-1:0] offered;
  logic claim_q;
  logic avail_q;

  if (SeenLatency == 1) begin : g_one
    assign offered = avail_q;
  end else begin : g_more
    logic [SeenLatency-2:0] offered_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offered_q <= '0;
      end else begin
        offered_q <= offered[SeenLatency-2:0];
      end
    end

    assign offered = {offered_q, avail_q};
  end

  always_comb begin
    in_transit = '0;
    for (int unsigned cycle = 0; cycle < SeenLatency; cycle++) begin
      in_transit += (CreditWidth + 1)'(offered[cycle]);
    end
  end

  assign unclaimed_push = (CreditWidth + 1)'(unclaimed_q) + (CreditWidth + 1)'(push) -
      (CreditWidth + 1)'(claim_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q     <= 1'b0;
      unclaimed_q <= '0;
      avail_q     <= 1'b0;
    end else if (flush_i) begin
      claim_q     <= 1'b0;
      unclaimed_q <= '0;
      avail_q     <= 1'b0;
    end else begin
      claim_q     <= claim_i;
      unclaimed_q <= CreditWidth'(unclaimed_push);
      avail_q     <= unclaimed_push > in_transit;
    end
  end

  assign avail_o = avail_q;

  // Claimed words, for the checks
  logic [CreditWidth-1:0] claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else if (flush_i) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= claimed_q + CreditWidth'(claim_i) - CreditWidth'(pop);
    end
  end

  // Storage
  // The FIFO decides its reads and its bypass from registered counts, which
  // keeps the late pop off the RAM enables and the head's input select. Its
  // head then needs three entries for one pop a cycle.
  // verilator lint_off PINCONNECTEMPTY
  mk_fifo_ram #(
      .Width         (WordWidth),
      .Depth         (Depth),
      .HeadDepth     (HeadDepth),
      .RegisteredRoom(1'b1)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push),
      .data_i (gen_word_i),
      .tag_i  (1'b0),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (factor_o),
      .tag_o  (),
      .empty_o(fifo_empty),
      .idle_o (),
      .count_o(fifo_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  `MK_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(ClaimKnown, claim_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(FlushKnown, flush_i, clk_i, rst_ni)
  `MK_ASSERT(GeneratorInStep, push |-> gen_valid_i, clk_i, rst_ni)
  `MK_ASSERT(ClaimBacked, claim_i && !flush_i |-> unclaimed_q > CreditWidth'(claim_q), clk_i,
             rst_ni)
  `MK_ASSERT(UnclaimedCount, 32'(unclaimed_q) - 32'(claim_q) + 32'(claimed_q) == 32'(fifo_count),
             clk_i, rst_ni)
  `MK_ASSERT(PopClaimed, pop |-> claimed_q != '0, clk_i, rst_ni)
  `MK_ASSERT(PopNotEmpty, pop |-> !fifo_empty, clk_i, rst_ni)
  `MK_ASSERT(NoOverflow, push |-> !fifo_full, clk_i, rst_ni)
  `MK_ASSERT(CreditsInRange, 32'(outstanding) <= Depth, clk_i, rst_ni)
  `MK_ASSERT(ReadyFollowsCredits, req_ready_o == (32'(outstanding) < Depth), clk_i, rst_ni)
  `MK_ASSERT(ClaimsQueued, 32'(claimed_q) <= 32'(fifo_count), clk_i, rst_ni)
  `MK_ASSERT(QueuedHaveCredits, 32'(fifo_count) <= 32'(outstanding), clk_i, rst_ni)

endmodule
