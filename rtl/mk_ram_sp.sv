// Single-port RAM wrapper with a registered read port

`include "mk_assert.svh"

module mk_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef MK_RAM_MACROS
  // Layout: the PDK's one-port macros
  mk_ram_sp_macro #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

`ifndef SYNTHESIS
  // Only flip reaches the macros; tests that peek or poke run on the behavioural model
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [Width-1:0] peek(input int unsigned addr);
    $fatal(1, "no backdoor on the RAM macros");
    return '0;
  endfunction

  function automatic void poke(input int unsigned addr, input logic [Width-1:0] value);
    $fatal(1, "no backdoor on the RAM macros");
  endfunction

  function automatic void flip(input int unsigned addr, input int unsigned bit_idx);
    u_macro.flip(addr, bit_idx);
  endfunction
  // verilator lint_on UNUSEDSIGNAL
`endif
`else
  // Behavioural model. The layout flow maps this array to the PDK's macros,
  // which are one-port with no write mask, so the model has none either.
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

`ifndef SYNTHESIS
  // Testbench backdoor, with plain integer arguments for the testbench's convenience
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [Width-1:0] peek(input int unsigned addr);
    return mem_q[addr];
  endfunction

  function automatic void poke(input int unsigned addr, input logic [Width-1:0] value);
    mem_q[addr] = value;
  endfunction

  function automatic void flip(input int unsigned addr, input int unsigned bit_idx);
    mem_q[addr][bit_idx] = ~mem_q[addr][bit_idx];
  endfunction
  // verilator lint_on UNUSEDSIGNAL
`endif
`endif

  `MK_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)
  `MK_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)

endmodule
