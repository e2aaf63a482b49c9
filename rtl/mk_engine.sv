// Makiling-NTT top level: queues, step expander, sequencer, DMA, two
// scratchpads with their address generators, the NTT datapaths with their
// feeds, the twiddle generator and carry resolution, connected by name.

`include "mk_assert.svh"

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

  // ---------------------------------------------------------------------------
  // Queues to sequencer and DMA
  logic desc_req_valid, desc_req_ready;
  logic [HostAddrWidth-1:0] desc_req_addr;
  logic desc_rsp_valid, desc_rsp_error;
  desc_t desc_rsp_data;
  logic cpl_req_valid, cpl_req_ready;
  logic [HostAddrWidth-1:0] cpl_req_addr;
  cpl_t cpl_req_data;
  logic cpl_rsp_valid, cpl_rsp_error;
  logic job_valid;
  job_t job;
  logic done_valid, done_ready;
  job_done_t done;
  logic [NumQueues-1:0] queue_abort;

  // Step expander to sequencer
  logic step_valid;
  step_job_t step;
  logic step_done_valid, step_done_ready;
  job_done_t step_done;
  logic [NumQueues-1:0] seq_abort;

  // Loads and stores
  logic [1:0] load_valid, load_ready, load_abort, load_done;
  load_cmd_t [1:0] load_cmd;
  load_plan_t [1:0] load_plan;
  status_e [1:0] load_status;
  logic [1:0][1:0] dma_ld_valid;
  logic [1:0] dma_ld_ready;
  loc_t [1:0][1:0] dma_ld_index;
  word_t [1:0][1:0] dma_ld_data;
  logic store_valid, store_ready, store_abort, store_done;
  store_cmd_t store_cmd;
  chunk_plan_t store_runs;
  status_e store_status;
  logic pts_issue, pts_valid, pts_ready;
  logic res_valid, res_ready, res_last;
  logic [  AxiDataWidth-1:0] res_data;
  logic [BeatBytesWidth-1:0] res_bytes;

  // Carry resolution
  logic crr_start, crr_chain, crr_more, crr_abort, crr_done, crr_overflow;
  digit_bits_t crr_digit_bits;
  log_n_t crr_log_n;
  logic [ResultLenWidth-1:0] crr_out_bytes;
  logic crr_in_issue, crr_in_valid, crr_in_ready;

  // Address generators
  logic [1:0] pass_valid, pass_ready, pass_abort, pass_done;
  pass_cmd_t [1:0] pass_cmd;
  logic [1:0] rd_valid;
  spm_loc_t [1:0] rd_loc;
  bu_mode_t [1:0] bu_mode;
  mm_sel_e [1:0] mm_sel;
  swr_mode_t [1:0] swr_mode;
  logic [1:0] swr_in_valid;
  word_tag_t [1:0] swr_in_tag;
  logic [1:0][1:0] ld_wr_valid;
  spm_addr_t [1:0][1:0] ld_wr_addr;
  word_t [1:0][1:0] ld_wr_data;
  logic [1:0] tl_valid;
  word_t [1:0] tl_data;
  logic [1:0] st_valid, st_ready;
  spm_loc_t [1:0] st_loc;
  // Store source copies, one for the strobes and one per four lanes of data
  localparam int unsigned StoreDataGroups = 4;
  localparam int unsigned StSpmCopies = StoreDataGroups + 1;
  logic [StSpmCopies-1:0] st_spm;
  logic st_src_issue, st_src_valid;
  word_t st_data;

  logic [1:0] wr_done;
  logic [1:0] wb_room;

  // Twiddles
  logic [1:0] tw_req_valid, tw_req_ready, tw_claim, tw_pop;
  tw_req_t [1:0] tw_req;
  logic twg_req_valid, twg_req_ready, twg_claim, twg_pop;
  tw_req_t twg_req;
  logic tw_avail, tw_flush;
  word_t tw_factor;
  logic tw_ld_req_valid[2], tw_ld_req_ready[2], tw_ld_avail[2], tw_ld_claim[2], tw_ld_pop[2];
  logic tw_ld_flush[2];
  tw_req_t tw_ld_req[2];
  word_t tw_ld_factor[2];

  // Scratchpads
  logic [1:0] spm_rd_valid;
  word_t [1:0] spm_rd_data;
  logic [1:0] spm_st_valid;
  word_t [1:0] spm_st_data;
  logic [1:0][EccWordCountWidth-1:0] ecc_corrected;
  logic [1:0] ecc_fatal;
  logic [1:0] spm_wr_valid;
  spm_loc_t [1:0] spm_wr_loc;
  word_t [1:0] spm_wr_data;

  // Datapaths
  dp_route_e [DpRouteCopies-1:0] dp_route;
  logic [1:0] dp_rd_valid, dp_ld_valid;
  word_t [1:0] dp_rd_data, dp_ld_data, dp_side;
  bu_mode_t [1:0] dp_bu_mode;
  mm_sel_e [1:0][Lanes-1:0] dp_mm_sel;
  swr_mode_t [1:0] dp_swr_mode;
  logic [1:0] dp_swr_valid, dp_swr_rd_valid, dp_swr_rd_bank, dp_flush;
  word_tag_t [1:0] dp_swr_tag;
  logic [1:0] bu_valid;
  word_t [1:0] bu_y, bu_side;
  logic [1:0][Lanes-1:0] mm_valid, mm_in_valid;
  word_t [1:0] mm_product, mm_in_a, mm_factor, mm_partner, mm_delayed;
  logic [1:0] swr_wr_valid;
  logic [1:0] swr_room;
  // Kept visible for debug, the address generators count writes instead
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] swr_empty;
  // verilator lint_on UNUSEDSIGNAL
  spm_loc_t [1:0] swr_wr_loc;
  word_t [1:0] swr_wr_data;

  // Datapath 1's switcher as the route sees it
  logic swr1_room, swr1_wr_valid;
  spm_loc_t swr1_wr_loc;
  word_t swr1_wr_data;

  // ---------------------------------------------------------------------------
  mk_jobq #(
      .NumDatapaths(NumDatapaths),
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_jobq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_ready_i(desc_req_ready),
      .desc_req_addr_o (desc_req_addr),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_data_i (desc_rsp_data),
      .desc_rsp_error_i(desc_rsp_error),
      .cpl_req_valid_o (cpl_req_valid),
      .cpl_req_ready_i (cpl_req_ready),
      .cpl_req_addr_o  (cpl_req_addr),
      .cpl_req_data_o  (cpl_req_data),
      .cpl_rsp_valid_i (cpl_rsp_valid),
      .cpl_rsp_error_i (cpl_rsp_error),
      .job_valid_o     (job_valid),
      .job_o           (job),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .abort_o         (queue_abort),
      .ecc_corrected_i (ecc_corrected),
      .irq_o           (irq_o)
  );

  mk_fstep #(
      .NumDatapaths(NumDatapaths),
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_fstep (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .abort_i          (queue_abort),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_done_valid_i(step_done_valid),
      .step_done_ready_o(step_done_ready),
      .step_done_i      (step_done),
      .seq_abort_o      (seq_abort)
  );

  mk_seq #(
      .NumDatapaths(NumDatapaths),
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth),
      .StSpmCopies (StSpmCopies)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (step_valid),
      .job_i           (step),
      .done_valid_o    (step_done_valid),
      .done_ready_i    (step_done_ready),
      .done_o          (step_done),
      .abort_i         (seq_abort),
      .load_valid_o    (load_valid),
      .load_ready_i    (load_ready),
      .load_cmd_o      (load_cmd),
      .load_plan_o     (load_plan),
      .load_abort_o    (load_abort),
      .load_done_i     (load_done),
      .load_status_i   (load_status),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_cmd_o      (pass_cmd),
      .pass_abort_o    (pass_abort),
      .pass_done_i     (pass_done),
      .store_valid_o   (store_valid),
      .store_ready_i   (store_ready),
      .store_cmd_o     (store_cmd),
      .store_runs_o    (store_runs),
      .store_abort_o   (store_abort),
      .store_done_i    (store_done),
      .store_status_i  (store_status),
      .crr_start_o     (crr_start),
      .crr_chain_o     (crr_chain),
      .crr_more_o      (crr_more),
      .crr_digit_bits_o(crr_digit_bits),
      .crr_log_n_o     (crr_log_n),
      .crr_out_bytes_o (crr_out_bytes),
      .crr_abort_o     (crr_abort),
      .crr_done_i      (crr_done),
      .crr_overflow_i  (crr_overflow),
      .spm_st_issue_i  (st_src_issue),
      .spm_st_valid_i  (st_src_valid),
      .crr_in_ready_i  (crr_in_ready),
      .dma_pts_ready_i (pts_ready),
      .crr_in_issue_o  (crr_in_issue),
      .crr_in_valid_o  (crr_in_valid),
      .dma_pts_issue_o (pts_issue),
      .dma_pts_valid_o (pts_valid),
      .st_ready_o      (st_ready),
      .st_spm_o        (st_spm),
      .ecc_fatal_i     (ecc_fatal),
      .ecc_corrected_i (ecc_corrected),
      .tw_flush_o      (tw_flush),
      .dp_route_o      (dp_route)
  );

  mk_dma #(
      .AxiAddrWidth(AxiAddrWidth),
      .AxiIdWidth  (AxiIdWidth),
      .MaxLogN     (MaxLogN)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .desc_req_valid_i(desc_req_valid),
      .desc_req_ready_o(desc_req_ready),
      .desc_req_addr_i (desc_req_addr),
      .desc_rsp_valid_o(desc_rsp_valid),
      .desc_rsp_data_o (desc_rsp_data),
      .desc_rsp_error_o(desc_rsp_error),
      .cpl_req_valid_i (cpl_req_valid),
      .cpl_req_ready_o (cpl_req_ready),
      .cpl_req_addr_i  (cpl_req_addr),
      .cpl_req_data_i  (cpl_req_data),
      .cpl_rsp_valid_o (cpl_rsp_valid),
      .cpl_rsp_error_o (cpl_rsp_error),
      .load_valid_i    (load_valid),
      .load_ready_o    (load_ready),
      .load_cmd_i      (load_cmd),
      .load_plan_i     (load_plan),
      .load_abort_i    (load_abort),
      .load_done_o     (load_done),
      .load_status_o   (load_status),
      .ld_valid_o      (dma_ld_valid),
      .ld_ready_i      (dma_ld_ready),
      .ld_index_o      (dma_ld_index),
      .ld_data_o       (dma_ld_data),
      .store_valid_i   (store_valid),
      .store_ready_o   (store_ready),
      .store_cmd_i     (store_cmd),
      .store_runs_i    (store_runs),
      .store_abort_i   (store_abort),
      .store_done_o    (store_done),
      .store_status_o  (store_status),
      .pts_issue_i     (pts_issue),
      .pts_valid_i     (pts_valid),
      .pts_data_i      (st_data),
      .pts_ready_o     (pts_ready),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_data_i      (res_data),
      .res_bytes_i     (res_bytes),
      .res_last_i      (res_last)
  );

  // ---------------------------------------------------------------------------
  // Scratchpads and address generators, one pair per operand
  for (genvar s = 0; s < 2; s++) begin : g_spm
    mk_agu #(
        .MaxLogN     (MaxLogN),
        .Index       (s),
        .NumDatapaths(NumDatapaths)
    ) u_agu (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cmd_valid_i      (pass_valid[s]),
        .cmd_ready_o      (pass_ready[s]),
        .cmd_i            (pass_cmd[s]),
        .done_o           (pass_done[s]),
        .abort_i          (pass_abort[s]),
        .rd_valid_o       (rd_valid[s]),
        .rd_loc_o         (rd_loc[s]),
        .bu_mode_o        (bu_mode[s]),
        .mm_sel_o         (mm_sel[s]),
        .swr_mode_o       (swr_mode[s]),
        .swr_valid_o      (swr_in_valid[s]),
        .swr_tag_o        (swr_in_tag[s]),
        .wr_done_i        (wr_done[s]),
        .wb_room_i        (wb_room[s]),
        .tw_req_valid_o   (tw_req_valid[s]),
        .tw_req_ready_i   (tw_req_ready[s]),
        .tw_req_o         (tw_req[s]),
        .tw_avail_i       (tw_avail),
        .tw_claim_o       (tw_claim[s]),
        .tw_pop_o         (tw_pop[s]),
        .ld_valid_i       (dma_ld_valid[s]),
        .ld_ready_o       (dma_ld_ready[s]),
        .ld_index_i       (dma_ld_index[s]),
        .ld_data_i        (dma_ld_data[s]),
        .ld_wr_valid_o    (ld_wr_valid[s]),
        .ld_wr_addr_o     (ld_wr_addr[s]),
        .ld_wr_data_o     (ld_wr_data[s]),
        .tl_valid_o       (tl_valid[s]),
        .tl_data_o        (tl_data[s]),
        .tw_ld_req_valid_o(tw_ld_req_valid[s]),
        .tw_ld_req_ready_i(tw_ld_req_ready[s]),
        .tw_ld_req_o      (tw_ld_req[s]),
        .tw_ld_avail_i    (tw_ld_avail[s]),
        .tw_ld_claim_o    (tw_ld_claim[s]),
        .tw_ld_pop_o      (tw_ld_pop[s]),
        .st_ready_i       (st_ready[s]),
        .st_valid_o       (st_valid[s]),
        .st_loc_o         (st_loc[s])
    );

    mk_spm #(
        .MaxLogN(MaxLogN)
    ) u_spm (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rd_valid_i     (rd_valid[s]),
        .rd_loc_i       (rd_loc[s]),
        .rd_valid_o     (spm_rd_valid[s]),
        .rd_data_o      (spm_rd_data[s]),
        .wr_valid_i     (spm_wr_valid[s]),
        .wr_loc_i       (spm_wr_loc[s]),
        .wr_data_i      (spm_wr_data[s]),
        .ld_valid_i     (ld_wr_valid[s]),
        .ld_addr_i      (ld_wr_addr[s]),
        .ld_data_i      (ld_wr_data[s]),
        .st_valid_i     (st_valid[s]),
        .st_loc_i       (st_loc[s]),
        .st_valid_o     (spm_st_valid[s]),
        .st_data_o      (spm_st_data[s]),
        .ecc_corrected_o(ecc_corrected[s]),
        .ecc_fatal_o    (ecc_fatal[s])
    );
  end

  // Store reads of the scratchpad the sequencer names
  mk_store_select #(
      .DataGroups(StoreDataGroups)
  ) u_store_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .st_spm_i      (st_spm),
      .st_valid_i    (st_valid),
      .spm_st_valid_i(spm_st_valid),
      .spm_st_data_i (spm_st_data),
      .st_issue_o    (st_src_issue),
      .st_valid_o    (st_src_valid),
      .st_data_o     (st_data)
  );

  // ---------------------------------------------------------------------------
  // Datapaths
  for (genvar d = 0; d < 2; d++) begin : g_dp
    if (d < NumDatapaths) begin : g_on
      mk_bu u_bu (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .rd_valid_i(dp_rd_valid[d]),
          .rd_data_i (dp_rd_data[d]),
          .ld_valid_i(dp_ld_valid[d]),
          .ld_data_i (dp_ld_data[d]),
          .mode_i    (dp_bu_mode[d]),
          .side_i    (dp_side[d]),
          .valid_o   (bu_valid[d]),
          .y_o       (bu_y[d]),
          .side_o    (bu_side[d])
      );

      for (genvar l = 0; l < Lanes; l++) begin : g_lane
        mk_mulmod u_mulmod (
            .clk_i    (clk_i),
            .rst_ni   (rst_ni),
            .valid_i  (mm_in_valid[d][l]),
            .sel_i    (dp_mm_sel[d][l]),
            .a_i      (mm_in_a[d][l]),
            .factor_i (mm_factor[d][l]),
            .partner_i(mm_partner[d][l]),
            .delayed_i(mm_delayed[d][l]),
            .valid_o  (mm_valid[d][l]),
            .p_o      (mm_product[d][l])
        );
      end

      mk_swr u_swr (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .mode_i    (dp_swr_mode[d]),
          .in_valid_i(dp_swr_valid[d]),
          .in_data_i (mm_product[d]),
          .in_tag_i  (dp_swr_tag[d]),
          .rd_valid_i(dp_swr_rd_valid[d]),
          .rd_bank_i (dp_swr_rd_bank[d]),
          .wr_valid_o(swr_wr_valid[d]),
          .wr_loc_o  (swr_wr_loc[d]),
          .wr_data_o (swr_wr_data[d]),
          .empty_o   (swr_empty[d]),
          .room_o    (swr_room[d]),
          .flush_i   (dp_flush[d])
      );
    end else begin : g_off
      // The second scratchpad stays; its datapath is left out
      assign bu_valid[d] = 1'b0;
      assign bu_y[d] = '0;
      assign bu_side[d] = '0;
      assign mm_valid[d] = '0;
      assign mm_product[d] = '0;
      assign swr_wr_valid[d] = 1'b0;
      assign swr_wr_loc[d] = '0;
      assign swr_wr_data[d] = '0;
      assign swr_empty[d] = 1'b1;
      assign swr_room[d] = 1'b1;
    end
  end

  // Datapath 0's inputs, multiplier operands, scratchpad writes and stage
  // twiddles. Datapath 0 multiplies by datapath 1's butterfly output in the
  // fused stage.
  mk_dp_route #(
      .NumDatapaths(NumDatapaths)
  ) u_route (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .route_i        (dp_route[RouteCopies-1:0]),
      .rd_valid_i     (rd_valid),
      .rd_loc_i       (rd_loc),
      .bu_mode_i      (bu_mode),
      .mm_sel_i       (mm_sel),
      .swr_mode_i     (swr_mode),
      .swr_valid_i    (swr_in_valid),
      .swr_tag_i      (swr_in_tag),
      .wr_done_o      (wr_done),
      .wb_room_o      (wb_room),
      .tl_valid_i     (tl_valid),
      .tl_data_i      (tl_data),
      .abort_i        (pass_abort),
      .tw_req_valid_i (tw_req_valid),
      .tw_req_ready_o (tw_req_ready),
      .tw_req_i       (tw_req),
      .tw_claim_i     (tw_claim),
      .tw_pop_i       (tw_pop),
      .tw_req_valid_o (twg_req_valid),
      .tw_req_ready_i (twg_req_ready),
      .tw_req_o       (twg_req),
      .tw_claim_o     (twg_claim),
      .tw_pop_o       (twg_pop),
      .tw_factor_i    (tw_factor),
      .tw_ld_pop_i    ({tw_ld_pop[1], tw_ld_pop[0]}),
      .tw_ld_factor_i ({tw_ld_factor[1], tw_ld_factor[0]}),
      .spm_rd_valid_i (spm_rd_valid),
      .spm_rd_data_i  (spm_rd_data),
      .spm_wr_valid_o (spm_wr_valid),
      .spm_wr_loc_o   (spm_wr_loc),
      .spm_wr_data_o  (spm_wr_data),
      .bu_rd_valid_o  (dp_rd_valid[0]),
      .bu_rd_data_o   (dp_rd_data[0]),
      .bu_ld_valid_o  (dp_ld_valid[0]),
      .bu_ld_data_o   (dp_ld_data[0]),
      .bu_mode_o      (dp_bu_mode[0]),
      .bu_side_o      (dp_side[0]),
      .bu_valid_i     (bu_valid[0]),
      .bu_y_i         (bu_y[0]),
      .bu_side_i      (bu_side[0]),
      .partner_valid_i(bu_valid[1]),
      .partner_i      (bu_y[1]),
      .mm_valid_o     (mm_in_valid[0]),
      .mm_a_o         (mm_in_a[0]),
      .mm_sel_o       (dp_mm_sel[0]),
      .mm_factor_o    (mm_factor[0]),
      .mm_partner_o   (mm_partner[0]),
      .mm_delayed_o   (mm_delayed[0]),
      .swr_mode_o     (dp_swr_mode[0]),
      .swr_valid_o    (dp_swr_valid[0]),
      .swr_tag_o      (dp_swr_tag[0]),
      .swr_rd_valid_o (dp_swr_rd_valid[0]),
      .swr_rd_bank_o  (dp_swr_rd_bank[0]),
      .swr_flush_o    (dp_flush[0]),
      .swr_room_i     (swr_room[0]),
      .swr_wr_valid_i (swr_wr_valid[0]),
      .swr_wr_loc_i   (swr_wr_loc[0]),
      .swr_wr_data_i  (swr_wr_data[0]),
      .swr1_room_i    (swr1_room),
      .swr1_wr_valid_i(swr1_wr_valid),
      .swr1_wr_loc_i  (swr1_wr_loc),
      .swr1_wr_data_i (swr1_wr_data)
  );

  if (NumDatapaths == 1) begin : g_dp1_off
    assign dp_rd_valid[1] = 1'b0;
    assign dp_rd_data[1] = '0;
    assign dp_ld_valid[1] = 1'b0;
    assign dp_ld_data[1] = '0;
    assign dp_bu_mode[1] = '{op: BuBypass, radix: Radix16};
    assign dp_side[1] = '0;
    assign mm_in_valid[1] = '0;
    assign mm_in_a[1] = '0;
    assign mm_factor[1] = '0;
    assign mm_partner[1] = '0;
    assign mm_delayed[1] = '0;
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign dp_mm_sel[1][l] = MmOne;
    end
    assign dp_swr_mode[1] = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
    assign dp_swr_valid[1] = 1'b0;
    assign dp_swr_tag[1] = '0;
    assign dp_swr_rd_valid[1] = 1'b0;
    assign dp_swr_rd_bank[1] = 1'b0;
    assign dp_flush[1] = 1'b0;

    // No second switcher for the route
    assign swr1_room = 1'b1;
    assign swr1_wr_valid = 1'b0;
    assign swr1_wr_loc = '0;
    assign swr1_wr_data = '0;
  end else begin : g_dp1_on
    logic unused_side;

    mk_dp1_route u_dp1_route (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .route_i       (dp_route[RouteCopies]),
        .rd_valid_i    (rd_valid[1]),
        .tl_valid_i    (tl_valid[1]),
        .mm_sel_i      (mm_sel[1]),
        .swr_mode_i    (swr_mode[1]),
        .swr_valid_i   (swr_in_valid[1]),
        .swr_tag_i     (swr_in_tag[1]),
        .abort_i       (pass_abort[1]),
        .tw_factor_i   (tw_factor),
        .tw_ld_pop_i   (tw_ld_pop[1]),
        .tw_ld_factor_i(tw_ld_factor[1]),
        .spm_rd_valid_i(spm_rd_valid[1]),
        .bu_rd_valid_o (dp_rd_valid[1]),
        .bu_ld_valid_o (dp_ld_valid[1]),
        .bu_valid_i    (bu_valid[1]),
        .bu_y_i        (bu_y[1]),
        .mm_valid_o    (mm_in_valid[1]),
        .mm_a_o        (mm_in_a[1]),
        .mm_sel_o      (dp_mm_sel[1]),
        .mm_factor_o   (mm_factor[1]),
        .swr_mode_o    (dp_swr_mode[1]),
        .swr_valid_o   (dp_swr_valid[1]),
        .swr_tag_o     (dp_swr_tag[1]),
        .swr_rd_valid_o(dp_swr_rd_valid[1]),
        .swr_flush_o   (dp_flush[1])
    );

    assign dp_rd_data[1] = spm_rd_data[1];
    assign dp_ld_data[1] = tl_data[1];
    assign dp_bu_mode[1] = bu_mode[1];
    assign dp_swr_rd_bank[1] = rd_loc[1].bank;

    // Datapath 1 has no side path and no partner
    assign dp_side[1] = '0;
    assign mm_partner[1] = '0;
    assign mm_delayed[1] = '0;
    assign unused_side = ^bu_side[1];

    assign swr1_room = swr_room[1];
    assign swr1_wr_valid = swr_wr_valid[1];
    assign swr1_wr_loc = swr_wr_loc[1];
    assign swr1_wr_data = swr_wr_data[1];

    `MK_ASSERT(OnlyLeaderRequestsTwiddles,
               tw_req_valid[1] || tw_claim[1] || tw_pop[1] |-> dp_route[RouteCopies] == RouteSpm1,
               clk_i, rst_ni)
    `MK_ASSERT(SpmOneFromRoute, dp_route[RouteCopies] == RouteSpm1 |-> !swr_wr_valid[1], clk_i,
               rst_ni)
    `MK_ASSERT(DatapathOneEmptyOnSpm1, dp_route[RouteCopies] == RouteSpm1 |-> !mm_valid[1][0],
               clk_i, rst_ni)

`ifdef MK_ASSERT_ON
    // Datapath 1 takes the leader's stage factors or its own load twist
    logic factor_pop_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        factor_pop_q <= 1'b0;
      end else begin
        factor_pop_q <= (twg_pop && dp_route[RouteCopies] != RouteSpm1) || tw_ld_pop[1];
      end
    end

    `MK_ASSERT(WordWithItsFactor, mm_in_valid[1][0] && dp_mm_sel[1][0] == MmFactor |-> factor_pop_q,
               clk_i, rst_ni)
`endif
  end

  // ---------------------------------------------------------------------------
  mk_twg u_twg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (twg_req_valid),
      .req_ready_o   (twg_req_ready),
      .req_i         (twg_req),
      .avail_o       (tw_avail),
      .claim_i       (twg_claim),
      .pop_i         (twg_pop),
      .factor_o      (tw_factor),
      .flush_i       (tw_flush),
      .ld_req_valid_i(tw_ld_req_valid),
      .ld_req_ready_o(tw_ld_req_ready),
      .ld_req_i      (tw_ld_req),
      .ld_avail_o    (tw_ld_avail),
      .ld_claim_i    (tw_ld_claim),
      .ld_pop_i      (tw_ld_pop),
      .ld_factor_o   (tw_ld_factor),
      .ld_flush_i    (tw_ld_flush)
  );

  assign tw_ld_flush[0] = load_abort[0];
  assign tw_ld_flush[1] = load_abort[1];

  // ---------------------------------------------------------------------------
  if (CarrySupport) begin : g_crr
    mk_crr u_crr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (crr_start),
        .abort_i     (crr_abort),
        .digit_bits_i(crr_digit_bits),
        .log_n_i     (crr_log_n),
        .out_bytes_i (crr_out_bytes),
        .chain_i     (crr_chain),
        .more_i      (crr_more),
        .in_issue_i  (crr_in_issue),
        .in_valid_i  (crr_in_valid),
        .in_data_i   (st_data),
        .in_ready_o  (crr_in_ready),
        .out_valid_o (res_valid),
        .out_ready_i (res_ready),
        .out_data_o  (res_data),
        .out_bytes_o (res_bytes),
        .out_last_o  (res_last),
        .done_o      (crr_done),
        .overflow_o  (crr_overflow)
    );
  end else begin : g_no_crr
    assign crr_in_ready = 1'b0;
    assign res_valid = 1'b0;
    assign res_data = '0;
    assign res_bytes = '0;
    assign res_last = 1'b0;
    assign crr_done = 1'b0;
    assign crr_overflow = 1'b0;
  end

  `MK_ASSERT_INIT(DatapathCount, NumDatapaths == 1 || NumDatapaths == 2)
  `MK_ASSERT_INIT(MaxLogNRange, MaxLogN >= 12 && MaxLogN <= MaxLogNLimit)

  // The lane multipliers and the address generator's tag delay line must agree
  for (genvar d = 0; d < NumDatapaths; d++) begin : g_check
    `MK_ASSERT(TagAlignedWithProducts, dp_swr_valid[d] |-> mm_valid[d][0], clk_i, rst_ni)
    `MK_ASSERT(ProductsAllLanes, (mm_valid[d] == '0) || (mm_valid[d] == '1), clk_i, rst_ni)
  end

  // The fused multiply's partner word must be the one datapath 1 takes in the same cycle
  if (NumDatapaths == 2) begin : g_check_partner
    `MK_ASSERT(PartnerAlignedWithWord,
               mm_in_valid[0][0] && dp_mm_sel[0][0] == MmPartner |->
                   mm_in_valid[1][0] && mm_partner[0] == mm_in_a[1],
               clk_i, rst_ni)
  end

endmodule
