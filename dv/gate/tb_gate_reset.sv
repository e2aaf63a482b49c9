// Reset from an unknown start: every control output of the engine must be known after reset

module tb_gate_reset
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 12
);

  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1250 clk = ~clk;

  // Idle inputs
  logic [AxilAddrWidth-1:0] axil_addr = '0;
  logic [AxilDataWidth-1:0] axil_data = '0;
  logic [ AxiDataWidth-1:0] axi_data = '0;

  // Control outputs under check
  logic axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid;
  logic [1:0] axil_bresp, axil_rresp;
  logic axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready;
  logic [NumQueues-1:0] irq;

  // Data outputs, not checked
  logic [AxilDataWidth-1:0] axil_rdata;
  logic [AxiIdWidth-1:0] axi_awid, axi_arid;
  logic [AxiAddrWidth-1:0] axi_awaddr, axi_araddr;
  logic [7:0] axi_awlen, axi_arlen;
  logic [2:0] axi_awsize, axi_arsize;
  logic [1:0] axi_awburst, axi_arburst;
  logic [AxiDataWidth-1:0] axi_wdata;
  logic [AxiStrbWidth-1:0] axi_wstrb;
  logic axi_wlast;

  mk_engine #(
      .MaxLogN(MaxLogN)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awaddr_i(axil_addr),
      .s_axil_awprot_i(3'b000),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_wdata_i(axil_data),
      .s_axil_wstrb_i(4'h0),
      .s_axil_wvalid_i(1'b0),
      .s_axil_wready_o(axil_wready),
      .s_axil_bresp_o(axil_bresp),
      .s_axil_bvalid_o(axil_bvalid),
      .s_axil_bready_i(1'b1),
      .s_axil_araddr_i(axil_addr),
      .s_axil_arprot_i(3'b000),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_rdata_o(axil_rdata),
      .s_axil_rresp_o(axil_rresp),
      .s_axil_rvalid_o(axil_rvalid),
      .s_axil_rready_i(1'b1),
      .m_axi_awid_o(axi_awid),
      .m_axi_awaddr_o(axi_awaddr),
      .m_axi_awlen_o(axi_awlen),
      .m_axi_awsize_o(axi_awsize),
      .m_axi_awburst_o(axi_awburst),
      .m_axi_awvalid_o(axi_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o(axi_wdata),
      .m_axi_wstrb_o(axi_wstrb),
      .m_axi_wlast_o(axi_wlast),
      .m_axi_wvalid_o(axi_wvalid),
      .m_axi_wready_i(1'b0),
      .m_axi_bid_i('0),
      .m_axi_bresp_i(2'b00),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(axi_bready),
      .m_axi_arid_o(axi_arid),
      .m_axi_araddr_o(axi_araddr),
      .m_axi_arlen_o(axi_arlen),
      .m_axi_arsize_o(axi_arsize),
      .m_axi_arburst_o(axi_arburst),
      .m_axi_arvalid_o(axi_arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i('0),
      .m_axi_rdata_i(axi_data),
      .m_axi_rresp_i(2'b00),
      .m_axi_rlast_i(1'b0),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(axi_rready),
      .irq_o(irq)
  );

  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(axil_awready)) names = {names, " s_axil_awready_o"};
    if ($isunknown(axil_wready)) names = {names, " s_axil_wready_o"};
    if ($isunknown(axil_bvalid)) names = {names, " s_axil_bvalid_o"};
    if ($isunknown(axil_bresp)) names = {names, " s_axil_bresp_o"};
    if ($isunknown(axil_arready)) names = {names, " s_axil_arready_o"};
    if ($isunknown(axil_rvalid)) names = {names, " s_axil_rvalid_o"};
    if ($isunknown(axil_rresp)) names = {names, " s_axil_rresp_o"};
    if ($isunknown(axi_awvalid)) names = {names, " m_axi_awvalid_o"};
    if ($isunknown(axi_wvalid)) names = {names, " m_axi_wvalid_o"};
    if ($isunknown(axi_bready)) names = {names, " m_axi_bready_o"};
    if ($isunknown(axi_arvalid)) names = {names, " m_axi_arvalid_o"};
    if ($isunknown(axi_rready)) names = {names, " m_axi_rready_o"};
    if ($isunknown(irq)) names = {names, " irq_o"};
    return names;
  endfunction

  initial begin
    automatic int unsigned failures = 0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if (unknown_outputs() != "") begin
        failures++;
        $display("cycle %0d after reset: unknown%s", cycle, unknown_outputs());
      end
    end
    // The data path has no reset, so unknown write data shows that the run began from X
    $display("gate reset: write data %s after reset", $isunknown(axi_wdata) ? "unknown" : "known");
    if (failures != 0) begin
      $error("gate reset: %0d cycles with unknown control outputs", failures);
    end else begin
      $display("gate reset: every control output known for %0d cycles after reset", CheckCycles);
    end
    $finish;
  end

endmodule
