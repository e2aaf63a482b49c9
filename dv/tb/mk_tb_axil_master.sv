// AXI4-Lite manager with random valid and ready delays

`include "mk_assert.svh"

// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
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
  logic [3:0] write_strobe = 4'hF;
  int errors = 0;

  logic awvalid_q = 1'b0;
  logic wvalid_q = 1'b0;
  logic arvalid_q = 1'b0;
  logic bready_q = 1'b0;
  logic rready_q = 1'b0;

  // Valids and readies drop with the reset of the interconnect, unless a test
  // holds the valids through the reset on purpose
  bit hold_in_reset = 1'b0;
  assign awvalid_o = awvalid_q && (rst_ni || hold_in_reset);
  assign wvalid_o  = wvalid_q && (rst_ni || hold_in_reset);
  assign arvalid_o = arvalid_q && (rst_ni || hold_in_reset);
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

  // Each access runs all of its channels from one process. Delays are drawn
  // up front, outputs change only at the falling edge with blocking
  // assignments and handshakes are sampled at the rising edge. Nonblocking
  // assignments from fork branches were lost under Verilator when one access
  // ended and the next began in the same time step, which left rready low.
  task automatic write32(input logic [AxilAddrWidth-1:0] addr, input logic [31:0] data,
                         output logic [1:0] resp);
    int unsigned aw_wait, w_wait, b_wait;
    bit aw_done, w_done, b_done;
    aw_wait = delay();
    w_wait  = delay();
    b_wait  = delay();
    aw_done = 1'b0;
    w_done  = 1'b0;
    b_done  = 1'b0;
    resp    = AxiRespOkay;
    @(negedge clk_i);
    awaddr_o = addr;
    wdata_o  = data;
    wstrb_o  = write_strobe;
    while (!b_done) begin
      awvalid_q = !aw_done && aw_wait == 0;
      wvalid_q  = !w_done && w_wait == 0;
      bready_q  = b_wait == 0;
      @(posedge clk_i);
      if (awvalid_q && awready_i) aw_done = 1'b1;
      if (wvalid_q && wready_i) w_done = 1'b1;
      if (bready_q && bvalid_i) begin
        if (!aw_done || !w_done) fail("B before both AW and W");
        resp   = bresp_i;
        b_done = 1'b1;
      end
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      if (b_wait != 0) b_wait--;
      @(negedge clk_i);
    end
    awvalid_q = 1'b0;
    wvalid_q  = 1'b0;
    bready_q  = 1'b0;
  endtask

  task automatic read32(input logic [AxilAddrWidth-1:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
    int unsigned ar_wait, r_wait;
    bit ar_done, r_done;
    ar_wait = delay();
    r_wait  = delay();
    ar_done = 1'b0;
    r_done  = 1'b0;
    data    = '0;
    resp    = AxiRespOkay;
    @(negedge clk_i);
    araddr_o = addr;
    while (!r_done) begin
      arvalid_q = !ar_done && ar_wait == 0;
      rready_q  = r_wait == 0;
      @(posedge clk_i);
      if (arvalid_q && arready_i) ar_done = 1'b1;
      if (rready_q && rvalid_i) begin
        if (!ar_done) fail("R before AR");
        data   = rdata_i;
        resp   = rresp_i;
        r_done = 1'b1;
      end
      if (ar_wait != 0) ar_wait--;
      if (r_wait != 0) r_wait--;
      @(negedge clk_i);
    end
    arvalid_q = 1'b0;
    rready_q  = 1'b0;
  endtask

  // One access left open for a reset to cut: mode 0 presents only AW, 1 only
  // W, 2 both with BREADY low, 3 AR with RREADY low. Returns once the channels
  // are accepted and the response is valid, or after a time limit, since the
  // subordinate may wait for AW and W together. Modes 4 (AW and W) and 5 (AR)
  // return in the cycle after the handshake, before the response.
  task automatic partial(input int unsigned mode, input logic [AxilAddrWidth-1:0] addr,
                         input logic [31:0] data, output bit address_done, output bit data_done,
                         output bit response);
    int unsigned waited;
    address_done = 1'b0;
    data_done = 1'b0;
    response = 1'b0;
    waited = 0;
    @(negedge clk_i);
    awaddr_o = addr;
    araddr_o = addr;
    wdata_o  = data;
    wstrb_o  = 4'hF;
    while (waited < 16 && !response &&
           !(mode == 4 && address_done && data_done || mode == 5 && address_done)) begin
      awvalid_q = !address_done && (mode == 0 || mode == 2 || mode == 4);
      wvalid_q  = !data_done && (mode == 1 || mode == 2 || mode == 4);
      arvalid_q = !address_done && (mode == 3 || mode == 5);
      @(posedge clk_i);
      if (awvalid_q && awready_i || arvalid_q && arready_i) address_done = 1'b1;
      if (wvalid_q && wready_i) data_done = 1'b1;
      if (mode == 2 && bvalid_i || mode == 3 && rvalid_i) response = 1'b1;
      waited++;
      @(negedge clk_i);
    end
  endtask

  // A write's AW and W and a read's AR presented at once, with no handshake
  // expected
  task automatic present(input bit write, input logic [AxilAddrWidth-1:0] write_addr,
                         input logic [31:0] data, input bit read,
                         input logic [AxilAddrWidth-1:0] read_addr);
    @(negedge clk_i);
    awaddr_o  = write_addr;
    wdata_o   = data;
    wstrb_o   = 4'hF;
    araddr_o  = read_addr;
    awvalid_q = write;
    wvalid_q  = write;
    arvalid_q = read;
  endtask

  // Every valid and ready dropped, as the manager does in a reset
  function automatic void drop();
    awvalid_q = 1'b0;
    wvalid_q  = 1'b0;
    arvalid_q = 1'b0;
    bready_q  = 1'b0;
    rready_q  = 1'b0;
  endfunction

  // Subordinate side checks
  // Skips the first edge, where reset flops may not have seen their reset yet
  bit started = 1'b0;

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

  // Response counts and one access at a time
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_count = 0;
  int unsigned ar_count = 0;
  int unsigned r_count = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count = 0;
      w_count  = 0;
      b_count  = 0;
      ar_count = 0;
      r_count  = 0;
    end else begin
      bit write_open, read_open;
      write_open = aw_count != b_count || w_count != b_count;
      read_open  = ar_count != r_count;
      if (bvalid_i && (aw_count == b_count || w_count == b_count)) begin
        fail("BVALID without an accepted AW and W");
      end
      if (rvalid_i && !read_open) fail("RVALID without an accepted AR");
      if (arvalid_o && arready_i && (awvalid_o && awready_i || wvalid_o && wready_i)) begin
        fail("AR accepted in the same cycle as a write");
      end
      if (arvalid_o && arready_i) begin
        if (write_open) fail("AR accepted while a write waits for its response");
        if (read_open) fail("AR accepted while a read waits for its data");
        ar_count++;
      end
      if (awvalid_o && awready_i) begin
        if (read_open) fail("AW accepted while a read waits for its data");
        if (aw_count != b_count) fail("AW accepted while a write waits for its response");
        aw_count++;
      end
      if (wvalid_o && wready_i) begin
        if (read_open) fail("W accepted while a read waits for its data");
        if (w_count != b_count) fail("W accepted while a write waits for its response");
        w_count++;
      end
      if (bvalid_i && bready_o) begin
        if (aw_count == b_count || w_count == b_count) fail("B without its AW and W");
        b_count++;
      end
      if (rvalid_i && rready_o) begin
        if (ar_count == r_count) fail("R without its AR");
        r_count++;
      end
    end
  end

  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> !$isunknown(
      {rdata_i, rresp_i}
  ))
  else fail("R payload unknown");

  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> !$isunknown(bresp_i))
  else fail("B response unknown");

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
