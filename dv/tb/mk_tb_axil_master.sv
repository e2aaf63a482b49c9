// AXI4-Lite manager with random valid and ready delays

`include "mk_assert.svh"

module mk_tb_axil_master
  import mk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic [AxilAddrWidth-1:0] awaddr_o,
    output logic [              2:0] awprot_o,
    output logic                     awvalid_o,
    input  logic                     awready_i,

    output logic [AxilDataWidth-1:0] wdata_o,
    output logic [              3:0] wstrb_o,
    output logic                     wvalid_o,
    input  logic                     wready_i,

    input  logic [1:0] bresp_i,
    input  logic       bvalid_i,
    output logic       bready_o,

    output logic [AxilAddrWidth-1:0] araddr_o,
    output logic [              2:0] arprot_o,
    output logic                     arvalid_o,
    input  logic                     arready_i,

    input  logic [AxilDataWidth-1:0] rdata_i,
    input  logic [              1:0] rresp_i,
    input  logic                     rvalid_i,
    output logic                     rready_o
);

  int unsigned max_delay = 3;
  int errors = 0;

  logic awvalid_q = 1'b0;
  logic wvalid_q = 1'b0;
  logic arvalid_q = 1'b0;
  logic bready_q = 1'b0;
  logic rready_q = 1'b0;

  // Valids and readies drop with the reset of the interconnect
  assign awvalid_o = awvalid_q && rst_ni;
  assign wvalid_o  = wvalid_q && rst_ni;
  assign arvalid_o = arvalid_q && rst_ni;
  assign bready_o  = bready_q && rst_ni;
  assign rready_o  = rready_q && rst_ni;
  assign awprot_o  = 3'b000;
  assign arprot_o  = 3'b000;

  function automatic void fail(input string message);
    $display("ERROR: axi-lite: %s (time %0t)", message, $time);
    errors++;
  endfunction

  function automatic int unsigned delay();
    return max_delay == 0 ? 0 : $urandom % (max_delay + 1);
  endfunction

  task automatic write32(input logic [AxilAddrWidth-1:0] addr, input logic [31:0] data,
                         output logic [1:0] resp);
    fork
      begin
        repeat (delay()) @(posedge clk_i);
        awaddr_o  <= addr;
        awvalid_q <= 1'b1;
        do @(posedge clk_i); while (!awready_i);
        awvalid_q <= 1'b0;
      end
      begin
        repeat (delay()) @(posedge clk_i);
        wdata_o  <= data;
        wstrb_o  <= 4'hF;
        wvalid_q <= 1'b1;
        do @(posedge clk_i); while (!wready_i);
        wvalid_q <= 1'b0;
      end
      begin
        repeat (delay()) @(posedge clk_i);
        bready_q <= 1'b1;
        do @(posedge clk_i); while (!(bvalid_i && bready_q));
        resp = bresp_i;
        bready_q <= 1'b0;
      end
    join
  endtask

  task automatic read32(input logic [AxilAddrWidth-1:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
    fork
      begin
        repeat (delay()) @(posedge clk_i);
        araddr_o  <= addr;
        arvalid_q <= 1'b1;
        do @(posedge clk_i); while (!arready_i);
        arvalid_q <= 1'b0;
      end
      begin
        repeat (delay()) @(posedge clk_i);
        rready_q <= 1'b1;
        do @(posedge clk_i); while (!(rvalid_i && rready_q));
        data = rdata_i;
        resp = rresp_i;
        rready_q <= 1'b0;
      end
    join
  endtask

  // Subordinate side checks
  // Skips the first edge, where reset flops may not have seen their reset yet
  bit started;

  always @(posedge clk_i) begin
    started <= 1'b1;
    if (!started) begin
    end else if (!rst_ni) begin
      if ({awready_i, wready_i, arready_i, bvalid_i, rvalid_i} !== 5'b0) begin
        fail("AXI4-Lite ready or valid high during reset");
      end
    end else if ($isunknown({awready_i, wready_i, arready_i, bvalid_i, rvalid_i})) begin
      fail("AXI4-Lite ready or valid unknown");
    end
  end

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_o |=>
      bvalid_i && $stable(
      bresp_i
  ))
  else fail("B changed before ready");

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_o |=>
      rvalid_i && $stable(
      {rdata_i, rresp_i}
  ))
  else fail("R changed before ready");

  initial begin
    int unsigned seed;
    awaddr_o = '0;
    wdata_o  = '0;
    wstrb_o  = '0;
    araddr_o = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + 2));
  end

endmodule
