// Gate-level stand-in for the engine: the synthesized netlist of the layout
// build under the engine's name and parameters, for the top-level testbench

module mk_engine
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned AxiIdWidth = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // AXI4-Lite subordinate
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [AxilDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    output logic [              1:0] s_axil_bresp_o,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [AxilDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    // AXI4 manager
    output logic [   AxiIdWidth-1:0] m_axi_awid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [ AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [ AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    output logic [   AxiIdWidth-1:0] m_axi_arid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [ AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    // Interrupts
    output logic [    NumQueues-1:0] irq_o
);

  // The netlist holds one set of parameters, so any other set is refused
  initial begin
    if (NumDatapaths != 2 || CarrySupport != 1'b1 || MaxLogN != 12 || AxiAddrWidth != 48 ||
        AxiIdWidth != 4) begin
      $fatal(1, "the netlist is the layout build; parameters differ");
    end
  end

  mk_engine_gates u_gates (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .irq_o(irq_o)
  );

  // The testbench's phase counter reads the sequencer, which the flat netlist lacks
  mk_gate_probe u_seq ();

endmodule
