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

  logic [Latency-1:0] live_q;
  logic [CreditWidth-1:0] outstanding_q, claimed_q;
  logic [FifoCountWidth-1:0] fifo_count;
  logic push, pop, fifo_empty, fifo_full;

  assign req_ready_o = 32'(outstanding_q) < Depth;
  assign accept_o = req_valid_i && req_ready_o && !flush_i;
  assign push = live_q[Latency-1] && !flush_i;
  assign pop = pop_i && !flush_i;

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

  // Credits and claims
  // The request valid, claim and pop come late, so each count works out its
  // next values ahead and they only pick one.
  logic [CreditWidth-1:0] outstanding_up, outstanding_down, claimed_up, claimed_down;

  assign outstanding_up = outstanding_q + 1'b1;
  assign outstanding_down = outstanding_q - 1'b1;
  assign claimed_up = claimed_q + 1'b1;
  assign claimed_down = claimed_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      claimed_q     <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
      claimed_q     <= '0;
    end else begin
      unique case ({
        accept_o, pop
      })
        2'b10:   outstanding_q <= outstanding_up;
        2'b01:   outstanding_q <= outstanding_down;
        default: outstanding_q <= outstanding_q;
      endcase
      unique case ({
        claim_i, pop
      })
        2'b10:   claimed_q <= claimed_up;
        2'b01:   claimed_q <= claimed_down;
        default: claimed_q <= claimed_q;
      endcase
    end
  end

  // Unclaimed words and the registered avail
  // A claim arrives ClaimLatency cycles after the avail_o that allowed it, so
  // each avail_o of those cycles is taken as a claim that is still coming.
  // The late claim_i only picks between two compares of registers.
  logic [CreditWidth-1:0] unclaimed_q;
  logic [CreditWidth:0] unclaimed_push;
  logic [CreditWidth:0] in_transit;
  logic avail_q;
  logic avail_if_claim, avail_if_none;

  if (ClaimLatency == 0) begin : g_claim_now
    assign in_transit = '0;
  end else begin : g_claim_late
    logic [ClaimLatency-1:0] offered;

    if (ClaimLatency == 1) begin : g_one
      assign offered = avail_q;
    end else begin : g_more
      logic [ClaimLatency-2:0] offered_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          offered_q <= '0;
        end else begin
          offered_q <= offered[ClaimLatency-2:0];
        end
      end

      assign offered = {offered_q, avail_q};
    end

    always_comb begin
      in_transit = '0;
      for (int unsigned cycle = 0; cycle < ClaimLatency; cycle++) begin
        in_transit += (CreditWidth + 1)'(offered[cycle]);
      end
    end
  end

  logic [CreditWidth-1:0] unclaimed_if_claim;

  assign unclaimed_push = (CreditWidth + 1)'(unclaimed_q) + (CreditWidth + 1)'(push);
  assign unclaimed_if_claim = CreditWidth'(unclaimed_push - 1'b1);
  assign avail_if_none = unclaimed_push > in_transit;
  assign avail_if_claim = unclaimed_push > in_transit + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unclaimed_q <= '0;
      avail_q     <= 1'b0;
    end else if (flush_i) begin
      unclaimed_q <= '0;
      avail_q     <= 1'b0;
    end else begin
      unclaimed_q <= claim_i ? unclaimed_if_claim : CreditWidth'(unclaimed_push);
      avail_q     <= claim_i ? avail_if_claim : avail_if_none;
    end
  end

  assign avail_o = avail_q;

  // Storage
  // The FIFO decides its reads and its bypass from registered counts, which
  // keeps the late pop off the RAM enables and the head's input select. Its
  // head then needs three entries for one pop a cycle.
  // verilator lint_off PINCONNECTEMPTY
  mk_fifo_ram #(
      .Width         (WordWidth),
      .Depth         (Depth),
      .HeadDepth     (HeadDepth),
      .RegisteredRoom(1'b1),
      .FlushGated    (1'b1)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push),
      .data_i (gen_word_i),
      .tag_i  (1'b0),
      .full_o (fifo_full),
      .pop_i  (pop),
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
  `MK_ASSERT(ClaimBacked, claim_i && !flush_i |-> unclaimed_q != '0, clk_i, rst_ni)
  `MK_ASSERT(UnclaimedCount, 32'(unclaimed_q) + 32'(claimed_q) == 32'(fifo_count), clk_i, rst_ni)
  `MK_ASSERT(PopClaimed, pop |-> claimed_q != '0, clk_i, rst_ni)
  `MK_ASSERT(PopNotEmpty, pop |-> !fifo_empty, clk_i, rst_ni)
  `MK_ASSERT(NoOverflow, push |-> !fifo_full, clk_i, rst_ni)
  `MK_ASSERT(CreditsInRange, 32'(outstanding_q) <= Depth, clk_i, rst_ni)
  `MK_ASSERT(ClaimsQueued, 32'(claimed_q) <= 32'(fifo_count), clk_i, rst_ni)
  `MK_ASSERT(QueuedHaveCredits, 32'(fifo_count) <= 32'(outstanding_q), clk_i, rst_ni)

endmodule
