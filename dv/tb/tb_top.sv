// Directed top-level testbench that runs the command files of mk_gen.py

`include "mk_assert.svh"

// The watchdog counts a failure from its own clocked process
/* verilator lint_off BLKSEQ */
// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
// Command words are 64 bits wide and most arguments use fewer
/* verilator lint_off UNUSEDSIGNAL */

module tb_top
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter int unsigned CarrySupport = 1,
    parameter int unsigned MaxLogN = 16
);

  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned CmdWords = 6;
  localparam int unsigned MaxCommands = 1 << 18;
  localparam int unsigned StageIndexWidth = 23;
  localparam int unsigned StageBytes = 1 << StageIndexWidth;
  localparam longint unsigned DefaultBudget = 2_000_000;
  localparam int unsigned SpmBanks = 1 << (LocWidth - SpmAddrWidth);
  // A bank of this build holds N/32 words; a flip past its end would land on
  // a word again, and an even count of flips leaves it clean
  localparam int unsigned BuildSpmWords = 1 << (MaxLogN - LaneIdxWidth - 1);

  // Commands, as mk_gen.py writes them
  typedef enum logic [7:0] {
    CmdEnd = 8'd0,
    CmdWrite = 8'd1,
    CmdRead = 8'd2,
    CmdPoll = 8'd3,
    CmdPollAtLeast = 8'd4,
    CmdLoad = 8'd5,
    CmdCheck = 8'd6,
    CmdAllow = 8'd7,
    CmdAllowClear = 8'd8,
    CmdErrorRange = 8'd9,
    CmdWait = 8'd10,
    CmdConfig = 8'd11,
    CmdReset = 8'd12,
    CmdIrqExpect = 8'd13,
    CmdWaitTraffic = 8'd14,
    CmdResetAccess = 8'd15,
    CmdFlip = 8'd16,
    CmdErrorClear = 8'd17,
    CmdBudget = 8'd18,
    CmdReadAtLeast = 8'd19,
    CmdMemAtLeast = 8'd20,
    CmdSkipUnless = 8'd21,
    CmdArm = 8'd22,
    CmdWaitBeats = 8'd23,
    CmdFlipAll = 8'd24,
    CmdPerf = 8'd25,
    CmdNoStore = 8'd26,
    CmdByteIn = 8'd27,
    CmdWaitCompute = 8'd28,
    CmdInCompute = 8'd29,
    CmdWordIn = 8'd30,
    CmdWaitStore = 8'd31,
    CmdWaitRecord = 8'd32,
    CmdCompare = 8'd33,
    CmdCheckEither = 8'd34,
    CmdFetchLog = 8'd35,
    CmdFetchCheck = 8'd36,
    CmdAccessPair = 8'd37,
    CmdFetchBound = 8'd38,
    CmdLiteReset = 8'd39,
    CmdIrqWatch = 8'd40,
    CmdIrqSeen = 8'd41,
    CmdIrqTally = 8'd42,
    CmdFetchSpan = 8'd43,
    CmdFetchQuiet = 8'd44,
    CmdSweepTally = 8'd45,
    CmdFetchRun = 8'd46,
    CmdSkipUnlessFetched = 8'd47,
    CmdSweepRead = 8'd48,
    CmdResetHeld = 8'd49,
    CmdOrderMark = 8'd50,
    CmdSweepOrder = 8'd51,
    CmdSkipUnlessStep = 8'd52,
    CmdAccessSame = 8'd53,
    CmdSkipUnlessReg = 8'd54,
    CmdSweep = 8'd55,
    CmdStep = 8'd56,
    CmdBusIdle = 8'd57,
    CmdPerfRegion = 8'd58,
    CmdWaitRegion = 8'd59,
    CmdReadAllow = 8'd60,
    CmdWatch = 8'd61,
    CmdWatchAbort = 8'd62,
    CmdWatchAnchor = 8'd63,
    CmdWaitAnchor = 8'd64,
    CmdWatchCheck = 8'd65,
    CmdWatchTally = 8'd66,
    CmdOverlap = 8'd67,
    CmdFetchWait = 8'd68,
    CmdFetchWithin = 8'd69,
    CmdStopClear = 8'd70,
    CmdStopRange = 8'd71,
    CmdStopAbort = 8'd72,
    CmdStopCheck = 8'd73,
    CmdReadMix = 8'd74
  } cmd_e;

  // Operations of CmdSweep
  typedef enum logic [7:0] {
    SweepStart = 8'd0,
    SweepOrigin = 8'd1,
    SweepMark = 8'd2,
    SweepOutcome = 8'd3,
    SweepTally = 8'd4,
    SweepOutcomeFixed = 8'd5
  } sweep_e;

  // Measurements that CmdPerf prints
  typedef enum logic [7:0] {
    PerfDoorbellToRecord = 8'd0,
    PerfComputePhases = 8'd1,
    PerfReadEfficiency = 8'd2,
    PerfStoreEfficiency = 8'd3,
    PerfLargeJob = 8'd4
  } perf_e;

  // Clock and reset
  logic clk;
  // The models sample this reset both ways, as the engine's flops do
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // The reset falls at time 1, ahead of the first clock edge at time 3, so that
  // every asynchronous reset sees an edge whatever its flops start from
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 forever #1 clk = ~clk;
  end

  // AXI4-Lite
  logic [AxilAddrWidth-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_awvalid;
  logic axil_awready;
  logic [AxilDataWidth-1:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [AxilAddrWidth-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_arvalid;
  logic axil_arready;
  logic [AxilDataWidth-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  // AXI4
  logic [AxiIdWidth-1:0] axi_awid;
  logic [AxiAddrWidth-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [AxiDataWidth-1:0] axi_wdata;
  logic [AxiStrbWidth-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AxiIdWidth-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AxiIdWidth-1:0] axi_arid;
  logic [AxiAddrWidth-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [AxiIdWidth-1:0] axi_rid;
  logic [AxiDataWidth-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  logic [NumQueues-1:0] irq;
  logic [63:0] budget = 64'(DefaultBudget);
  logic expired;

  mk_engine #(
      .NumDatapaths(NumDatapaths),
      .CarrySupport(CarrySupport),
      .MaxLogN(MaxLogN),
      .AxiAddrWidth(AxiAddrWidth),
      .AxiIdWidth(AxiIdWidth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awaddr_i(axil_awaddr),
      .s_axil_awprot_i(axil_awprot),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_wdata_i(axil_wdata),
      .s_axil_wstrb_i(axil_wstrb),
      .s_axil_wvalid_i(axil_wvalid),
      .s_axil_wready_o(axil_wready),
      .s_axil_bresp_o(axil_bresp),
      .s_axil_bvalid_o(axil_bvalid),
      .s_axil_bready_i(axil_bready),
      .s_axil_araddr_i(axil_araddr),
      .s_axil_arprot_i(axil_arprot),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_rdata_o(axil_rdata),
      .s_axil_rresp_o(axil_rresp),
      .s_axil_rvalid_o(axil_rvalid),
      .s_axil_rready_i(axil_rready),
      .m_axi_awid_o(axi_awid),
      .m_axi_awaddr_o(axi_awaddr),
      .m_axi_awlen_o(axi_awlen),
      .m_axi_awsize_o(axi_awsize),
      .m_axi_awburst_o(axi_awburst),
      .m_axi_awvalid_o(axi_awvalid),
      .m_axi_awready_i(axi_awready),
      .m_axi_wdata_o(axi_wdata),
      .m_axi_wstrb_o(axi_wstrb),
      .m_axi_wlast_o(axi_wlast),
      .m_axi_wvalid_o(axi_wvalid),
      .m_axi_wready_i(axi_wready),
      .m_axi_bid_i(axi_bid),
      .m_axi_bresp_i(axi_bresp),
      .m_axi_bvalid_i(axi_bvalid),
      .m_axi_bready_o(axi_bready),
      .m_axi_arid_o(axi_arid),
      .m_axi_araddr_o(axi_araddr),
      .m_axi_arlen_o(axi_arlen),
      .m_axi_arsize_o(axi_arsize),
      .m_axi_arburst_o(axi_arburst),
      .m_axi_arvalid_o(axi_arvalid),
      .m_axi_arready_i(axi_arready),
      .m_axi_rid_i(axi_rid),
      .m_axi_rdata_i(axi_rdata),
      .m_axi_rresp_i(axi_rresp),
      .m_axi_rlast_i(axi_rlast),
      .m_axi_rvalid_i(axi_rvalid),
      .m_axi_rready_o(axi_rready),
      .irq_o(irq)
  );

  mk_tb_axil_master u_axil (
      .clk_i(clk),
      .rst_ni(rst_n),
      .awaddr_o(axil_awaddr),
      .awprot_o(axil_awprot),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .wdata_o(axil_wdata),
      .wstrb_o(axil_wstrb),
      .wvalid_o(axil_wvalid),
      .wready_i(axil_wready),
      .bresp_i(axil_bresp),
      .bvalid_i(axil_bvalid),
      .bready_o(axil_bready),
      .araddr_o(axil_araddr),
      .arprot_o(axil_arprot),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .rdata_i(axil_rdata),
      .rresp_i(axil_rresp),
      .rvalid_i(axil_rvalid),
      .rready_o(axil_rready)
  );

  mk_tb_axi_mem #(
      .AddrWidth(AxiAddrWidth),
      .IdWidth  (AxiIdWidth)
  ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .awid_i(axi_awid),
      .awaddr_i(axi_awaddr),
      .awlen_i(axi_awlen),
      .awsize_i(axi_awsize),
      .awburst_i(axi_awburst),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .wdata_i(axi_wdata),
      .wstrb_i(axi_wstrb),
      .wlast_i(axi_wlast),
      .wvalid_i(axi_wvalid),
      .wready_o(axi_wready),
      .bid_o(axi_bid),
      .bresp_o(axi_bresp),
      .bvalid_o(axi_bvalid),
      .bready_i(axi_bready),
      .arid_i(axi_arid),
      .araddr_i(axi_araddr),
      .arlen_i(axi_arlen),
      .arsize_i(axi_arsize),
      .arburst_i(axi_arburst),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .rid_o(axi_rid),
      .rdata_o(axi_rdata),
      .rresp_o(axi_rresp),
      .rlast_o(axi_rlast),
      .rvalid_o(axi_rvalid),
      .rready_i(axi_rready)
  );

  mk_tb_axi_monitor #(
      .AddrWidth(AxiAddrWidth),
      .IdWidth  (AxiIdWidth)
  ) u_monitor (
      .clk_i(clk),
      .rst_ni(rst_n),
      .awid_i(axi_awid),
      .awaddr_i(axi_awaddr),
      .awlen_i(axi_awlen),
      .awvalid_i(axi_awvalid),
      .awready_i(axi_awready),
      .wdata_i(axi_wdata),
      .wstrb_i(axi_wstrb),
      .wlast_i(axi_wlast),
      .wvalid_i(axi_wvalid),
      .wready_i(axi_wready),
      .bid_i(axi_bid),
      .bresp_i(axi_bresp),
      .bvalid_i(axi_bvalid),
      .bready_i(axi_bready),
      .arid_i(axi_arid),
      .araddr_i(axi_araddr),
      .arlen_i(axi_arlen),
      .arvalid_i(axi_arvalid),
      .arready_i(axi_arready),
      .rid_i(axi_rid),
      .rdata_i(axi_rdata),
      .rresp_i(axi_rresp),
      .rlast_i(axi_rlast),
      .rvalid_i(axi_rvalid),
      .rready_i(axi_rready)
  );

  mk_tb_stop_check #(
      .AddrWidth(AxiAddrWidth),
      .IdWidth  (AxiIdWidth)
  ) u_stop (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axil_bvalid_i(axil_bvalid),
      .axil_bready_i(axil_bready),
      .awid_i(axi_awid),
      .awaddr_i(axi_awaddr),
      .awvalid_i(axi_awvalid),
      .awready_i(axi_awready),
      .bid_i(axi_bid),
      .bresp_i(axi_bresp),
      .bvalid_i(axi_bvalid),
      .bready_i(axi_bready),
      .arid_i(axi_arid),
      .araddr_i(axi_araddr),
      .arvalid_i(axi_arvalid),
      .arready_i(axi_arready),
      .rid_i(axi_rid),
      .rresp_i(axi_rresp),
      .rlast_i(axi_rlast),
      .rvalid_i(axi_rvalid),
      .rready_i(axi_rready)
  );

  mk_tb_watchdog u_watchdog (
      .clk_i(clk),
      .budget_i(budget),
      .expired_o(expired)
  );

  mk_tb_cover #(
      .NumDatapaths(NumDatapaths),
      .MaxLogN(MaxLogN),
      .AddrWidth(AxiAddrWidth),
      .IdWidth(AxiIdWidth)
  ) u_cover (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axil_awaddr_i(axil_awaddr),
      .axil_awvalid_i(axil_awvalid),
      .axil_awready_i(axil_awready),
      .axil_wdata_i(axil_wdata),
      .axil_wvalid_i(axil_wvalid),
      .axil_wready_i(axil_wready),
      .axil_bvalid_i(axil_bvalid),
      .axil_bready_i(axil_bready),
      .axil_arvalid_i(axil_arvalid),
      .axil_arready_i(axil_arready),
      .axil_rvalid_i(axil_rvalid),
      .axil_rready_i(axil_rready),
      .awid_i(axi_awid),
      .awaddr_i(axi_awaddr),
      .awvalid_i(axi_awvalid),
      .awready_i(axi_awready),
      .wdata_i(axi_wdata),
      .wstrb_i(axi_wstrb),
      .wlast_i(axi_wlast),
      .wvalid_i(axi_wvalid),
      .wready_i(axi_wready),
      .bid_i(axi_bid),
      .bresp_i(axi_bresp),
      .bvalid_i(axi_bvalid),
      .bready_i(axi_bready),
      .arid_i(axi_arid),
      .arvalid_i(axi_arvalid),
      .arready_i(axi_arready),
      .rid_i(axi_rid),
      .rdata_i(axi_rdata),
      .rresp_i(axi_rresp),
      .rlast_i(axi_rlast),
      .rvalid_i(axi_rvalid),
      .rready_i(axi_rready),
      .reads_outstanding_i(u_mem.reads_outstanding),
      .writes_outstanding_i(u_mem.writes_outstanding),
      .comp_active_i(dut.u_seq.comp_active)
  );

  // Test state
  logic [63:0] commands[MaxCommands*CmdWords];
  logic [7:0] stage[StageBytes];
  int passed = 0;
  int failed = 0;
  int skip_count = 0;
  string test_name;
  longint step_label = -1;

  function automatic void report(input bit ok, input string message);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (step_label >= 0) begin
        $display("ERROR: %s: step %0d: %s (time %0t)", test_name, step_label, message, $time);
      end else begin
        $display("ERROR: %s: %s (time %0t)", test_name, message, $time);
      end
    end
  endfunction

  function automatic void summary();
    int total_failed;
    if (passed == 0) report(1'b0, "the test made no checks");
    u_stop.summary(test_name);
    total_failed = failed + u_mem.errors + u_axil.errors + u_monitor.errors;
    $display("top: %0d passed, %0d failed", passed, total_failed);
    if (total_failed > 0) $fatal(1);
    $finish;
  endfunction

  always @(posedge clk) begin
    if (expired) begin
      failed++;
      if (step_label >= 0) begin
        $display("ERROR: %s: step %0d: watchdog expired after %0d cycles", test_name, step_label,
                 budget);
      end else begin
        $display("ERROR: %s: watchdog expired after %0d cycles", test_name, budget);
      end
      $display("top: %0d passed, %0d failed", passed,
               failed + u_mem.errors + u_axil.errors + u_monitor.errors);
      $error("watchdog: test did not finish within its cycle budget");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && irq !== '0) report(1'b0, "irq_o high during reset");
  end

  // Bus monitors
  // CmdArm clears them. The sequencer's compute state is the one internal signal
  // used, to time the transform phases here and to tell the phases apart in the
  // cover points.
  longint unsigned cycle = 0;
  longint unsigned doorbell_cycle = 0;
  longint unsigned record_cycle = 0;
  longint unsigned phase_count = 0;
  longint unsigned phase_first = 0;
  longint unsigned phase_last = 0;
  longint unsigned operand_beats = 0;
  longint unsigned operand_first = 0;
  longint unsigned operand_last = 0;
  longint unsigned read_beats = 0;
  longint unsigned read_beats_window = 0;
  longint unsigned reads_in_flight = 0;
  longint unsigned operand_bursts = 0;
  longint unsigned read_stalls = 0;
  longint unsigned read_stalls_window = 0;
  longint unsigned reads_in_flight_window = 0;
  longint unsigned result_bursts = 0;
  longint unsigned result_first = 0;
  longint unsigned result_last = 0;
  longint unsigned write_beats = 0;
  longint unsigned write_beats_window = 0;
  int records_in_flight = 0;
  logic [AxiIdWidth-1:0] write_ids[$];
  bit armed = 1'b0;

  // Bus use of a large job by address region, from each burst's start address
  localparam int unsigned PerfRegions = 4;
  logic [63:0] region_base[PerfRegions];
  logic [63:0] region_bytes[PerfRegions];
  longint unsigned region_reads[PerfRegions];
  longint unsigned region_writes[PerfRegions];
  longint unsigned region_first[PerfRegions];
  longint unsigned region_last[PerfRegions];
  logic [AxiAddrWidth-1:0] operand_read_addrs[$];
  logic [AxiAddrWidth-1:0] burst_write_addrs[$];

  function automatic int region_of(input logic [AxiAddrWidth-1:0] addr);
    for (int i = 0; i < PerfRegions; i++) begin
      if (region_bytes[i] != 0 && 64'(addr) >= region_base[i] &&
          64'(addr) - region_base[i] < region_bytes[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void region_beat(input int region, input bit write);
    if (region < 0) return;
    if (region_reads[region] + region_writes[region] == 0) region_first[region] = cycle;
    region_last[region] = cycle;
    if (write) region_writes[region]++;
    else region_reads[region]++;
  endfunction

  function automatic bit region_used(input logic [63:0] mask);
    for (int i = 0; i < PerfRegions; i++) begin
      if (mask[i] && region_reads[i] + region_writes[i] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string region_name(input int region);
    case (region)
      0: return "a";
      1: return "b";
      2: return "scratch";
      default: return "result";
    endcase
  endfunction

  // The burst addresses are followed from reset, so that arming with bursts
  // in flight does not shift them against their beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_read_addrs.delete();
      burst_write_addrs.delete();
    end else begin
      if (axi_arvalid && axi_arready && axi_arid == AxiIdWidth'(RdIdOperand)) begin
        operand_read_addrs.push_back(axi_araddr);
      end
      if (axi_awvalid && axi_awready) burst_write_addrs.push_back(axi_awaddr);
      if (axi_rvalid && axi_rready && axi_rid == AxiIdWidth'(RdIdOperand) &&
          operand_read_addrs.size() > 0) begin
        if (armed) region_beat(region_of(operand_read_addrs[0]), 1'b0);
        if (axi_rlast) void'(operand_read_addrs.pop_front());
      end
      if (axi_wvalid && axi_wready && burst_write_addrs.size() > 0) begin
        if (armed) region_beat(region_of(burst_write_addrs[0]), 1'b1);
        if (axi_wlast) void'(burst_write_addrs.pop_front());
      end
    end
  end

  // Record writes between their AW and B handshakes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_in_flight <= 0;
    end else begin
      records_in_flight <= records_in_flight +
          int'(axi_awvalid && axi_awready && axi_awid == AxiIdWidth'(WrIdCompletion)) -
          int'(axi_bvalid && axi_bready && axi_bid == AxiIdWidth'(WrIdCompletion));
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && armed) begin
      logic [AxiIdWidth-1:0] w_id;
      if (axil_awvalid && axil_awready && axil_awaddr >= AxilAddrWidth'(QueueBase) &&
          axil_awaddr[QueueStrideLog2-1:0] == QregSqTail) begin
        doorbell_cycle = cycle;
        record_cycle   = 0;
      end
      if (axi_bvalid && axi_bready && axi_bid == AxiIdWidth'(WrIdCompletion) && record_cycle == 0 &&
          doorbell_cycle != 0) begin
        record_cycle = cycle;
      end
      if (dut.u_seq.comp_active) begin
        if (phase_count == 0) phase_first = cycle;
        phase_last = cycle;
        phase_count++;
      end
      if (axi_arvalid && axi_arready && axi_arid == AxiIdWidth'(RdIdOperand)) begin
        if (operand_first == 0) operand_first = cycle;
        operand_bursts++;
      end
      if (operand_first != 0) reads_in_flight += longint'(u_mem.reads_outstanding);
      if (operand_first != 0 && axi_rvalid && !axi_rready) read_stalls++;
      if (axi_rvalid && axi_rready) begin
        if (operand_first != 0) read_beats++;
        if (axi_rid == AxiIdWidth'(RdIdOperand)) begin
          operand_beats++;
          operand_last = cycle;
          read_beats_window = read_beats;
          reads_in_flight_window = reads_in_flight;
          read_stalls_window = read_stalls;
        end
      end
      if (axi_awvalid && axi_awready) begin
        write_ids.push_back(axi_awid);
        if (axi_awid == AxiIdWidth'(WrIdResult)) begin
          if (result_bursts == 0) result_first = cycle;
          result_bursts++;
        end
      end
      if (axi_wvalid && axi_wready) begin
        w_id = write_ids.size() > 0 ? write_ids[0] : AxiIdWidth'(WrIdResult);
        if (result_first != 0) write_beats++;
        if (w_id == AxiIdWidth'(WrIdResult)) begin
          result_last = cycle;
          write_beats_window = write_beats;
        end
        if (axi_wlast && write_ids.size() > 0) void'(write_ids.pop_front());
      end
    end
  end

  // Abort and reset sweeps. A step's offset counts clock edges from the
  // doorbell's AW handshake to the AW handshake of the ABORT write, or to the
  // edge after which the reset falls. Each step notes whether the job had
  // completed by then, and the tally checks that the steps leave no gap, start
  // inside the job's life, end past it, and find the job complete from one
  // offset on.
  localparam logic [7:0] RecordOk = 8'd0;
  localparam logic [7:0] RecordAborted = 8'd13;
  longint unsigned lite_aw_cycle = 0;
  longint unsigned reset_cycle = 0;
  int reset_reads_open = 0;
  int reset_writes_open = 0;
  bit reset_w_open = 1'b0;
  longint unsigned bus_valids = 0;
  longint unsigned sweep_origin = 0;
  longint sweep_offset = -1;
  longint sweep_gap = 1;
  bit sweep_done[longint];
  int sweep_repeats = 0;
  int sweep_ok = 0;
  int sweep_aborted = 0;
  int sweep_untagged = 0;
  int sweep_absent = 0;
  int sweep_resets = 0;
  int sweep_reads = 0;
  int sweep_writes = 0;
  int sweep_w_bursts = 0;

  always @(posedge clk) begin
    if (rst_n && axil_awvalid && axil_awready) lite_aw_cycle = cycle;
  end

  // Requests and W beats that the engine presents after a reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valids <= 0;
    end else if (axi_arvalid || axi_awvalid || axi_wvalid) begin
      bus_valids <= bus_valids + 1;
    end
  end

  // A slot of zero stands for a step whose job left no record
  function automatic void sweep_record(input bit done, input logic [63:0] slot);
    logic [7:0] status;
    if (sweep_offset < 0) begin
      report(1'b0, "sweep outcome before the step's mark");
      return;
    end
    status = slot == 0 ? 8'hFF : u_mem.read_byte(slot + 6);
    if (status == RecordOk) sweep_ok++;
    else if (status == RecordAborted && memory_word(slot) == 0) sweep_untagged++;
    else if (status == RecordAborted) sweep_aborted++;
    else sweep_absent++;
    if (sweep_done.exists(sweep_offset)) sweep_repeats++;
    else sweep_done[sweep_offset] = done;
    sweep_offset = -1;
  endfunction

  function automatic void sweep_tally();
    longint lo, hi, previous, first_done;
    int gaps, unordered;
    bit seen_done;
    if (sweep_done.num() == 0) begin
      report(1'b0, "sweep without steps");
      return;
    end
    void'(sweep_done.first(lo));
    void'(sweep_done.last(hi));
    previous = lo;
    first_done = -1;
    gaps = 0;
    unordered = 0;
    seen_done = 1'b0;
    foreach (sweep_done[offset]) begin
      if (offset - previous > sweep_gap) gaps++;
      previous = offset;
      if (sweep_done[offset] && !seen_done) begin
        seen_done  = 1'b1;
        first_done = offset;
      end else if (!sweep_done[offset] && seen_done) begin
        unordered++;
      end
    end
    $display("%s: %0d steps at offsets %0d to %0d (%0d repeated), job complete from offset %0d",
             test_name, sweep_done.num(), lo, hi, sweep_repeats, first_done);
    $display("%s: records OK %0d, ABORTED %0d, ABORTED with a zero tag %0d, none at the step %0d",
             test_name, sweep_ok, sweep_aborted, sweep_untagged, sweep_absent);
    if (sweep_resets > 0) begin
      $display("%s: of %0d resets, %0d met reads open, %0d writes open, %0d a W burst under way",
               test_name, sweep_resets, sweep_reads, sweep_writes, sweep_w_bursts);
    end
    report(gaps == 0, $sformatf(
           "%0d gaps wider than %0d cycles between step offsets", gaps, sweep_gap));
    report(!sweep_done[lo], $sformatf("job already complete at the first offset %0d", lo));
    report(sweep_done[hi], $sformatf(
           "job not complete at the last offset %0d, so the sweep ended inside its life", hi));
    report(unordered == 0, $sformatf(
           "%0d steps after offset %0d found the job incomplete", unordered, first_done));
  endfunction

  task automatic sweep(input logic [63:0] op, input logic [63:0] b, input logic [63:0] c);
    case (sweep_e'(op[7:0]))
      SweepStart: begin
        sweep_done.delete();
        sweep_gap = b == 0 ? 1 : longint'(b);
        sweep_offset = -1;
        sweep_repeats = 0;
        sweep_ok = 0;
        sweep_aborted = 0;
        sweep_untagged = 0;
        sweep_absent = 0;
        sweep_resets = 0;
        sweep_reads = 0;
        sweep_writes = 0;
        sweep_w_bursts = 0;
      end
      SweepOrigin: sweep_origin = lite_aw_cycle;
      SweepMark: begin
        if (b[0]) begin
          sweep_offset = longint'(reset_cycle - sweep_origin);
          sweep_resets++;
          if (reset_reads_open != 0) sweep_reads++;
          if (reset_writes_open != 0) sweep_writes++;
          if (reset_w_open) sweep_w_bursts++;
        end else begin
          sweep_offset = longint'(lite_aw_cycle - sweep_origin);
        end
      end
      SweepOutcome: sweep_record(u_mem.read_byte(b + 6) == c[7:0], b);
      SweepOutcomeFixed: sweep_record(b[0], 0);
      SweepTally: sweep_tally();
      default: report(1'b0, $sformatf("unknown sweep operation %0d", op));
    endcase
  endtask

  // Store of one watched job, told apart at the ports. Every AW and W burst is
  // logged from a quiet bus on, and the two are paired in order at the check,
  // so a W beat that runs ahead of its address still counts for its burst.
  // The anchors are the AW handshakes of the first result burst and of the
  // record in a run without an abort, counted from the doorbell (SweepOrigin).
  // The store starts at the first, whatever W backpressure follows.
  typedef struct {
    logic [63:0] addr;
    logic [AxiIdWidth-1:0] id;
    longint unsigned cycle;
  } watch_aw_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } watch_w_t;

  localparam int unsigned WatchClasses = 5;
  bit watching = 1'b0;
  watch_aw_t watch_aws[$];
  watch_w_t watch_ws[$];
  longint unsigned watch_w_first = 0;
  bit watch_in_burst = 1'b0;
  logic [63:0] watch_lo = '0;
  logic [63:0] watch_hi = '0;
  logic [63:0] watch_slot = '0;
  longint unsigned watch_abort_cycle = 0;
  longint anchor_first = -1;
  longint anchor_record = -1;
  int watch_class_steps[WatchClasses];
  int watch_class_aborted[WatchClasses];

  // Operand beats and compute cycles while a result write is open, which only
  // another job's load or transform can give, because a job's own operand
  // reads and transforms end before its store. Operand beats in the compute
  // state, which likewise only a later job's load can give.
  int results_open = 0;
  longint unsigned overlap_beats = 0;
  longint unsigned overlap_compute = 0;
  longint unsigned overlap_load = 0;

  // R beats of one ID inside a burst of another, and the most reads
  // outstanding at once, for CmdReadMix
  logic [(1<<AxiIdWidth)-1:0] r_bursts_open;
  longint unsigned interleaved_beats = 0;
  int reads_peak = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_bursts_open = '0;
    end else begin
      if (axi_rvalid && axi_rready) begin
        if ((r_bursts_open & ~((1 << AxiIdWidth)'(1) << axi_rid)) != '0) interleaved_beats++;
        r_bursts_open[axi_rid] = !axi_rlast;
      end
      if (u_mem.reads_outstanding > reads_peak) reads_peak = u_mem.reads_outstanding;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching = 1'b0;
      watch_in_burst = 1'b0;
      results_open = 0;
    end else begin
      if (watching && axi_awvalid && axi_awready) begin
        watch_aws.push_back('{addr: 64'(axi_awaddr), id: axi_awid, cycle: cycle});
      end
      if (watching && axi_wvalid && axi_wready) begin
        if (!watch_in_burst) watch_w_first = cycle;
        watch_in_burst = !axi_wlast;
        if (axi_wlast) watch_ws.push_back('{first: watch_w_first, last: cycle});
      end
      if (axi_rvalid && axi_rready && axi_rid == AxiIdWidth'(RdIdOperand) && results_open > 0) begin
        overlap_beats++;
      end
      if (axi_rvalid && axi_rready && axi_rid == AxiIdWidth'(RdIdOperand) && dut.u_seq.comp_active) begin
        overlap_load++;
      end
      if (dut.u_seq.comp_active && results_open > 0) overlap_compute++;
      results_open += int'(axi_awvalid && axi_awready && axi_awid == AxiIdWidth'(WrIdResult)) -
          int'(axi_bvalid && axi_bready && axi_bid == AxiIdWidth'(WrIdResult));
    end
  end

  function automatic void watch_start(input logic [63:0] addr, input logic [63:0] length,
                                      input logic [63:0] slot);
    report(u_monitor.idle(), $sformatf(
           "watch started with the bus busy: %s", u_monitor.open_summary()));
    watch_aws.delete();
    watch_ws.delete();
    watch_in_burst = 1'b0;
    watch_lo = addr;
    watch_hi = addr + length;
    watch_slot = slot;
    watching = 1'b1;
  endfunction

  // Result bursts of the watched job: the AW cycle of the first, the last W
  // beat and the count
  function automatic void watch_result(output longint first, output longint last,
                                       output int bursts);
    first  = -1;
    last   = -1;
    bursts = 0;
    for (int i = 0; i < watch_aws.size() && i < watch_ws.size(); i++) begin
      if (watch_aws[i].id != AxiIdWidth'(WrIdResult) || watch_aws[i].addr + 64 <= watch_lo ||
          watch_aws[i].addr >= watch_hi) begin
        continue;
      end
      if (first < 0) first = longint'(watch_aws[i].cycle);
      last = longint'(watch_ws[i].last);
      bursts++;
    end
  endfunction

  function automatic longint watch_record();
    foreach (watch_aws[i]) begin
      if (watch_aws[i].id == AxiIdWidth'(WrIdCompletion) &&
          watch_aws[i].addr == {watch_slot[63:6], 6'd0}) begin
        return longint'(watch_aws[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic void watch_anchor();
    longint first, last, record;
    int bursts;
    watching = 1'b0;
    watch_result(first, last, bursts);
    record = watch_record();
    report(first >= 0 && record > first, $sformatf(
           "run without an abort: first result burst at %0d, record AW at %0d", first, record));
    anchor_first  = first - longint'(sweep_origin);
    anchor_record = record - longint'(sweep_origin);
    for (int i = 0; i < WatchClasses; i++) begin
      watch_class_steps[i]   = 0;
      watch_class_aborted[i] = 0;
    end
    $display("%s: from the doorbell, first result burst at %0d, last beat at %0d, record AW at %0d",
             test_name, anchor_first, last - longint'(sweep_origin), anchor_record);
  endfunction

  // The abort goes in the given number of cycles after the anchored first
  // result burst, negative for before it
  task automatic wait_anchor(input logic [63:0] offset);
    longint target;
    target = longint'(sweep_origin) + anchor_first + longint'(offset);
    if (anchor_first < 0 || longint'(cycle) > target) begin
      report(1'b0, $sformatf("abort offset %0d from the first result burst lies behind cycle %0d",
                             longint'(offset), cycle));
      return;
    end
    while (longint'(cycle) < target) @(posedge clk);
  endtask

  // The record must be OK where it was issued before the abort, and ABORTED
  // where the abort came more than status_margin cycles before it. The step
  // is counted by where the abort met the store.
  function automatic void watch_check(input logic [63:0] status_margin);
    longint first, last, record, abort_at;
    int bursts, kind;
    logic [7:0] status;
    string where;
    watching = 1'b0;
    abort_at = longint'(watch_abort_cycle);
    report(watch_aws.size() == watch_ws.size(), $sformatf(
           "%0d write addresses and %0d W bursts in the step", watch_aws.size(), watch_ws.size()));
    watch_result(first, last, bursts);
    record = watch_record();
    status = u_mem.read_byte(watch_slot + 6);
    if (record < 0) begin
      report(1'b0, $sformatf("no record write to %h", watch_slot));
      return;
    end
    if (record < abort_at) begin
      report(status == RecordOk, $sformatf(
             "record issued %0d cycles before the abort has status %0d", abort_at - record, status));
    end else if (abort_at + longint'(status_margin) < record) begin
      report(status == RecordAborted, $sformatf(
             "record issued %0d cycles after the abort has status %0d", record - abort_at, status));
    end
    if (bursts == 0) kind = 0;
    else if (abort_at < first) kind = 1;
    else if (abort_at <= last) kind = 2;
    else if (abort_at < record) kind = 3;
    else kind = 4;
    watch_class_steps[kind]++;
    if (status == RecordAborted) watch_class_aborted[kind]++;
    where = bursts == 0 ? "no result write" : $sformatf(
        "first result burst %0d, last beat %0d, %0d bursts", first - abort_at, last - abort_at, bursts);
    $display("%s: step %0d: abort at doorbell + %0d, %s, record AW %0d, status %0d", test_name,
             step_label, abort_at - longint'(sweep_origin), where, record - abort_at, status);
  endfunction

  // Each class of the mask must have had a step
  function automatic void watch_tally(input logic [63:0] mask);
    string names[WatchClasses] = '{
        "no result write",
        "before the first result burst",
        "during the store",
        "after the last result beat",
        "after the record"
    };
    for (int i = 0; i < WatchClasses; i++) begin
      $display("%s: abort %s: %0d steps, %0d ABORTED", test_name, names[i], watch_class_steps[i],
               watch_class_aborted[i]);
      if (mask[i]) begin
        report(watch_class_steps[i] > 0, $sformatf("no abort landed %s", names[i]));
      end
    end
  endfunction

  // Descriptor fetches in AR order, for the ring order and arbitration checks
  logic [63:0] fetch_log[$];
  longint unsigned fetch_cycles[$];
  longint unsigned fetch_reference = 0;
  int fetch_mark = 0;
  bit fetch_logging = 1'b0;

  always @(posedge clk) begin
    if (rst_n && fetch_logging && axi_arvalid && axi_arready && axi_arid == AxiIdWidth'(RdIdRing)) begin
      fetch_log.push_back(64'(axi_araddr));
      fetch_cycles.push_back(cycle);
    end
  end

  // Queue of each logged fetch by its ring, with the fetches of each queue in ring
  // order from the given slots, then the weighted round robin over the runs from
  // the mark on, once every queue has its doorbell. A run is cut short only by its
  // queue running dry, and the grant then goes to the next queue in order that
  // still has descriptors. The run under way at the mark is skipped, and the last
  // run is not followed by another.
  function automatic void fetch_check(input logic [63:0] base, input logic [63:0] stride,
                                      input logic [63:0] weights, input logic [63:0] jobs,
                                      input logic [63:0] first_slots);
    int queue_of[$];
    int fetched[NumQueues];
    int remaining[NumQueues];
    int ring_log;
    int errors_before;
    int index;
    errors_before = failed;
    ring_log = int'(weights[39:32]);
    for (int q = 0; q < NumQueues; q++) begin
      fetched[q]   = 0;
      remaining[q] = int'(jobs[16*q+:16]);
    end
    foreach (fetch_log[i]) begin
      logic [63:0] offset;
      int q;
      int slot;
      offset = fetch_log[i] - base;
      if (fetch_log[i] < base || offset >= stride * NumQueues) begin
        report(1'b0, $sformatf("descriptor fetch at %h outside the rings", fetch_log[i]));
        return;
      end
      q = int'(offset / stride);
      slot = int'((offset % stride) / DescBytes);
      if (slot != (int'(first_slots[16*q+:16]) + fetched[q]) % (1 << ring_log)) begin
        report(1'b0, $sformatf(
               "fetch %0d of queue %0d from slot %0d, expected slot %0d",
               fetched[q],
               q,
               slot,
               (int'(first_slots[16*q+:16]) + fetched[q]) % (1 << ring_log)
               ));
      end
      fetched[q]++;
      queue_of.push_back(q);
    end
    for (int q = 0; q < NumQueues; q++) begin
      report(fetched[q] == remaining[q], $sformatf(
             "queue %0d: %0d descriptor fetches, expected %0d", q, fetched[q], remaining[q]));
    end

    // Fetches before the mark and the run under way at the mark
    index = 0;
    while (index < queue_of.size() &&
           (index < fetch_mark || queue_of[index] == queue_of[fetch_mark])) begin
      remaining[queue_of[index]]--;
      index++;
    end
    while (index < queue_of.size()) begin
      int q, length, next, others;
      q = queue_of[index];
      length = 0;
      while (index < queue_of.size() && queue_of[index] == q) begin
        remaining[q]--;
        length++;
        index++;
      end
      if (index == queue_of.size()) break;
      others = 0;
      for (int other = 0; other < NumQueues; other++) begin
        if (other != q && remaining[other] > 0) others++;
      end
      next = -1;
      for (int step = 1; step <= NumQueues; step++) begin
        if (next < 0 && remaining[(q+step)%NumQueues] > 0) next = (q + step) % NumQueues;
      end
      if (others > 0 && remaining[q] > 0 && length != int'(weights[8*q+:8])) begin
        report(
            1'b0, $sformatf(
            "queue %0d held the grant for %0d acceptances, weight %0d", q, length, weights[8*q+:8]
            ));
      end
      if (remaining[q] == 0 && length > int'(weights[8*q+:8])) begin
        report(
            1'b0, $sformatf(
            "queue %0d held the grant for %0d acceptances, weight %0d", q, length, weights[8*q+:8]
            ));
      end
      if (queue_of[index] != next) begin
        report(1'b0, $sformatf(
               "grant went from queue %0d to %0d, expected %0d", q, queue_of[index], next));
      end
    end
    report(failed == errors_before, $sformatf(
           "%0d fetches in weighted round robin order", queue_of.size()));
  endfunction

  // The first fetch of a queue that got its doorbell at the mark, while another
  // queue held the grant alone. The holder was eligible throughout, so its runs
  // are exactly its weight long from its first fetch in the log, and the newcomer
  // must come right after the run under way at the mark. The job table was full
  // at the mark, so every acceptance before it shows in the log.
  function automatic void fetch_bound(input logic [63:0] holder, input logic [63:0] newcomer,
                                      input logic [63:0] weight, input logic [63:0] base,
                                      input logic [63:0] stride);
    int before_mark;
    int before_first;
    int first;
    before_mark = 0;
    before_first = 0;
    first = -1;
    foreach (fetch_log[i]) begin
      int q;
      q = int'((fetch_log[i] - base) / stride);
      if (first < 0 && q == int'(newcomer)) first = i;
      if (q == int'(holder) && first < 0) before_first++;
      if (q == int'(holder) && i < fetch_mark) before_mark++;
      if (q == int'(newcomer) && i < fetch_mark) begin
        report(1'b0, $sformatf("queue %0d fetched before its doorbell", newcomer));
        return;
      end
    end
    if (first < 0) begin
      report(1'b0, $sformatf("queue %0d never fetched", newcomer));
      return;
    end
    report(
        before_first % int'(weight) == 0 && before_first >= before_mark &&
               before_first <= before_mark / int'(weight) * int'(weight) + int'(weight),
        $sformatf(
        "queue %0d first fetched after %0d fetches of queue %0d (weight %0d), %0d of them before its doorbell",
        newcomer,
        before_first,
        holder,
        weight,
        before_mark
        ));
    $display("%s: queue %0d first fetched after %0d fetches of queue %0d, %0d before its doorbell",
             test_name, newcomer, before_first, holder, before_mark);
  endfunction

  // Cycles from the first logged fetch to fetch a. Mode 0 keeps them as the
  // reference, and mode 1 must not take longer.
  function automatic void fetch_span(input logic [63:0] count, input logic [63:0] mode);
    longint unsigned span;
    int last;
    last = int'(count) - 1;
    if (last < 0 || fetch_cycles.size() <= last) begin
      report(1'b0, $sformatf("%0d fetches logged, %0d expected", fetch_cycles.size(), count));
      return;
    end
    span = fetch_cycles[last] - fetch_cycles[0];
    $display("%s: %0d fetches in %0d cycles", test_name, count, span + 1);
    if (mode == 0) begin
      fetch_reference = span;
    end else begin
      report(
          span <= fetch_reference, $sformatf(
          "%0d fetches took %0d cycles, %0d in the reference", count, span + 1, fetch_reference + 1
          ));
    end
  endfunction

  // A sweep that moves a register write over an event in steps of one cycle.
  // Each step tells whether the write took hold first, and once a step has
  // seen the event first, every later step must too.
  int event_first = 0;
  int write_first = 0;
  int sweep_unordered = 0;
  int quiet_fetches = 0;
  bit last_write_first = 1'b0;

  function automatic void sweep_step(input bit write_before);
    last_write_first = write_before;
    if (write_before) begin
      if (event_first > 0) sweep_unordered++;
      write_first++;
    end else begin
      event_first++;
    end
  endfunction

  // Tallies whether a descriptor was fetched since the log was cleared, then no
  // fetch may follow for the given cycles. The fetch is the swept write's own
  // when fetched_by_write is set, and the event that it races otherwise.
  task automatic fetch_quiet(input logic [63:0] cycles, input bit fetched_by_write);
    quiet_fetches = fetch_log.size();
    sweep_step((fetch_log.size() != 0) == fetched_by_write);
    fetch_mark = fetch_log.size();
    repeat (int'(cycles)) @(posedge clk);
    report(fetch_log.size() == fetch_mark, $sformatf(
           "%0d descriptor fetches after acceptance had stopped", fetch_log.size() - fetch_mark));
  endtask

  // Where the outcome is the same either way, the sweep is told apart at the
  // ports: the first register write and the first record response after the
  // mark. Steps closer than the margin count for neither side, as the write
  // takes hold a few cycles after its handshake.
  bit order_marked = 1'b0;
  longint unsigned order_write_cycle = 0;
  longint unsigned order_response_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && order_marked) begin
      if (order_write_cycle == 0 && axil_awvalid && axil_awready) order_write_cycle = cycle;
      if (order_response_cycle == 0 && axi_bvalid && axi_bready &&
          axi_bid == AxiIdWidth'(WrIdCompletion)) begin
        order_response_cycle = cycle;
      end
    end
  end

  function automatic void sweep_order(input logic [63:0] margin);
    order_marked = 1'b0;
    if (order_write_cycle == 0 || order_response_cycle == 0) begin
      report(1'b0, $sformatf(
             "no register write (cycle %0d) or record response (cycle %0d) after the mark",
             order_write_cycle,
             order_response_cycle
             ));
      return;
    end
    $display("%s: write at cycle %0d, record response at cycle %0d", test_name, order_write_cycle,
             order_response_cycle);
    if (order_write_cycle + margin <= order_response_cycle) sweep_step(1'b1);
    else if (order_write_cycle >= order_response_cycle + margin) sweep_step(1'b0);
  endfunction

  // A read and a write of one register presented in the same cycle. The read
  // must return the value from before the write or from after it.
  task automatic access_same(input logic [63:0] addr, input logic [63:0] value,
                             input logic [63:0] old_value, input logic [63:0] new_value,
                             input logic [63:0] mask);
    logic [1:0] read_resp, write_resp;
    logic [31:0] data, masked;
    int unsigned saved_delay;
    saved_delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    fork
      u_axil.read32(AxilAddrWidth'(addr), data, read_resp);
      u_axil.write32(AxilAddrWidth'(addr), value[31:0], write_resp);
    join
    u_axil.max_delay = saved_delay;
    masked = data & mask[31:0];
    report((masked == old_value[31:0] || masked == new_value[31:0]) && read_resp == AxiRespOkay,
           $sformatf(
           "read %h beside a write of it: %h response %0d, expected %h or %h under mask %h",
           addr,
           data,
           read_resp,
           old_value[31:0],
           new_value[31:0],
           mask[31:0]
           ));
    report(write_resp == AxiRespOkay, $sformatf(
           "write %h beside a read of it: response %0d", addr, write_resp));
    if (old_value[31:0] != new_value[31:0]) begin
      $display("%s: read of %h served %s the write", test_name, addr,
               masked == old_value[31:0] ? "before" : "after");
    end
  endtask

  // The run under way at the mark must be one of two lengths
  function automatic void fetch_run(input logic [63:0] base, input logic [63:0] stride,
                                    input logic [63:0] first_length,
                                    input logic [63:0] second_length);
    int q, start, stop;
    if (fetch_mark >= fetch_log.size()) begin
      report(1'b0, "no descriptor fetch after the mark");
      return;
    end
    q = int'((fetch_log[fetch_mark] - base) / stride);
    start = fetch_mark;
    stop = fetch_mark;
    while (start > 0 && int'((fetch_log[start-1] - base) / stride) == q) start--;
    while (stop + 1 < fetch_log.size() && int'((fetch_log[stop+1] - base) / stride) == q) stop++;
    report(stop - start + 1 == int'(first_length) || stop - start + 1 == int'(second_length),
           $sformatf(
           "run of queue %0d under way at the mark took %0d acceptances, expected %0d or %0d",
           q,
           stop - start + 1,
           first_length,
           second_length
           ));
    $display("%s: run of queue %0d under way at the mark took %0d acceptances", test_name, q,
             stop - start + 1);
  endfunction

  // Until the log holds the given number of fetches from one queue's ring
  task automatic fetch_wait(input logic [63:0] base, input logic [63:0] stride,
                            input logic [63:0] queue, input logic [63:0] count,
                            input logic [63:0] timeout);
    longint unsigned waited = 0;
    int fetched = 0;
    int seen = 0;
    while (waited < timeout) begin
      while (seen < fetch_log.size()) begin
        if (fetch_log[seen] >= base && (fetch_log[seen] - base) / stride == queue) fetched++;
        seen++;
      end
      if (fetched >= int'(count)) break;
      @(posedge clk);
      waited++;
    end
    report(fetched >= int'(count), $sformatf(
           "%0d descriptor fetches of queue %0d within %0d cycles, expected %0d",
           fetched,
           queue,
           timeout,
           count
           ));
  endtask

  // The bound on the wait of a queue that became eligible at the mark: before
  // its first fetch, every other queue gets at most its own weight of
  // acceptances. The mark must be placed where no other queue can be accepted
  // between it and the newcomer's eligibility, for example while the job table
  // is full and the newcomer's doorbell is the first register write after it.
  function automatic void fetch_within(input logic [63:0] base, input logic [63:0] stride,
                                       input logic [63:0] newcomer, input logic [63:0] weights);
    int accepted[NumQueues];
    int first;
    first = -1;
    for (int q = 0; q < NumQueues; q++) accepted[q] = 0;
    for (int i = fetch_mark; i < fetch_log.size() && first < 0; i++) begin
      int q;
      q = int'((fetch_log[i] - base) / stride);
      if (fetch_log[i] < base || q >= NumQueues) begin
        report(1'b0, $sformatf("descriptor fetch at %h outside the rings", fetch_log[i]));
        return;
      end
      if (q == int'(newcomer)) first = i;
      else accepted[q]++;
    end
    if (first < 0) begin
      report(1'b0, $sformatf("queue %0d not fetched after the mark", newcomer));
      return;
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (q == int'(newcomer)) continue;
      report(accepted[q] <= int'(weights[8*q+:8]), $sformatf(
             "queue %0d got %0d acceptances while queue %0d waited eligible, weight %0d",
             q,
             accepted[q],
             newcomer,
             weights[8*q+:8]
             ));
    end
    $display("%s: queue %0d first fetched after %0d, %0d, %0d and %0d fetches of queues 0 to 3",
             test_name, newcomer, accepted[0], accepted[1], accepted[2], accepted[3]);
  endfunction

  // AW and W (mode bit 0) and AR (mode bit 1) presented while the reset is low
  // and dropped before it rises, so the engine must accept and answer none of
  // them, which the AXI4-Lite manager checks. A read and a write follow in the
  // first cycle after the reset (address and value in d and e).
  task automatic reset_held(input logic [63:0] a, input logic [63:0] write,
                            input logic [63:0] read_addr, input logic [63:0] first_read,
                            input logic [63:0] first_write);
    logic [1:0] read_resp, write_resp;
    logic [31:0] data;
    int unsigned saved_delay;
    saved_delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    u_axil.hold_in_reset = 1'b1;
    u_axil.present(a[0], AxilAddrWidth'(write[31:0]), write[63:32], a[1],
                   AxilAddrWidth'(read_addr[31:0]));
    repeat (int'(a[15:8])) @(posedge clk);
    @(negedge clk);
    u_axil.drop();
    u_axil.hold_in_reset = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    fork
      u_axil.read32(AxilAddrWidth'(first_read[31:0]), data, read_resp);
      u_axil.write32(AxilAddrWidth'(first_write[31:0]), first_write[63:32], write_resp);
    join
    u_axil.max_delay = saved_delay;
    report(data == first_read[63:32] && read_resp == AxiRespOkay, $sformatf(
           "first read after a reset with requests held: %h response %0d, expected %h",
           data,
           read_resp,
           first_read[63:32]
           ));
    report(write_resp == AxiRespOkay, $sformatf(
           "first write after a reset with requests held: response %0d", write_resp));
  endtask

  // A register access left open by a reset: mode and reset length in a, the open
  // access's address and data in b, then a read and a write presented in the
  // first cycle after the reset (address and value in c and d). No response may
  // follow for the open access, so the read must return its own register.
  task automatic lite_reset(input logic [63:0] a, input logic [63:0] b, input logic [63:0] c,
                            input logic [63:0] d);
    logic [1:0] read_resp, write_resp;
    logic [31:0] data;
    bit address_done, data_done, response;
    int unsigned saved_delay;
    saved_delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    u_axil.partial(int'(a[7:0]), AxilAddrWidth'(b[31:0]), b[63:32], address_done, data_done,
                   response);
    $display("%s: open access mode %0d at %h: address %0b, data %0b, response %0b", test_name,
             a[7:0], b[31:0], address_done, data_done, response);
    // The reset must meet the access in the state its mode stands for
    case (a[7:0])
      2, 3:
      report(response, $sformatf("open access mode %0d: no response before the reset", a[7:0]));
      4: report(address_done && data_done, "open access mode 4: AW and W not accepted");
      5: report(address_done, "open access mode 5: AR not accepted");
      default: ;
    endcase
    u_axil.drop();
    reset(64'(a[15:8]));
    fork
      u_axil.read32(AxilAddrWidth'(c[31:0]), data, read_resp);
      u_axil.write32(AxilAddrWidth'(d[31:0]), d[63:32], write_resp);
    join
    u_axil.max_delay = saved_delay;
    report(data == c[63:32] && read_resp == AxiRespOkay, $sformatf(
           "first read after reset of %h: %h response %0d, expected %h",
           c[31:0],
           data,
           read_resp,
           c[63:32]
           ));
    report(write_resp == AxiRespOkay, $sformatf("first write after reset response %0d", write_resp
           ));
    repeat (50) @(posedge clk);
  endtask

  // A record's B response sets an IRQ_STATUS bit of the watched queue, either
  // the bit itself or by the state it enters. The bit's enable is the only one
  // set, so irq_o must be high in some cycle after the response, whether or
  // not a clear met the setting.
  int irq_queue = -1;
  bit irq_pending = 1'b0;
  int irq_ends_set = 0;
  int irq_ends_clear = 0;
  int irq_unordered = 0;

  always @(posedge clk) begin
    if (rst_n && irq_queue >= 0) begin
      if (irq_pending && irq[irq_queue]) irq_pending = 1'b0;
      if (axi_bvalid && axi_bready && axi_bid == AxiIdWidth'(WrIdCompletion)) irq_pending = 1'b1;
    end
  end

  task automatic irq_seen(input logic [63:0] cycles, input logic [63:0] addr,
                          input logic [63:0] mask);
    logic [31:0] data;
    repeat (int'(cycles)) @(posedge clk);
    report(!irq_pending, $sformatf(
           "irq_o[%0d] stayed low after a record's response that set its bit", irq_queue));
    irq_pending = 1'b0;
    read_reg(addr, data);
    // The sweep steps the clear one cycle later each time, so once a clear has
    // come after the setting every later one must too
    if ((data & mask[31:0]) != 0) begin
      if (irq_ends_clear > 0) irq_unordered++;
      irq_ends_set++;
      report(irq[irq_queue], $sformatf("IRQ_STATUS %h with irq_o[%0d] low", data, irq_queue));
    end else begin
      irq_ends_clear++;
    end
  endtask

  // A read and a write issued together, which the subordinate must serve one at a time
  task automatic access_pair(input logic [63:0] read_addr, input logic [63:0] expected,
                             input logic [63:0] write_addr, input logic [63:0] value);
    logic [1:0] read_resp, write_resp;
    logic [31:0] data;
    fork
      u_axil.read32(AxilAddrWidth'(read_addr), data, read_resp);
      u_axil.write32(AxilAddrWidth'(write_addr), value[31:0], write_resp);
    join
    report(data == expected[31:0] && read_resp == AxiRespOkay, $sformatf(
           "read %h beside a write: %h response %0d, expected %h",
           read_addr,
           data,
           read_resp,
           expected[31:0]
           ));
    report(write_resp == AxiRespOkay, $sformatf(
           "write %h beside a read: response %0d", write_addr, write_resp));
  endtask

  // The engine must leave nothing outstanding once the commands are done
  task automatic wait_quiet();
    longint unsigned waited = 0;
    while (!u_monitor.idle() && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    report(u_monitor.idle(), $sformatf("bus not quiet at the end: %s", u_monitor.open_summary()));
  endtask

  function automatic void arm();
    armed = 1'b1;
    doorbell_cycle = 0;
    record_cycle = 0;
    phase_count = 0;
    phase_first = 0;
    phase_last = 0;
    operand_beats = 0;
    operand_first = 0;
    operand_last = 0;
    read_beats = 0;
    read_beats_window = 0;
    reads_in_flight = 0;
    reads_in_flight_window = 0;
    operand_bursts = 0;
    read_stalls = 0;
    read_stalls_window = 0;
    result_bursts = 0;
    result_first = 0;
    result_last = 0;
    write_beats = 0;
    write_beats_window = 0;
    write_ids.delete();
    for (int i = 0; i < PerfRegions; i++) set_region(i, 0, 0);
  endfunction

  function automatic void set_region(input int region, input logic [63:0] base,
                                     input logic [63:0] bytes);
    region_base[region]   = base;
    region_bytes[region]  = bytes;
    region_reads[region]  = 0;
    region_writes[region] = 0;
    region_first[region]  = 0;
    region_last[region]   = 0;
  endfunction

  function automatic string name_of(input logic [63:0] low, input logic [63:0] high);
    string name = "";
    for (int i = 0; i < 16; i++) begin
      logic [7:0] c;
      c = i < 8 ? low[8*i+:8] : high[8*(i-8)+:8];
      if (c != 0) name = {name, string'(c)};
    end
    return name;
  endfunction

  // Prints one perf line and counts a missed target as a failure. A second
  // figure, where given, is printed beside the target and not checked.
  function automatic void perf(input logic [63:0] kind, input string name,
                               input logic [63:0] target, input logic [63:0] figure);
    longint unsigned span;
    real fraction;
    case (perf_e'(kind[7:0]))
      PerfDoorbellToRecord: begin
        span = record_cycle - doorbell_cycle;
        $display("perf: %s cycles=%0d target=%0d", name, span, target);
        report(record_cycle > doorbell_cycle && doorbell_cycle != 0 && span <= target, $sformatf(
               "%s took %0d cycles, target %0d", name, span, target));
      end
      PerfComputePhases: begin
        span = phase_last - phase_first + 1;
        if (figure != 0) begin
          $display("perf: %s cycles=%0d busy=%0d target=%0d literal=%0d", name, span, phase_count,
                   target, figure);
        end else begin
          $display("perf: %s cycles=%0d busy=%0d target=%0d", name, span, phase_count, target);
        end
        report(phase_count != 0 && span <= target, $sformatf(
               "%s took %0d cycles, target %0d", name, span, target));
      end
      PerfReadEfficiency: begin
        span = operand_last - operand_first + 1;
        fraction = real'(read_beats_window) / real'(span);
        $display(
            "perf: %s efficiency=%0.3f beats=%0d bursts=%0d cycles=%0d reads_in_flight=%0.1f rready_low=%0d target=%0.2f",
            name, fraction, read_beats_window, operand_bursts, span,
            real'(reads_in_flight_window) / real'(span), read_stalls_window,
            real'(target) / 1000.0);
        report(operand_first != 0 && fraction * 1000.0 >= real'(target), $sformatf(
               "%s read efficiency %0.3f", name, fraction));
      end
      PerfStoreEfficiency: begin
        span = result_last - result_first + 1;
        fraction = real'(write_beats_window) / real'(span);
        $display("perf: %s w_busy=%0.3f beats=%0d cycles=%0d target=%0.2f", name, fraction,
                 write_beats_window, span, real'(target) / 1000.0);
        report(result_first != 0 && fraction * 1000.0 >= real'(target), $sformatf(
               "%s store efficiency %0.3f", name, fraction));
      end
      // A large job has no cycle target. The plan's estimate, where given,
      // is printed beside the figures, and only the measurement is checked.
      PerfLargeJob: begin
        span = record_cycle - doorbell_cycle;
        fraction = span == 0 ? 0.0 : real'(read_beats) / real'(span);
        if (target != 0) begin
          $display(
              "perf: %s cycles=%0d estimate=%0d read_beats=%0d write_beats=%0d r_busy=%0.3f w_busy=%0.3f",
              name, span, target, read_beats, write_beats, fraction,
              span == 0 ? 0.0 : real'(write_beats) / real'(span));
        end else begin
          $display("perf: %s cycles=%0d read_beats=%0d write_beats=%0d r_busy=%0.3f w_busy=%0.3f",
                   name, span, read_beats, write_beats, fraction,
                   span == 0 ? 0.0 : real'(write_beats) / real'(span));
        end
        for (int i = 0; i < PerfRegions; i++) begin
          longint unsigned region_span;
          if (region_bytes[i] == 0 || region_reads[i] + region_writes[i] == 0) continue;
          region_span = region_last[i] - region_first[i] + 1;
          $display("perf: %s %s reads=%0d writes=%0d from=%0d to=%0d r_busy=%0.3f w_busy=%0.3f",
                   name, region_name(i), region_reads[i], region_writes[i],
                   region_first[i] - doorbell_cycle, region_last[i] - doorbell_cycle,
                   real'(region_reads[i]) / real'(region_span),
                   real'(region_writes[i]) / real'(region_span));
        end
        report(record_cycle > doorbell_cycle && doorbell_cycle != 0, $sformatf(
               "%s: no doorbell and record to time", name));
      end
      default: report(1'b0, $sformatf("unknown measurement %0d", kind));
    endcase
  endfunction

  task automatic write_reg(input logic [63:0] addr, input logic [63:0] data);
    logic [1:0] resp;
    u_axil.write32(AxilAddrWidth'(addr), data[31:0], resp);
    if (resp != AxiRespOkay) report(1'b0, $sformatf("write %h response %0d", addr, resp));
  endtask

  task automatic read_reg(input logic [63:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_axil.read32(AxilAddrWidth'(addr), data, resp);
    if (resp != AxiRespOkay) report(1'b0, $sformatf("read %h response %0d", addr, resp));
  endtask

  function automatic void check_memory(input logic [63:0] addr, input logic [63:0] offset,
                                       input logic [63:0] length);
    int mismatches = 0;
    for (longint unsigned i = 0; i < length; i++) begin
      logic [7:0] actual;
      actual = u_mem.read_byte(addr + i);
      if (actual !== stage[StageIndexWidth'(offset+i)]) begin
        if (mismatches < 8) begin
          $display("  byte %h: expected %h, got %h", addr + i, stage[StageIndexWidth'(offset+i)],
                   actual);
        end
        mismatches++;
      end
    end
    report(mismatches == 0, $sformatf("%0d of %0d bytes differ at %h", mismatches, length, addr));
  endfunction

  // Two memory ranges of the same length must hold the same bytes
  function automatic void compare_memory(input logic [63:0] addr, input logic [63:0] other,
                                         input logic [63:0] length);
    int mismatches = 0;
    for (longint unsigned i = 0; i < length; i++) begin
      logic [7:0] actual, expected;
      actual   = u_mem.read_byte(addr + i);
      expected = u_mem.read_byte(other + i);
      if (actual !== expected) begin
        if (mismatches < 8) begin
          $display("  byte %h: expected %h (from %h), got %h", addr + i, expected, other + i,
                   actual);
        end
        mismatches++;
      end
    end
    report(mismatches == 0, $sformatf(
           "%0d of %0d bytes at %h differ from %h", mismatches, length, addr, other));
  endfunction

  // Every byte must hold either of two staged values
  function automatic void check_either(input logic [63:0] addr, input logic [63:0] first,
                                       input logic [63:0] second, input logic [63:0] length);
    int mismatches = 0;
    for (longint unsigned i = 0; i < length; i++) begin
      logic [7:0] actual;
      actual = u_mem.read_byte(addr + i);
      if (actual !== stage[StageIndexWidth'(first+i)] &&
          actual !== stage[StageIndexWidth'(second+i)]) begin
        if (mismatches < 8) begin
          $display("  byte %h: expected %h or %h, got %h", addr + i,
                   stage[StageIndexWidth'(first+i)], stage[StageIndexWidth'(second+i)], actual);
        end
        mismatches++;
      end
    end
    report(mismatches == 0, $sformatf(
           "%0d of %0d bytes at %h hold neither value", mismatches, length, addr));
  endfunction

  task automatic configure(input logic [63:0] key, input logic [63:0] value);
    // A pattern starts its period again whenever one is set
    if (key >= 14 && key <= 19) u_mem.pattern_start = u_mem.now;
    case (key)
      0: u_mem.rd_latency = int'(value);
      1: u_mem.rd_jitter = int'(value);
      2: u_mem.ar_stall = int'(value);
      3: u_mem.aw_stall = int'(value);
      4: u_mem.w_stall = int'(value);
      5: u_mem.r_gap = int'(value);
      6: u_mem.b_gap = int'(value);
      7: u_mem.b_latency = int'(value);
      8: u_mem.commit_at_b = value[0];
      9: u_mem.interleave = value[0];
      10: u_axil.max_delay = int'(value);
      11: u_axil.write_strobe = value[3:0];
      12: u_mem.b_jitter = int'(value);
      13: u_mem.oldest_first = value[0];
      14: u_mem.w_period = int'(value);
      15: u_mem.w_hold = int'(value);
      16: u_mem.b_period = int'(value);
      17: u_mem.b_hold = int'(value);
      18: u_mem.r_period = int'(value);
      19: u_mem.r_hold = int'(value);
      default: report(1'b0, $sformatf("unknown setting %0d", key));
    endcase
  endtask

  task automatic flip(input logic [63:0] spm, input logic [63:0] bank, input logic [63:0] addr,
                      input logic [63:0] lane, input logic [63:0] bit_index);
`ifdef MK_BACKDOOR
    if (spm == 0)
      tb_top.dut.g_spm[0].u_spm.flip_bit(int'(bank), int'(addr), int'(lane), int'(bit_index));
    else tb_top.dut.g_spm[1].u_spm.flip_bit(int'(bank), int'(addr), int'(lane), int'(bit_index));
`else
    report(1'b0, "scratchpad backdoor needs MK_BACKDOOR");
`endif
  endtask

  // Asserts reset at once and releases it after a clock edge
  task automatic reset(input logic [63:0] cycles);
    reset_cycle = cycle;
    reset_reads_open = u_monitor.reads_open;
    reset_writes_open = u_monitor.writes_open;
    reset_w_open = u_monitor.w_beats != 0;
    rst_n <= 1'b0;
    repeat (int'(cycles)) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic logic [31:0] memory_word(input logic [63:0] addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = u_mem.read_byte(addr + 64'(i));
    return value;
  endfunction

  // Every scratchpad word of both scratchpads, one or two bits each
  task automatic flip_all(input logic [63:0] first_bit, input logic [63:0] second_bit);
    for (int spm = 0; spm < 2; spm++) begin
      u_cover.ecc_injected(spm, second_bit != first_bit);
      for (int bank = 0; bank < SpmBanks; bank++) begin
        for (int addr = 0; addr < BuildSpmWords; addr++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            flip(64'(spm), 64'(bank), 64'(addr), 64'(lane), first_bit);
            if (second_bit != first_bit)
              flip(64'(spm), 64'(bank), 64'(addr), 64'(lane), second_bit);
          end
        end
      end
    end
  endtask

  task automatic run_commands();
    int pc = 0;
    forever begin
      cmd_e op;
      logic [63:0] a, b, c, d, e;
      logic [31:0] data;
      op = cmd_e'(commands[pc][7:0]);
      a  = commands[pc+1];
      b  = commands[pc+2];
      c  = commands[pc+3];
      d  = commands[pc+4];
      e  = commands[pc+5];
      pc += CmdWords;
      if (skip_count > 0 && op != CmdEnd) begin
        skip_count--;
        continue;
      end
      case (op)
        CmdEnd: return;
        CmdWrite: write_reg(a, b);
        CmdRead: begin
          read_reg(a, data);
          report((data & c[31:0]) == b[31:0], $sformatf(
                 "register %h read %h, expected %h under mask %h", a, data, b, c));
        end
        CmdPoll: begin
          do read_reg(a, data); while ((data & c[31:0]) != b[31:0]);
          report(1'b1, "");
        end
        CmdPollAtLeast: begin
          do read_reg(a, data); while ((data & c[31:0]) < b[31:0]);
          report(1'b1, "");
        end
        CmdLoad:
        for (longint unsigned i = 0; i < c; i++)
        u_mem.write_byte(a + i, stage[StageIndexWidth'(b+i)]);
        CmdCheck: check_memory(a, b, c);
        CmdAllow: u_mem.allow(a, b);
        CmdAllowClear: u_mem.allow_clear();
        CmdReadAllow: u_mem.read_allow(a, b);
        CmdWatch: watch_start(a, b, c);
        CmdWatchAbort: watch_abort_cycle = lite_aw_cycle;
        CmdWatchAnchor: watch_anchor();
        CmdWaitAnchor: wait_anchor(a);
        CmdWatchCheck: watch_check(a);
        CmdWatchTally: watch_tally(a);
        CmdStopClear: u_stop.clear();
        CmdStopRange: u_stop.add_range(a, b, c, d, e);
        CmdStopAbort: u_stop.arm_abort();
        CmdStopCheck: begin
          int errors_before;
          errors_before = u_stop.errors;
          u_stop.check(a, test_name);
          report(u_stop.errors == errors_before, "bursts after the stop within the bound");
        end
        CmdOverlap: begin
          if (a[0]) begin
            report(overlap_beats >= b, $sformatf(
                   "%0d operand beats while a result write was open, expected at least %0d",
                   overlap_beats,
                   b
                   ));
            report(overlap_compute >= c, $sformatf(
                   "%0d compute cycles while a result write was open, expected at least %0d",
                   overlap_compute,
                   c
                   ));
            report(overlap_load >= d, $sformatf(
                   "%0d operand beats in the compute state, expected at least %0d", overlap_load, d
                   ));
            $display("%s: %0d operand beats and %0d compute cycles while a result write was open",
                     test_name, overlap_beats, overlap_compute);
            $display("%s: %0d operand beats in the compute state", test_name, overlap_load);
          end
          overlap_beats   = 0;
          overlap_compute = 0;
          overlap_load    = 0;
        end
        CmdReadMix: begin
          if (a[0]) begin
            report(interleaved_beats >= b && reads_peak >= int'(c), $sformatf(
                   "%0d interleaved R beats and %0d reads outstanding, expected %0d and %0d",
                   interleaved_beats,
                   reads_peak,
                   b,
                   c
                   ));
            $display("%s: %0d R beats inside a burst of another ID, at most %0d reads outstanding",
                     test_name, interleaved_beats, reads_peak);
          end
          interleaved_beats = 0;
          reads_peak = 0;
        end
        CmdErrorRange: u_mem.add_error(a, b, int'(c));
        CmdErrorClear: u_mem.clear_errors();
        CmdWait: repeat (int'(a)) @(posedge clk);
        CmdConfig: configure(a, b);
        CmdReset: reset(a);
        CmdIrqExpect: begin
          repeat (2) @(posedge clk);
          report(irq == a[NumQueues-1:0], $sformatf("irq_o %b, expected %b", irq, a[3:0]));
        end
        CmdWaitTraffic: begin
          longint unsigned waited = 0;
          while ((u_mem.reads_outstanding < int'(a) || u_mem.writes_outstanding < int'(b)) &&
                 waited < c) begin
            @(posedge clk);
            waited++;
          end
          report(waited < c, $sformatf("no %0d reads and %0d writes outstanding together", a, b));
        end
        CmdResetAccess: begin
          logic [1:0] read_resp, write_resp;
          int unsigned saved_delay;
          saved_delay = u_axil.max_delay;
          u_axil.max_delay = 0;
          reset(a);
          fork
            u_axil.read32(AxilAddrWidth'(b), data, read_resp);
            u_axil.write32(AxilAddrWidth'(d), e[31:0], write_resp);
          join
          u_axil.max_delay = saved_delay;
          report(data == c[31:0] && read_resp == AxiRespOkay, $sformatf(
                 "first read after reset %h response %0d", data, read_resp));
          report(write_resp == AxiRespOkay, $sformatf(
                 "first write after reset response %0d", write_resp));
        end
        CmdFlip: flip(a, b, c, d, e);
        CmdBudget: budget = a;
        CmdReadAtLeast: begin
          read_reg(a, data);
          report((data & c[31:0]) >= b[31:0], $sformatf(
                 "register %h read %h, expected at least %h under mask %h", a, data, b, c));
        end
        CmdMemAtLeast: begin
          data = memory_word(a);
          report(data >= b[31:0], $sformatf("memory %h holds %h, expected at least %h", a, data, b
                 ));
        end
        CmdSkipUnless: skip_count = u_mem.read_byte(a) != b[7:0] ? 1 : 0;
        CmdSkipUnlessReg: begin
          read_reg(a, data);
          skip_count = (data & c[31:0]) != b[31:0] ? int'(d) : 0;
        end
        CmdSweep: sweep(a, b, c);
        CmdStep: begin
          step_label = longint'(a);
          if (b != 0) budget = 64'(u_watchdog.cycles_q) + b;
        end
        CmdBusIdle:
        report(bus_valids == 0, $sformatf(
               "%0d cycles with an AXI4 request or W beat valid since the reset", bus_valids));
        CmdArm: arm();
        CmdWaitBeats: begin
          longint unsigned waited = 0;
          while (operand_beats < a && waited < b) begin
            @(posedge clk);
            waited++;
          end
          report(waited < b, $sformatf("%0d of %0d operand beats arrived", operand_beats, a));
          repeat (int'(c)) @(posedge clk);
        end
        CmdFlipAll: flip_all(a, b);
        CmdPerf: perf(a, name_of(b, c), d, e);
        CmdPerfRegion: set_region(int'(a), b, c);
        // Until a beat in one of the regions of mask a
        CmdWaitRegion: begin
          longint unsigned waited = 0;
          while (waited < b) begin
            if (region_used(a)) break;
            @(posedge clk);
            waited++;
          end
          report(waited < b, $sformatf("no beat in the regions of mask %0h", a));
        end
        CmdByteIn: begin
          logic [7:0] value;
          value = u_mem.read_byte(a);
          report(value == b[7:0] || value == c[7:0], $sformatf(
                 "memory %h holds %h, expected %h or %h", a, value, b[7:0], c[7:0]));
        end
        CmdNoStore:
        report(result_bursts == 0, $sformatf("%0d result bursts before this point", result_bursts));
        CmdWaitCompute: begin
          longint unsigned waited = 0;
          while (phase_count < a && waited < b) begin
            @(posedge clk);
            waited++;
          end
          report(waited < b, $sformatf("%0d of %0d compute cycles reached", phase_count, a));
        end
        CmdInCompute:
        report(dut.u_seq.comp_active && phase_count >= a, $sformatf(
               "compute state %0b after %0d compute cycles, expected high after at least %0d",
               dut.u_seq.comp_active,
               phase_count,
               a
               ));
        CmdWordIn: begin
          data = memory_word(a);
          report(data == b[31:0] || data == c[31:0], $sformatf(
                 "memory %h holds %h, expected %h or %h", a, data, b[31:0], c[31:0]));
        end
        CmdWaitStore: begin
          longint unsigned waited = 0;
          while (result_bursts < a && waited < b) begin
            @(posedge clk);
            waited++;
          end
          report(waited < b, $sformatf("%0d of %0d result bursts issued", result_bursts, a));
        end
        CmdWaitRecord: begin
          longint unsigned waited = 0;
          while (records_in_flight == 0 && waited < a) begin
            @(posedge clk);
            waited++;
          end
          report(waited < a, "no record write outstanding");
        end
        CmdCompare: compare_memory(a, b, c);
        CmdCheckEither: check_either(a, b, c, d);
        CmdFetchLog: begin
          if (a == 1) fetch_log.delete();
          if (a == 1) fetch_cycles.delete();
          if (a == 1) fetch_mark = 0;
          if (a == 2) fetch_mark = fetch_log.size();
          fetch_logging = a != 0;
        end
        CmdFetchCheck: fetch_check(a, b, c, d, e);
        CmdAccessPair: access_pair(a, b, c, d);
        CmdFetchBound: fetch_bound(a, b, c, d, e);
        CmdLiteReset: lite_reset(a, b, c, d);
        CmdIrqWatch: begin
          irq_queue   = int'(a);
          irq_pending = 1'b0;
        end
        CmdIrqSeen: irq_seen(a, b, c);
        CmdFetchSpan: fetch_span(a, b);
        CmdFetchQuiet: fetch_quiet(a, b[0]);
        CmdFetchRun: fetch_run(a, b, c, d);
        CmdFetchWait: fetch_wait(a, b, c, d, e);
        CmdFetchWithin: fetch_within(a, b, c, d);
        CmdSkipUnlessFetched:
        skip_count = (b[0] ? quiet_fetches >= int'(a) : quiet_fetches < int'(a)) ? 1 : 0;
        CmdSweepTally: begin
          report(event_first > 0 && write_first > 0 && sweep_unordered == 0, $sformatf(
                 "write before the event %0d times, after it %0d times, %0d out of order",
                 write_first,
                 event_first,
                 sweep_unordered
                 ));
          $display("%s: write took hold first %0d times, event came first %0d times", test_name,
                   write_first, event_first);
          event_first = 0;
          write_first = 0;
          sweep_unordered = 0;
        end
        CmdSweepRead: begin
          read_reg(a, data);
          sweep_step((data & c[31:0]) == b[31:0]);
        end
        CmdResetHeld: reset_held(a, b, c, d, e);
        CmdOrderMark: begin
          order_write_cycle = 0;
          order_response_cycle = 0;
          order_marked = 1'b1;
        end
        CmdSweepOrder: sweep_order(a);
        CmdSkipUnlessStep: skip_count = last_write_first != a[0] ? 1 : 0;
        CmdAccessSame: access_same(a, b, c, d, e);
        CmdIrqTally: begin
          // The sweep must have met the setting from both sides
          report(irq_ends_set > 0 && irq_ends_clear > 0 && irq_unordered == 0, $sformatf(
                 "clear before or at the setting %0d times, after it %0d times, %0d out of order",
                 irq_ends_set,
                 irq_ends_clear,
                 irq_unordered
                 ));
          $display("%s: bit ended set %0d times, cleared %0d times", test_name, irq_ends_set,
                   irq_ends_clear);
          irq_ends_set   = 0;
          irq_ends_clear = 0;
          irq_unordered  = 0;
        end
        default: begin
          report(1'b0, $sformatf("unknown command %0d", op));
          return;
        end
      endcase
    end
  endtask

  function automatic bit readable(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  initial begin
    automatic string vectors;
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "int_mul_256_ones";
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "vectors";
    void'($value$plusargs("budget=%d", budget));
    foreach (commands[i]) commands[i] = '0;
    foreach (stage[i]) stage[i] = '0;
    $display("tb_top: test %s, seed %0d", test_name, seed);
    if (!readable(
            {vectors, "/", test_name, "/cmd.hex"}
        ) || !readable(
            {vectors, "/", test_name, "/stage.hex"}
        )) begin
      report(1'b0, "vector files missing");
      summary();
    end
    $readmemh({vectors, "/", test_name, "/cmd.hex"}, commands);
    $readmemh({vectors, "/", test_name, "/stage.hex"}, stage);

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_commands();
    repeat (10) @(posedge clk);
    wait_quiet();
    summary();
  end

endmodule
