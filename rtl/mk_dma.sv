// AXI4 manager of the engine: ring reads, completion writes, operand loads and result stores
//
// The read engine serves descriptor fetches and the operand bursts of both scratchpads, each
// load planned and issued by its own control and unpacked by its own unpacker. The write
// engine packs result bytes into beats and interleaves completion records between bursts.
// The passes of a large job use the same paths with a chunk plan beside each command.

`include "mk_assert.svh"

module mk_dma
  import mk_pkg::*;
#(
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned AxiIdWidth = 4,
    parameter int unsigned MaxLogN = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    output logic [   AxiIdWidth-1:0] m_axi_awid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_awsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_awburst_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [ AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [ AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [ AxiRespWidth-1:0] m_axi_bresp_i,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    output logic [   AxiIdWidth-1:0] m_axi_arid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_arlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_arsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_arburst_o,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [ AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [ AxiRespWidth-1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,

    // Descriptor reads
    input  logic                      desc_req_valid_i,
    output logic                      desc_req_ready_o,
    input  logic  [HostAddrWidth-1:0] desc_req_addr_i,
    output logic                      desc_rsp_valid_o,
    output desc_t                     desc_rsp_data_o,
    output logic                      desc_rsp_error_o,

    // Completion records
    input  logic                     cpl_req_valid_i,
    output logic                     cpl_req_ready_o,
    input  logic [HostAddrWidth-1:0] cpl_req_addr_i,
    input  cpl_t                     cpl_req_data_i,
    output logic                     cpl_rsp_valid_o,
    output logic                     cpl_rsp_error_o,

    // Operand loads
    input  logic       [MaxDatapaths-1:0] load_valid_i,
    output logic       [MaxDatapaths-1:0] load_ready_o,
    input  load_cmd_t  [MaxDatapaths-1:0] load_cmd_i,
    input  load_plan_t [MaxDatapaths-1:0] load_plan_i,
    input  logic       [MaxDatapaths-1:0] load_abort_i,
    output logic       [MaxDatapaths-1:0] load_done_o,
    output status_e    [MaxDatapaths-1:0] load_status_o,

    // Load words to the address generators
    output logic  [MaxDatapaths-1:0][LoadSlots-1:0] ld_valid_o,
    input  logic  [MaxDatapaths-1:0]                ld_ready_i,
    output loc_t  [MaxDatapaths-1:0][LoadSlots-1:0] ld_index_o,
    output word_t [MaxDatapaths-1:0][LoadSlots-1:0] ld_data_o,

    // Result store
    input  logic        store_valid_i,
    output logic        store_ready_o,
    input  store_cmd_t  store_cmd_i,
    input  chunk_plan_t store_runs_i,
    input  logic        store_abort_i,
    output logic        store_done_o,
    output status_e     store_status_o,

    input  logic                       pts_issue_i,
    input  logic                       pts_valid_i,
    input  word_t                      pts_data_i,
    output logic                       pts_ready_o,
    input  logic                       res_valid_i,
    output logic                       res_ready_o,
    input  logic  [  AxiDataWidth-1:0] res_data_i,
    input  logic  [BeatBytesWidth-1:0] res_bytes_i,
    input  logic                       res_last_i
);

  localparam int unsigned BeatAddrWidth = AxiAddrWidth - AxiBeatBytesLog2;
  localparam int unsigned BeatCountWidth = MaxLogN - 5;
  localparam int unsigned RoundCountWidth = BeatCountWidth - 3;
  localparam int unsigned LinearCountWidth = BeatCountWidth + LaneIdxWidth;
  localparam int unsigned LinearByteWidth = LinearCountWidth + AxiBeatBytesLog2;
  localparam int unsigned SlotAddrWidth = LaneIdxWidth + $clog2(MaxBurstBeats);

  // Load control to read engine and unpackers
  logic [MaxDatapaths-1:0] round_req, round_active, round_gnt;
  logic [MaxDatapaths-1:0] chunk_open, chunk_behind;
  logic [MaxDatapaths-1:0] burst_valid, burst_ready, burst_last;
  logic [MaxDatapaths-1:0][BeatAddrWidth-1:0] burst_beat;
  logic [MaxDatapaths-1:0][BurstLenWidth-1:0] burst_len;
  logic [MaxDatapaths-1:0][ LaneIdxWidth-1:0] burst_lane;
  logic [MaxDatapaths-1:0][SlotAddrWidth-1:0] burst_addr;
  logic [MaxDatapaths-1:0] read_error, drained;
  logic [MaxDatapaths-1:0] plan_clear, plan_start, plan_is_int, plan_narrow, plan_linear, halt;
  logic [MaxDatapaths-1:0] plan_datapath;
  logic [MaxDatapaths-1:0][SplitLogWidth-1:0] plan_spread;
  logic [MaxDatapaths-1:0][LinearCountWidth-1:0] plan_linear_beats;
  logic [MaxDatapaths-1:0][LinearByteWidth-1:0] plan_linear_bytes;
  digit_bits_t [MaxDatapaths-1:0] plan_digit_bits;
  log_n_t [MaxDatapaths-1:0] plan_log_n;
  logic [MaxDatapaths-1:0][RoundCountWidth-1:0] plan_rounds;
  logic [MaxDatapaths-1:0][Lanes-1:0][AxiBeatBytesLog2-1:0] plan_offset, plan_end_offset;
  logic [MaxDatapaths-1:0][Lanes-1:0][BeatCountWidth-1:0] plan_fetch;
  logic [MaxDatapaths-1:0] unpack_finished, unpack_noncanonical;

  // Unpackers to read engine
  logic [MaxDatapaths-1:0] release_round;
  logic [MaxDatapaths-1:0] gather_req, gather_valid;
  logic [MaxDatapaths-1:0][RoundTagWidth-1:0] gather_round;
  logic [MaxDatapaths-1:0][SlotAddrWidth-1:0] gather_addr;
  logic [AxiDataWidth-1:0] gather_data;
  logic [MaxDatapaths-1:0] arrive_valid;
  logic [LaneIdxWidth-1:0] arrive_lane;

  mk_dma_rd #(
      .AxiAddrWidth(AxiAddrWidth),
      .AxiIdWidth  (AxiIdWidth)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .desc_req_valid_i(desc_req_valid_i),
      .desc_req_ready_o(desc_req_ready_o),
      .desc_req_addr_i (desc_req_addr_i),
      .desc_rsp_valid_o(desc_rsp_valid_o),
      .desc_rsp_data_o (desc_rsp_data_o),
      .desc_rsp_error_o(desc_rsp_error_o),
      .round_req_i     (round_req),
      .round_active_i  (round_active),
      .round_gnt_o     (round_gnt),
      .burst_valid_i   (burst_valid),
      .burst_ready_o   (burst_ready),
      .burst_beat_i    (burst_beat),
      .burst_len_i     (burst_len),
      .burst_lane_i    (burst_lane),
      .burst_addr_i    (burst_addr),
      .burst_last_i    (burst_last),
      .load_end_i      (load_done_o),
      .read_error_o    (read_error),
      .drained_o       (drained),
      .release_i       (release_round),
      .gather_req_i    (gather_req),
      .gather_round_i  (gather_round),
      .gather_addr_i   (gather_addr),
      .gather_valid_o  (gather_valid),
      .gather_data_o   (gather_data),
      .arrive_valid_o  (arrive_valid),
      .arrive_lane_o   (arrive_lane)
  );

  // Chunk order of the round slots
  mk_dma_order u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_valid_i    (load_valid_i),
      .load_ready_i    (load_ready_o),
      .load_split_log_i({load_plan_i[1].chunk.split_log, load_plan_i[0].chunk.split_log}),
      .load_linear_i   ({load_plan_i[1].linear, load_plan_i[0].linear}),
      .chunk_open_i    (chunk_open),
      .chunk_behind_o  (chunk_behind)
  );

  for (genvar s = 0; s < 2; s++) begin : g_load
    mk_dma_issue #(
        .AxiAddrWidth(AxiAddrWidth),
        .MaxLogN     (MaxLogN)
    ) u_issue (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .load_valid_i         (load_valid_i[s]),
        .load_ready_o         (load_ready_o[s]),
        .load_cmd_i           (load_cmd_i[s]),
        .load_plan_i          (load_plan_i[s]),
        .load_abort_i         (load_abort_i[s]),
        .load_done_o          (load_done_o[s]),
        .load_status_o        (load_status_o[s]),
        .plan_clear_o         (plan_clear[s]),
        .plan_start_o         (plan_start[s]),
        .plan_is_int_o        (plan_is_int[s]),
        .plan_narrow_o        (plan_narrow[s]),
        .plan_linear_o        (plan_linear[s]),
        .plan_datapath_o      (plan_datapath[s]),
        .plan_spread_o        (plan_spread[s]),
        .plan_linear_beats_o  (plan_linear_beats[s]),
        .plan_linear_bytes_o  (plan_linear_bytes[s]),
        .plan_digit_bits_o    (plan_digit_bits[s]),
        .plan_log_n_o         (plan_log_n[s]),
        .plan_rounds_o        (plan_rounds[s]),
        .plan_offset_o        (plan_offset[s]),
        .plan_end_offset_o    (plan_end_offset[s]),
        .plan_fetch_o         (plan_fetch[s]),
        .halt_o               (halt[s]),
        .round_req_o          (round_req[s]),
        .round_gnt_i          (round_gnt[s]),
        .round_active_o       (round_active[s]),
        .round_hold_i         (chunk_behind[s]),
        .chunk_open_o         (chunk_open[s]),
        .burst_valid_o        (burst_valid[s]),
        .burst_ready_i        (burst_ready[s]),
        .burst_beat_o         (burst_beat[s]),
        .burst_len_o          (burst_len[s]),
        .burst_lane_o         (burst_lane[s]),
        .burst_addr_o         (burst_addr[s]),
        .burst_last_o         (burst_last[s]),
        .read_error_i         (read_error[s]),
        .drained_i            (drained[s]),
        .unpack_finished_i    (unpack_finished[s]),
        .unpack_noncanonical_i(unpack_noncanonical[s])
    );

    mk_dma_unpack #(
        .MaxLogN(MaxLogN)
    ) u_unpack (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .plan_clear_i       (plan_clear[s]),
        .plan_start_i       (plan_start[s]),
        .plan_is_int_i      (plan_is_int[s]),
        .plan_narrow_i      (plan_narrow[s]),
        .plan_linear_i      (plan_linear[s]),
        .plan_datapath_i    (plan_datapath[s]),
        .plan_spread_i      (plan_spread[s]),
        .plan_linear_beats_i(plan_linear_beats[s]),
        .plan_linear_bytes_i(plan_linear_bytes[s]),
        .plan_digit_bits_i  (plan_digit_bits[s]),
        .plan_log_n_i       (plan_log_n[s]),
        .plan_rounds_i      (plan_rounds[s]),
        .plan_offset_i      (plan_offset[s]),
        .plan_end_offset_i  (plan_end_offset[s]),
        .plan_fetch_i       (plan_fetch[s]),
        .halt_i             (halt[s]),
        .gather_req_o       (gather_req[s]),
        .gather_round_o     (gather_round[s]),
        .gather_addr_o      (gather_addr[s]),
        .gather_valid_i     (gather_valid[s]),
        .gather_data_i      (gather_data),
        .arrive_valid_i     (arrive_valid[s]),
        .arrive_lane_i      (arrive_lane),
        .release_o          (release_round[s]),
        .ld_valid_o         (ld_valid_o[s]),
        .ld_ready_i         (ld_ready_i[s]),
        .ld_index_o         (ld_index_o[s]),
        .ld_data_o          (ld_data_o[s]),
        .finished_o         (unpack_finished[s]),
        .noncanonical_o     (unpack_noncanonical[s])
    );
  end

  mk_dma_wr #(
      .AxiAddrWidth(AxiAddrWidth),
      .AxiIdWidth  (AxiIdWidth)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready_o),
      .cpl_req_addr_i (cpl_req_addr_i),
      .cpl_req_data_i (cpl_req_data_i),
      .cpl_rsp_valid_o(cpl_rsp_valid_o),
      .cpl_rsp_error_o(cpl_rsp_error_o),
      .store_valid_i  (store_valid_i),
      .store_ready_o  (store_ready_o),
      .store_cmd_i    (store_cmd_i),
      .store_runs_i   (store_runs_i),
      .store_abort_i  (store_abort_i),
      .store_done_o   (store_done_o),
      .store_status_o (store_status_o),
      .pts_issue_i    (pts_issue_i),
      .pts_valid_i    (pts_valid_i),
      .pts_data_i     (pts_data_i),
      .pts_ready_o    (pts_ready_o),
      .res_valid_i    (res_valid_i),
      .res_ready_o    (res_ready_o),
      .res_data_i     (res_data_i),
      .res_bytes_i    (res_bytes_i),
      .res_last_i     (res_last_i)
  );

  // Parameter checks
  `MK_ASSERT_INIT(AddrWidthRange, AxiAddrWidth >= 32 && AxiAddrWidth <= 64)
  `MK_ASSERT_INIT(IdWidthRange, AxiIdWidth >= 1 && AxiIdWidth <= 8)
  `MK_ASSERT_INIT(LogNRange, MaxLogN >= 12 && MaxLogN <= MaxLogNLimit)

  // Interface checks
  for (genvar s = 0; s < 2; s++) begin : g_load_checks
    `MK_ASSERT_HANDSHAKE(LoadRequest, load_valid_i[s], load_ready_o[s], {
                         load_cmd_i[s], load_plan_i[s]}, clk_i, rst_ni)
    `MK_ASSERT(LoadSlotsBoth, ld_valid_o[s][0] == ld_valid_o[s][1] || plan_datapath[s], clk_i,
               rst_ni)
  end
  `MK_ASSERT_HANDSHAKE(StoreRequest, store_valid_i, store_ready_o, {store_cmd_i, store_runs_i},
                       clk_i, rst_ni)
  `MK_ASSERT_HANDSHAKE(DescRequest, desc_req_valid_i, desc_req_ready_o, desc_req_addr_i, clk_i,
                       rst_ni)
  `MK_ASSERT_HANDSHAKE(CplRequest, cpl_req_valid_i, cpl_req_ready_o, {
                       cpl_req_addr_i, cpl_req_data_i}, clk_i, rst_ni)
  // A producer that was stopped with its store may drop a pending chunk once the store is idle
  `MK_ASSERT(ResultChunkHold,
             res_valid_i && !res_ready_o && !store_ready_o |=> (res_valid_i && $stable
             ({res_data_i, res_bytes_i, res_last_i})) || store_ready_o, clk_i, rst_ni)
  `MK_ASSERT(ChunkGrantInOrder, (round_gnt & chunk_behind) == '0, clk_i, rst_ni)
  `MK_ASSERT(DescAligned, desc_req_valid_i |-> desc_req_addr_i[DescBytesLog2-1:0] == '0, clk_i,
             rst_ni)
  `MK_ASSERT_IN_RESET(
      NoAxiValidInReset,
      !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o && !m_axi_bready_o,
      clk_i, rst_ni)

endmodule
