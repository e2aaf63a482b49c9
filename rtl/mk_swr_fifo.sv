// Write-back FIFO of one scratchpad bank inside the switcher

`include "mk_assert.svh"

// Entries are stored in a 1R1W RAM and read ahead into a two-entry register
// head, so the head is valid without a read bubble and one entry can leave
// every cycle. A push that finds the RAM and the read pipeline empty goes
// straight into the head, which gives a one-cycle push-to-head latency.
module mk_swr_fifo
  import mk_pkg::*;
#(
    parameter int unsigned Depth = 32,
    parameter int unsigned TagWidth = 8,
    parameter int unsigned DataWidth = WordWidth,
    localparam int unsigned HeadDepth = 2,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned LevelWidth = $clog2(Depth + HeadDepth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [  TagWidth-1:0] push_tag_i,
    input  logic [ DataWidth-1:0] push_data_i,
    input  logic                  pop_i,
    output logic                  head_valid_o,
    output logic [  TagWidth-1:0] head_tag_o,
    output logic [ DataWidth-1:0] head_data_o,
    output logic                  empty_o,
    output logic [LevelWidth-1:0] level_o
);

  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);
  localparam int unsigned EntryWidth = TagWidth + DataWidth;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (32'(ptr) == Depth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] ram_count_q;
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
  logic [TagWidth-1:0] ram_tag;
  logic [DataWidth-1:0] ram_data;

  // Head room after this cycle's pop, counting the read in flight
  logic [HeadCountWidth:0] head_claimed;
  assign head_claimed = (HeadCountWidth + 1)'(head_count) + (HeadCountWidth + 1)'(read_pending_q)
                      - (HeadCountWidth + 1)'(pop_i);

  // Push routing
  assign bypass = push_i && (ram_count_q == '0) && !read_pending_q
                && (32'(head_claimed) < HeadDepth);
  assign ram_we = push_i && !bypass;
  assign ram_re = (ram_count_q != '0) && (32'(head_claimed) < HeadDepth);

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
      ram_count_q    <= ram_count_q + CountWidth'(ram_we) - CountWidth'(ram_re);
      read_pending_q <= ram_re;
    end
  end

  // Storage, tag and data apart so unused tag bits stay small
  mk_ram_2p #(
      .Depth(Depth),
      .Width(TagWidth)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_tag_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_tag)
  );

  mk_ram_2p #(
      .Depth(Depth),
      .Width(DataWidth)
  ) u_data_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_data)
  );

  // Register head
  assign head_push = read_pending_q || bypass;
  assign head_entry_in = read_pending_q ? {ram_tag, ram_data} : {push_tag_i, push_data_i};

  mk_fifo #(
      .Width(EntryWidth),
      .Depth(HeadDepth)
  ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (head_push),
      .data_i (head_entry_in),
      .full_o (head_full),
      .pop_i  (pop_i),
      .data_o (head_entry_out),
      .empty_o(head_empty),
      .count_o(head_count)
  );

  assign head_valid_o = !head_empty;
  assign {head_tag_o, head_data_o} = head_entry_out;
  assign level_o = LevelWidth'(ram_count_q) + LevelWidth'(read_pending_q) + LevelWidth'(head_count);
  assign empty_o = head_empty && !read_pending_q && (ram_count_q == '0);

  // A push into a full RAM would write the slot being read ahead
  `MK_ASSERT(NoOverflow, push_i |-> bypass || (32'(ram_count_q) < Depth), clk_i, rst_ni)
  `MK_ASSERT(PopWhenValid, pop_i |-> head_valid_o, clk_i, rst_ni)
  `MK_ASSERT(HeadClaimBound, 32'(head_count) + 32'(read_pending_q) <= HeadDepth, clk_i, rst_ni)
  `MK_ASSERT(HeadNotFullOnPush, head_push |-> !head_full || pop_i, clk_i, rst_ni)
  `MK_ASSERT(SinglePushSource, !(read_pending_q && bypass), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

`ifdef FORMAL
  int unsigned formal_gap;

  assign formal_gap = (wr_ptr_q >= rd_ptr_q) ? 32'(wr_ptr_q - rd_ptr_q)
                    : 32'(wr_ptr_q) + Depth - 32'(rd_ptr_q);

  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
`ifdef MK_SWR_DEPTH_CONTRACT
      // An unbounded proof takes the depth as the address order's contract
      assume (!push_i || bypass || (32'(ram_count_q) < Depth));
`else
      assert (!push_i || bypass || (32'(ram_count_q) < Depth));
`endif
      assert (!pop_i || head_valid_o);
      assert (32'(head_count) + 32'(read_pending_q) <= HeadDepth);
      assert (32'(ram_count_q) <= Depth);
      assert (32'(wr_ptr_q) < Depth && 32'(rd_ptr_q) < Depth);
      assert (formal_gap == ((32'(ram_count_q) == Depth) ? 0 : 32'(ram_count_q)));
    end
  end
`endif

endmodule
