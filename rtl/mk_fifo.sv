// Register FIFO with first-word fall-through

`include "mk_assert.svh"

// By default the entries form a circular buffer and data_o is read through a
// multiplexer on the read pointer. With FlopHead set they form a queue that
// shifts towards entry 0 on every pop, so data_o comes straight from flops at
// the cost of a multiplexer in front of every entry.
module mk_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit FlopHead = 1'b0,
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

  logic [CountWidth-1:0] count_q;

  // Count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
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
  if (FlopHead) begin : g_shift
    logic [Depth-1:0][Width-1:0] entry_q;

    // A push lands behind the last entry that remains after the pop
    always_ff @(posedge clk_i) begin
      for (int index = 0; index < Depth; index++) begin
        if (push_i && 32'(count_q) == index + 32'(pop_i)) begin
          entry_q[index] <= data_i;
        end else if (pop_i && index < Depth - 1) begin
          entry_q[index] <= entry_q[(index+1)%Depth];
        end
      end
    end

    assign data_o = entry_q[0];
  end else begin : g_ring
    // Rounded up to a power of two so that every pointer value reads a defined entry
    logic [Width-1:0] mem_q[2**PtrWidth];
    logic [PtrWidth-1:0] wr_ptr_q, rd_ptr_q;

    function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
      if (32'(ptr) == Depth - 1) begin
        return '0;
      end
      return ptr + 1'b1;
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push_i) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop_i) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end

    assign data_o = mem_q[rd_ptr_q];
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (32'(count_q) == Depth);
  assign count_o = count_q;

  `MK_ASSERT(NoOverflow, push_i |-> !full_o || pop_i, clk_i, rst_ni)
  `MK_ASSERT(NoUnderflow, pop_i |-> !empty_o, clk_i, rst_ni)
  // A depth of 2^k - 1 fills the count's range, so there is nothing to check
  if (Depth + 1 < (1 << CountWidth)) begin : g_count_check
    `MK_ASSERT(CountInRange, 32'(count_q) <= Depth, clk_i, rst_ni)
  end
  `MK_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

endmodule
