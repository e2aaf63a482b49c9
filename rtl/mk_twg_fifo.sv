// First-word fall-through FIFO on a two-port register file

`include "mk_assert.svh"

// Words are kept in the RAM macro, and a two-entry flop buffer holds the head
// so that data_o is valid without a read cycle and comes straight from flops.
// A push bypasses the RAM while the RAM is empty and no read is in flight.
// Reads are issued ahead of time whenever the buffer will have room for the
// returning word, which sustains one pop per cycle.
module mk_twg_fifo
  import mk_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned CountWidth = $clog2(Depth + 4)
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

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned RamCountWidth = $clog2(Depth + 1);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  function automatic logic [AddrWidth-1:0] next_addr(input logic [AddrWidth-1:0] addr);
    if (32'(addr) == Depth - 1) begin
      return '0;
    end
    return addr + 1'b1;
  endfunction

  logic [AddrWidth-1:0] write_addr_q, read_addr_q;
  logic [RamCountWidth-1:0] ram_count_q;
  logic read_pending_q;
  logic [HeadCountWidth-1:0] head_count;
  logic head_empty, head_full;
  logic bypass, ram_write, ram_read, head_push;
  logic [Width-1:0] ram_data, head_data;

  // Routing
  assign ram_read = (ram_count_q != '0) &&
      (32'(head_count) + 32'(read_pending_q) + 1 <= HeadDepth + 32'(pop_i));
  assign bypass = push_i && (ram_count_q == '0) && !read_pending_q && (!head_full || pop_i);
  assign ram_write = push_i && !bypass;
  assign head_push = bypass || read_pending_q;
  assign head_data = bypass ? data_i : ram_data;

  // RAM pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_addr_q <= next_addr(write_addr_q);
      end
      if (ram_read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
      ram_count_q    <= ram_count_q + RamCountWidth'(ram_write) - RamCountWidth'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  mk_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write && !flush_i),
      .waddr_i(write_addr_q),
      .wdata_i(data_i),
      .re_i   (ram_read && !flush_i),
      .raddr_i(read_addr_q),
      .rdata_o(ram_data)
  );

  // Head buffer
  mk_fifo #(
      .Width   (Width),
      .Depth   (HeadDepth),
      .FlopHead(1'b1)
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (head_push && !flush_i),
      .data_i (head_data),
      .full_o (head_full),
      .pop_i  (pop_i && !flush_i),
      .data_o (data_o),
      .empty_o(head_empty),
      .count_o(head_count)
  );

  assign count_o = CountWidth'(ram_count_q) + CountWidth'(read_pending_q) + CountWidth'(head_count);
  assign empty_o = head_empty;
  assign full_o = 32'(ram_count_q) == Depth;

  `MK_ASSERT(NoOverflow, push_i && !flush_i |-> !full_o, clk_i, rst_ni)
  `MK_ASSERT(NoUnderflow, pop_i && !flush_i |-> !head_empty, clk_i, rst_ni)
  `MK_ASSERT(PendingHasRoom, read_pending_q |-> !head_full || pop_i, clk_i, rst_ni)

endmodule
