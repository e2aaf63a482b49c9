// Credits, claims and storage of one twiddle channel

`include "mk_assert.svh"

// A request is accepted only while the words in flight plus the words queued
// stay below Depth, so the storage never overflows. A shift register of valid
// bits follows every accepted request through the generator and pushes its
// word when the bit falls out, and a flush clears it together with the
// storage. The consumer claims a queued word before it pops it, and avail_o
// counts the queued words that are not claimed yet.
module mk_twg_queue
  import mk_pkg::*;
#(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Latency = 15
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
  localparam int unsigned FifoCountWidth = $clog2(Depth + 3);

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      claimed_q     <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
      claimed_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q + CreditWidth'(accept_o) - CreditWidth'(pop);
      claimed_q     <= claimed_q + CreditWidth'(claim_i) - CreditWidth'(pop);
    end
  end

  assign avail_o = 32'(fifo_count) > 32'(claimed_q);

  // Storage
  // verilator lint_off PINCONNECTEMPTY
  mk_fifo_ram #(
      .Width      (WordWidth),
      .Depth      (Depth),
      .ClaimedRoom(1'b0),
      .FlushGated (1'b1)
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
  `MK_ASSERT(ClaimAvailable, claim_i && !flush_i |-> avail_o, clk_i, rst_ni)
  `MK_ASSERT(PopClaimed, pop |-> claimed_q != '0, clk_i, rst_ni)
  `MK_ASSERT(PopNotEmpty, pop |-> !fifo_empty, clk_i, rst_ni)
  `MK_ASSERT(NoOverflow, push |-> !fifo_full, clk_i, rst_ni)
  `MK_ASSERT(CreditsInRange, 32'(outstanding_q) <= Depth, clk_i, rst_ni)
  `MK_ASSERT(ClaimsQueued, 32'(claimed_q) <= 32'(fifo_count), clk_i, rst_ni)
  `MK_ASSERT(QueuedHaveCredits, 32'(fifo_count) <= 32'(outstanding_q), clk_i, rst_ni)

endmodule
