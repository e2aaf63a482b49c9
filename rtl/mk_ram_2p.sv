// Two-port RAM wrapper, one write port and one registered read port

`include "mk_assert.svh"

module mk_ram_2p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef MK_RAM_MACROS
  // Layout: the PDK's 1R1W register-file macros
  mk_ram_2p_macro #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );
`else
  // Behavioural model of a 1R1W register-file macro
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end
`endif

  // The macro's read of the word being written is undefined
  `MK_ASSERT(NoReadDuringWrite, we_i && re_i |-> waddr_i != raddr_i, clk_i, 1'b1)
  `MK_ASSERT(WriteInRange, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `MK_ASSERT(ReadInRange, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
