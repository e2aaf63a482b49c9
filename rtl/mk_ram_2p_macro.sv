// Two-port RAM built from ASAP7 fakeregfile macros, in columns and banks

`include "mk_assert.svh"

module mk_ram_2p_macro #(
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

  // Macro shape: 32 words if that holds the array, else banks of 64. The
  // 128 x 64 macro is not used because its edge pins sit too close to its
  // supply stripes for the router to reach them without spacing violations.
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : 64;
  localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned FullAddrWidth = MacroAddrWidth + BankWidth;

  logic [ FullAddrWidth-1:0] waddr_full;
  logic [ FullAddrWidth-1:0] raddr_full;
  logic [ BankWidth-1:0] write_bank;
  logic [ BankWidth-1:0] read_bank;
  logic [   PaddedWidth-1:0] wdata_padded;
  logic [   PaddedWidth-1:0] rdata_padded[Banks];

  assign waddr_full   = FullAddrWidth'(waddr_i);
  assign raddr_full   = FullAddrWidth'(raddr_i);
  assign write_bank   = (Banks > 1) ? waddr_full[FullAddrWidth-1-:BankWidth] : '0;
  assign read_bank    = (Banks > 1) ? raddr_full[FullAddrWidth-1-:BankWidth] : '0;
  assign wdata_padded = PaddedWidth'(wdata_i);

  // Bank of the word on the read port. It only steers read data, so it has
  // no reset, as the port it belongs to has none.
  logic [BankWidth-1:0] rdata_bank_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_bank_q <= read_bank;
    end
  end

  assign rdata_o = rdata_padded[rdata_bank_q][Width-1:0];

  // Banks and columns
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic bank_we;
    logic bank_re;

    assign bank_we = we_i && (write_bank == BankWidth'(b));
    assign bank_re = re_i && (read_bank == BankWidth'(b));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MacroDepth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (bank_we),
            .waddr_in (waddr_full[MacroAddrWidth-1:0]),
            .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (bank_re),
            .raddr_in (raddr_full[MacroAddrWidth-1:0]),
            .rdata_out(rdata_padded[b][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (bank_we),
            .waddr_in (waddr_full[MacroAddrWidth-1:0]),
            .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (bank_re),
            .raddr_in (raddr_full[MacroAddrWidth-1:0]),
            .rdata_out(rdata_padded[b][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

endmodule
