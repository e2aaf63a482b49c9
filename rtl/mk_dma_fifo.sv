// FIFO with a two-port RAM behind a register head, same ports as mk_fifo
//
// Entries wait in the RAM and are read ahead into a small register queue, so data_o comes
// from flops. A push that finds the RAM and the read pipeline empty goes straight to the head,
// which keeps the push-to-head latency at one cycle. The read decision uses registered counts
// only: a head of two entries sustains one pop every other cycle, three entries one pop a cycle.

`include "mk_assert.svh"

module mk_dma_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8,
    parameter int unsigned HeadDepth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (32'(ptr) == Depth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  logic [CountWidth-1:0] count_q, ram_count_q;
  logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;
  logic read_q;
  logic [HeadCountWidth-1:0] head_count;
  logic head_empty;
  logic bypass, ram_we, ram_re, head_push;
  logic [Width-1:0] ram_rdata;

  // Push routing and read-ahead
  assign bypass = push_i && (ram_count_q == '0) && !read_q && (32'(head_count) < HeadDepth);
  assign ram_we = push_i && !bypass;
  assign ram_re = (ram_count_q != '0) && (32'(head_count) + 32'(read_q) < HeadDepth);
  assign head_push = read_q || bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      read_q <= 1'b0;
    end else if (flush_i) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      read_q <= 1'b0;
    end else begin
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
      ram_count_q <= ram_count_q + CountWidth'(ram_we) - CountWidth'(ram_re);
      read_q <= ram_re;
      if (ram_we) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_re) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
    end
  end

  mk_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Register head
  // verilator lint_off PINCONNECTEMPTY  // the room is taken from the count
  mk_fifo #(
      .Width   (Width),
      .Depth   (HeadDepth),
      .FlopHead(1'b1)
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (head_push),
      .data_i (read_q ? ram_rdata : data_i),
      .full_o (),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(head_empty),
      .count_o(head_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign empty_o = head_empty;
  assign full_o  = (32'(count_q) == Depth);
  assign count_o = count_q;

  // A push into a full RAM would write the entry that is being read ahead
  `MK_ASSERT(NoOverflow, push_i |-> !full_o || pop_i, clk_i, rst_ni)
  `MK_ASSERT(RamNoOverflow, ram_we |-> 32'(ram_count_q) < Depth, clk_i, rst_ni)
  `MK_ASSERT(NoUnderflow, pop_i |-> !empty_o, clk_i, rst_ni)
  `MK_ASSERT(HeadClaimBound, 32'(head_count) + 32'(read_q) <= HeadDepth, clk_i, rst_ni)
  `MK_ASSERT(SinglePushSource, !(read_q && bypass), clk_i, rst_ni)
  `MK_ASSERT(CountsAgree, 32'(count_q) == 32'(ram_count_q) + 32'(read_q) + 32'(head_count), clk_i,
             rst_ni)
  `MK_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

endmodule
