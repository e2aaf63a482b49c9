// Single-port RAM built from ASAP7 fakeram7 macros side by side

`include "mk_assert.svh"

module mk_ram_sp_macro #(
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

  // Macro shape: the shallowest one that holds every word
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 128) ? 128 :
      (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth = (Depth <= 64) ? 256 : (Depth <= 128) ? 64 :
      (Depth <= 256) ? 256 : 39;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [   PaddedWidth-1:0] wdata_padded;
  logic [   PaddedWidth-1:0] rdata_padded;

  assign macro_addr   = MacroAddrWidth'(addr_i);
  assign wdata_padded = PaddedWidth'(wdata_i);
  assign rdata_o      = rdata_padded[Width-1:0];

`ifndef SYNTHESIS
  // Testbench backdoor. Generate blocks take only constant indices, so each
  // request is queued for every column, and the column that holds the bit
  // flips it (the blocks under each column below). Several flips can come in
  // one time step, so the columns walk the queue rather than read one request.
  int unsigned flip_addr[$];
  int unsigned flip_bit[$];
  event flip_request;

  function automatic void flip(input int unsigned addr, input int unsigned bit_idx);
    flip_addr.push_back(addr);
    flip_bit.push_back(bit_idx);
    ->flip_request;
  endfunction

`endif

  // Columns
  for (genvar c = 0; c < Columns; c++) begin : g_column
    if (MacroDepth == 64) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata_padded[c*MacroWidth+:MacroWidth])
      );
`ifndef SYNTHESIS
      int unsigned flips_done = 0;

      always @(flip_request) begin
        for (int unsigned i = flips_done; i < flip_bit.size(); i++) begin
          if (flip_bit[i] / MacroWidth == c) begin
            u_macro.flip(flip_addr[i], flip_bit[i] % MacroWidth);
          end
        end
        flips_done = flip_bit.size();
      end
`endif
    end else if (MacroDepth == 128) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata_padded[c*MacroWidth+:MacroWidth])
      );
`ifndef SYNTHESIS
      int unsigned flips_done = 0;

      always @(flip_request) begin
        for (int unsigned i = flips_done; i < flip_bit.size(); i++) begin
          if (flip_bit[i] / MacroWidth == c) begin
            u_macro.flip(flip_addr[i], flip_bit[i] % MacroWidth);
          end
        end
        flips_done = flip_bit.size();
      end
`endif
    end else if (MacroDepth == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata_padded[c*MacroWidth+:MacroWidth])
      );
`ifndef SYNTHESIS
      int unsigned flips_done = 0;

      always @(flip_request) begin
        for (int unsigned i = flips_done; i < flip_bit.size(); i++) begin
          if (flip_bit[i] / MacroWidth == c) begin
            u_macro.flip(flip_addr[i], flip_bit[i] % MacroWidth);
          end
        end
        flips_done = flip_bit.size();
      end
`endif
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata_padded[c*MacroWidth+:MacroWidth])
      );
`ifndef SYNTHESIS
      int unsigned flips_done = 0;

      always @(flip_request) begin
        for (int unsigned i = flips_done; i < flip_bit.size(); i++) begin
          if (flip_bit[i] / MacroWidth == c) begin
            u_macro.flip(flip_addr[i], flip_bit[i] % MacroWidth);
          end
        end
        flips_done = flip_bit.size();
      end
`endif
    end
  end

  `MK_ASSERT_INIT(DepthFits, Depth <= 2048)

endmodule
