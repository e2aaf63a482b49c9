// FIFO with a two-port RAM behind a register head

`include "mk_assert.svh"

// Entries wait in a 1R1W RAM and are read ahead into a small mk_fifo head, so data_o comes
// from flops (or the head's ring) without a read bubble. A push that finds the RAM and the
// read pipeline empty goes straight to the head, which keeps the push-to-head latency at one
// cycle. An optional tag is carried beside the data in a RAM of its own, so a narrow tag
// never widens the data macro.
//
// With RegisteredRoom set, the read-ahead and the bypass look at registered counts only and
// count_o and full_o come from a count register. This keeps pop_i off the RAM's enables for
// timing. The capacity is then Depth in all, and a head of three entries is needed for one
// pop a cycle. Without it the decisions take this cycle's pop into account, a head of two
// sustains one pop a cycle, and the capacity is Depth + HeadDepth.
module mk_fifo_ram #(
    parameter int unsigned Width = 8,
    parameter int unsigned TagWidth = 0,
    parameter int unsigned Depth = 8,
    parameter int unsigned HeadDepth = 2,
    parameter bit RegisteredRoom = 1'b0,
    // Room test of the pop-aware mode: the head's full flag and a sum (0) or the room claimed
    // after the pop (1). They differ only on an illegal pop or a head past HeadDepth, and each
    // user keeps the form of its signed-off netlist.
    parameter bit ClaimedRoom = 1'b1,
    parameter bit FlushGated = 1'b0,
    parameter bit FlopHead = 1'b1,
    localparam int unsigned Capacity = RegisteredRoom ? Depth : Depth + HeadDepth,
    localparam int unsigned CountWidth = $clog2(Capacity + 1),
    localparam int unsigned TagBits = (TagWidth > 0) ? TagWidth : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic [   TagBits-1:0] tag_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic [   TagBits-1:0] tag_o,
    output logic                  empty_o,
    output logic                  idle_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned RamCountWidth = $clog2(Depth + 1);
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);
  localparam int unsigned ClaimWidth = HeadCountWidth + 1;
  localparam int unsigned EntryWidth = TagWidth + Width;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (32'(ptr) == Depth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [RamCountWidth-1:0] ram_count_q;
  logic read_pending_q;

  logic [HeadCountWidth-1:0] head_count;
  logic head_empty;
  logic head_full;
  logic bypass;
  logic ram_we;
  logic ram_re;
  logic head_push;
  logic [EntryWidth-1:0] head_entry_in;
  logic [EntryWidth-1:0] head_entry_out;
  logic [EntryWidth-1:0] push_entry;
  logic [EntryWidth-1:0] ram_entry;
  logic [Width-1:0] ram_data;

  // Push routing and read-ahead
  if (RegisteredRoom) begin : g_registered_room
    assign bypass = push_i && (ram_count_q == '0) && !read_pending_q
                  && (32'(head_count) < HeadDepth);
    assign ram_re = (ram_count_q != '0) && (32'(head_count) + 32'(read_pending_q) < HeadDepth);
  end else if (ClaimedRoom) begin : g_claimed_room
    logic [ClaimWidth-1:0] head_claimed;

    assign head_claimed = ClaimWidth'(head_count) + ClaimWidth'(read_pending_q)
                        - ClaimWidth'(pop_i);
    assign bypass = push_i && (ram_count_q == '0) && !read_pending_q
                  && (32'(head_claimed) < HeadDepth);
    assign ram_re = (ram_count_q != '0) && (32'(head_claimed) < HeadDepth);
  end else begin : g_full_room
    assign bypass = push_i && (ram_count_q == '0) && !read_pending_q && (!head_full || pop_i);
    assign ram_re = (ram_count_q != '0)
                  && (32'(head_count) + 32'(read_pending_q) + 1 <= HeadDepth + 32'(pop_i));
  end

  assign ram_we = push_i && !bypass;
  assign head_push = read_pending_q || bypass;

  // RAM pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_we) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_re) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q    <= ram_count_q + RamCountWidth'(ram_we) - RamCountWidth'(ram_re);
      read_pending_q <= ram_re;
    end
  end

  // Storage
  logic ram_write;
  logic ram_read;

  assign ram_write = ram_we && !(FlushGated && flush_i);
  assign ram_read  = ram_re && !(FlushGated && flush_i);

  mk_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_data)
  );

  if (TagWidth > 0) begin : g_tag
    logic [TagWidth-1:0] ram_tag;

    mk_ram_2p #(
        .Depth(Depth),
        .Width(TagWidth)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(tag_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_tag)
    );

    assign push_entry = {tag_i, data_i};
    assign ram_entry = {ram_tag, ram_data};
    assign {tag_o, data_o} = head_entry_out;
  end else begin : g_no_tag
    // verilator lint_off UNUSEDSIGNAL  // the tag port is a placeholder bit
    logic unused_tag;
    assign unused_tag = ^tag_i;
    // verilator lint_on UNUSEDSIGNAL

    assign push_entry = data_i;
    assign ram_entry = ram_data;
    assign data_o = head_entry_out;
    assign tag_o = '0;
  end

  // Register head
  // Both selects give the same entry whenever the head is pushed. The full-room form keeps
  // the bypass select of its signed-off netlists, because the other one synthesized larger.
  if (!RegisteredRoom && !ClaimedRoom) begin : g_bypass_select
    assign head_entry_in = bypass ? push_entry : ram_entry;
  end else begin : g_read_select
    assign head_entry_in = read_pending_q ? ram_entry : push_entry;
  end

  mk_fifo #(
      .Width   (EntryWidth),
      .Depth   (HeadDepth),
      .FlopHead(FlopHead)
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (head_push && !(FlushGated && flush_i)),
      .data_i (head_entry_in),
      .full_o (head_full),
      .pop_i  (pop_i && !(FlushGated && flush_i)),
      .data_o (head_entry_out),
      .empty_o(head_empty),
      .count_o(head_count)
  );

  // Count and flags
  if (RegisteredRoom) begin : g_count
    logic [CountWidth-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (flush_i) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
      end
    end

    assign count_o = count_q;
    assign full_o  = (32'(count_q) == Depth);

    `MK_ASSERT(CountsAgree,
               32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(head_count), clk_i,
               rst_ni)
  end else begin : g_level
    assign count_o = CountWidth'(ram_count_q) + CountWidth'(read_pending_q)
                   + CountWidth'(head_count);
    assign full_o = (32'(ram_count_q) == Depth);
  end

  assign empty_o = head_empty;
  assign idle_o  = head_empty && !read_pending_q && (ram_count_q == '0);

  // A push into a full RAM would write the entry that is being read ahead
  `MK_ASSERT(NoOverflow, push_i && !flush_i |-> !full_o || (RegisteredRoom && pop_i), clk_i, rst_ni)
  `MK_ASSERT(RamNoOverflow, ram_we && !flush_i |-> 32'(ram_count_q) < Depth, clk_i, rst_ni)
  `MK_ASSERT(NoUnderflow, pop_i && !flush_i |-> !empty_o, clk_i, rst_ni)
  `MK_ASSERT(HeadClaimBound, 32'(head_count) + 32'(read_pending_q) <= HeadDepth, clk_i, rst_ni)
  `MK_ASSERT(HeadNotFullOnPush, head_push && !flush_i |-> !head_full || pop_i, clk_i, rst_ni)
  `MK_ASSERT(SinglePushSource, !(read_pending_q && bypass), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

`ifdef FORMAL
  int unsigned formal_gap;

  assign formal_gap = (wr_ptr_q >= rd_ptr_q) ? 32'(wr_ptr_q - rd_ptr_q)
                    : 32'(wr_ptr_q) + Depth - 32'(rd_ptr_q);

  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
`ifdef MK_FIFO_RAM_DEPTH_CONTRACT
      // An unbounded proof takes the depth as a contract of the user
      assume (!ram_we || (32'(ram_count_q) < Depth));
`else
      assert (!ram_we || (32'(ram_count_q) < Depth));
`endif
      assert (!pop_i || !head_empty);
      assert (32'(head_count) + 32'(read_pending_q) <= HeadDepth);
      assert (32'(ram_count_q) <= Depth);
      assert (32'(wr_ptr_q) < Depth && 32'(rd_ptr_q) < Depth);
      assert (formal_gap == ((32'(ram_count_q) == Depth) ? 0 : 32'(ram_count_q)));
    end
  end
`endif

endmodule
