// Register FIFO with first-word fall-through

`include "mk_assert.svh"

module mk_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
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

  // Rounded up to a power of two so that every pointer value reads a defined entry
  logic [Width-1:0] mem_q[2**PtrWidth];
  logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    if (32'(ptr) == Depth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      unique case ({
        push_i, pop_i
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (32'(count_q) == Depth);
  assign count_o = count_q;

  `MK_ASSERT(NoOverflow, push_i |-> !full_o || pop_i, clk_i, rst_ni)
  `MK_ASSERT(NoUnderflow, pop_i |-> !empty_o, clk_i, rst_ni)
  `MK_ASSERT(CountInRange, 32'(count_q) <= Depth, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

endmodule
