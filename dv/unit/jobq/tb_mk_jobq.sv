// Unit testbench of mk_jobq with models of the host, the DMA and the sequencer

`include "mk_assert.svh"

module tb_mk_jobq
  import mk_pkg::*;
();

  localparam longint unsigned SqRegion = 64'h0000_0010_0000_0000;
  localparam longint unsigned CqRegion = 64'h0000_0080_0000_0000;
  localparam int unsigned TimeoutCycles = 20000;

  typedef struct {
    logic [15:0] sq_index;
    logic [31:0] tag;
    logic [7:0]  status;
    logic [31:0] ecc_count;
    bit          may_abort;
    bit          must_abort;
  } expect_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned due;
  } read_t;

  typedef struct {
    longint unsigned addr;
    cpl_t            data;
    longint unsigned due;
  } write_t;

  typedef struct {
    job_t            job;
    longint unsigned due;
    bit              aborted;
  } seq_entry_t;

  // Clock and reset
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // Device under test
  logic      [AxilAddrWidth-1:0]      awaddr;
  logic                               awvalid;
  logic                               awready;
  logic      [AxilDataWidth-1:0]      wdata;
  logic                               wvalid;
  logic                               wready;
  logic      [              1:0]      bresp;
  logic                               bvalid;
  logic                               bready;
  logic      [AxilAddrWidth-1:0]      araddr;
  logic                               arvalid;
  logic                               arready;
  logic      [AxilDataWidth-1:0]      rdata;
  logic      [              1:0]      rresp;
  logic                               rvalid;
  logic                               rready;
  logic                               desc_req_valid;
  logic                               desc_req_ready;
  logic      [             63:0]      desc_req_addr;
  logic                               desc_rsp_valid;
  desc_t                              desc_rsp_data;
  logic                               desc_rsp_error;
  logic                               cpl_req_valid;
  logic                               cpl_req_ready;
  logic      [             63:0]      cpl_req_addr;
  cpl_t                               cpl_req_data;
  logic                               cpl_rsp_valid;
  logic                               cpl_rsp_error;
  logic                               job_valid;
  job_t                               job;
  logic                               done_valid;
  logic                               done_ready;
  job_done_t                          done;
  logic      [    NumQueues-1:0]      abort;
  logic      [              1:0][4:0] ecc_corrected;
  logic      [    NumQueues-1:0]      irq;

  mk_jobq dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i   (awaddr),
      .s_axil_awprot_i   (3'b000),
      .s_axil_awvalid_i  (awvalid),
      .s_axil_awready_o  (awready),
      .s_axil_wdata_i    (wdata),
      .s_axil_wstrb_i    (4'hF),
      .s_axil_wvalid_i   (wvalid),
      .s_axil_wready_o   (wready),
      .s_axil_bresp_o    (bresp),
      .s_axil_bvalid_o   (bvalid),
      .s_axil_bready_i   (bready),
      .s_axil_araddr_i   (araddr),
      .s_axil_arprot_i   (3'b000),
      .s_axil_arvalid_i  (arvalid),
      .s_axil_arready_o  (arready),
      .s_axil_rdata_o    (rdata),
      .s_axil_rresp_o    (rresp),
      .s_axil_rvalid_o   (rvalid),
      .s_axil_rready_i   (rready),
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
      .abort_o         (abort),
      .ecc_corrected_i (ecc_corrected),
      .irq_o           (irq)
  );

  // Scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned records_checked = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("jobq: %s", what);
    end
  endfunction

  // Reset is quiet on the AXI4-Lite port
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      check(1'b0, "AXI4-Lite active in reset");
    end
  end

  // Memory
  desc_t       desc_mem            [longint unsigned];
  cpl_t        cpl_mem             [longint unsigned];
  bit          desc_error_at       [longint unsigned];
  bit          cpl_error_at        [longint unsigned];

  // Knobs of the models
  int unsigned desc_ready_pct = 80;
  bit          desc_hold = 1'b0;
  int unsigned desc_latency = 8;
  int unsigned cpl_ready_pct = 80;
  int unsigned cpl_latency = 12;
  int unsigned cpl_delay = 0;
  bit          cpl_early = 1'b0;
  int unsigned seq_latency = 10;
  // While seq_hold is set, the sequencer finishes only seq_credit more jobs
  bit          seq_hold = 1'b0;
  int unsigned seq_credit = 0;
  int unsigned done_ready_seen = 0;

  function automatic int unsigned queue_of(input longint unsigned addr);
    return int'((addr >> 32) & 3);
  endfunction

  function automatic longint unsigned sq_base(input int unsigned q);
    return SqRegion + (longint'(q) << 32);
  endfunction

  function automatic longint unsigned cq_base(input int unsigned q);
    return CqRegion + (longint'(q) << 32);
  endfunction

  // DMA model: descriptor reads
  read_t       reads [$];
  int unsigned grants[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      desc_rsp_error <= 1'b0;
      reads.delete();
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        read_t request;
        request.addr = desc_req_addr;
        request.due  = now + 1 + $urandom_range(desc_latency);
        reads.push_back(request);
        grants.push_back(queue_of(desc_req_addr));
      end
      desc_req_ready <= !desc_hold && ($urandom_range(99) < desc_ready_pct);
      desc_rsp_valid <= 1'b0;
      if (reads.size() > 0 && now >= reads[0].due) begin
        read_t request;
        request = reads.pop_front();
        desc_rsp_valid <= 1'b1;
        desc_rsp_error <= desc_error_at.exists(request.addr);
        desc_rsp_data  <= desc_mem.exists(request.addr) ? desc_mem[request.addr] : '0;
      end
    end
  end

  // DMA model: record writes, written to memory before the B response
  write_t                      writes            [$];
  logic                        cpl_valid_prev;
  logic        [NumQueues-1:0] abort_prev;
  int unsigned                 strict_aborts = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_req_ready <= 1'b0;
      cpl_rsp_valid <= 1'b0;
      cpl_rsp_error <= 1'b0;
      writes.delete();
      cpl_valid_prev <= 1'b0;
      abort_prev <= '0;
    end else begin
      // A record chosen while its queue's abort was already high reports ABORTED
      if (cpl_req_valid && !cpl_valid_prev && abort_prev[queue_of(cpl_req_addr)]) begin
        check(cpl_req_data.status != StOk, "record chosen during an abort reports OK");
        strict_aborts++;
      end
      cpl_valid_prev <= cpl_req_valid && !cpl_req_ready;
      abort_prev <= abort;
      if (cpl_req_valid && cpl_req_ready) begin
        write_t request;
        request.addr = cpl_req_addr;
        request.data = cpl_req_data;
        request.due  = now + 1 + cpl_delay + $urandom_range(cpl_latency);
        writes.push_back(request);
        // The record can land in memory long before its response
        if (cpl_early && !cpl_error_at.exists(request.addr)) begin
          cpl_mem[request.addr] = request.data;
        end
      end
      cpl_req_ready <= ($urandom_range(99) < cpl_ready_pct);
      cpl_rsp_valid <= 1'b0;
      if (writes.size() > 0 && now >= writes[0].due) begin
        write_t request;
        request = writes.pop_front();
        cpl_rsp_valid <= 1'b1;
        cpl_rsp_error <= cpl_error_at.exists(request.addr);
        if (!cpl_error_at.exists(request.addr)) begin
          cpl_mem[request.addr] = request.data;
        end
      end
    end
  end

  // Sequencer model
  seq_entry_t seq[$];
  expect_t expected[NumQueues][$];
  int unsigned handed[NumQueues];
  int unsigned next_index[NumQueues];
  int unsigned ring_size[NumQueues];
  bit abort_test[NumQueues];
  bit presenting;
  logic [7:0] error_status[5] = '{StBadOpcode, StBadLength, StReadError, StEccError, StWriteError};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      presenting = 1'b0;
      seq.delete();
    end else begin
      if (done_valid && done_ready) begin
        expect_t entry;
        int unsigned q;
        q                = done.queue;
        entry.sq_index   = done.sq_index;
        entry.tag        = done.tag;
        entry.status     = done.status;
        entry.ecc_count  = done.ecc_count;
        entry.may_abort  = abort_test[q] || abort[q];
        entry.must_abort = abort[q] && (done.status == StOk);
        expected[q].push_back(entry);
        handed[q]++;
        void'(seq.pop_front());
        presenting = 1'b0;
        done_ready_seen++;
      end
      if (job_valid) begin
        seq_entry_t  entry;
        int unsigned q;
        q = job.queue;
        check(job.sq_index == 16'(next_index[q]), $sformatf(
              "queue %0d job index %0d, want %0d", q, job.sq_index, next_index[q]));
        next_index[q] = (next_index[q] + 1) % ring_size[q];
        if (!job.desc_error && !job.fetch_aborted) begin
          check(job.desc == desc_mem[sq_base(q)+64*job.sq_index], $sformatf(
                "queue %0d job %0d descriptor differs", q, job.sq_index));
        end
        check(!job.desc_error || desc_error_at.exists(sq_base(q) + 64 * job.sq_index),
              "unexpected descriptor error");
        entry.job = job;
        entry.due = now + 1 + $urandom_range(seq_latency);
        entry.aborted = 1'b0;
        seq.push_back(entry);
      end
      check(seq.size() <= JobSlots, "sequencer holds more than JobSlots jobs");
      foreach (seq[i]) begin
        if (abort[seq[i].job.queue]) begin
          seq[i].aborted = 1'b1;
        end
      end
      if (!presenting && seq.size() > 0 && now >= seq[0].due && (!seq_hold || seq_credit > 0)) begin
        job_done_t result;
        job_t head;
        if (seq_hold) begin
          seq_credit--;
        end
        head = seq[0].job;
        result.queue = head.queue;
        result.sq_index = head.sq_index;
        result.ecc_count = 32'($urandom_range(3));
        if (head.desc_error || head.fetch_aborted) begin
          result.tag = '0;
          result.irq = 1'b1;
          result.status = head.desc_error ? StDescError : StAborted;
        end else begin
          result.tag = head.desc.tag;
          result.irq = head.desc.flags[DescFlagIrq];
          result.status = ($urandom_range(9) == 0) ? status_e'(error_status[$urandom_range(4)]) :
              StOk;
          if (seq[0].aborted && result.status == StOk) begin
            result.status = StAborted;
          end
        end
        done       <= result;
        done_valid <= 1'b1;
        presenting = 1'b1;
      end else if (done_valid && done_ready) begin
        done_valid <= 1'b0;
      end
    end
  end

  // AXI4-Lite host
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    awaddr  <= addr;
    wdata   <= data;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!(awvalid && awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == AxiRespOkay, "write response not OKAY");
    bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rresp == AxiRespOkay, "read response not OKAY");
    data = rdata;
    rready <= 1'b0;
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    check(value == want, $sformatf("%s at 0x%03x reads 0x%08x, want 0x%08x", what, addr, value, want
          ));
  endtask

  function automatic logic [11:0] qreg(input int unsigned q, input logic [5:0] offset);
    return QueueBase + 12'(q << QueueStrideLog2) + 12'(offset);
  endfunction

  // Host side of the rings
  int unsigned sq_tail  [NumQueues];
  int unsigned cq_seen  [NumQueues];
  bit          cq_phase [NumQueues];
  int unsigned submitted[NumQueues];

  task automatic setup_queue(input int unsigned q, input int unsigned sq_log,
                             input int unsigned cq_log, input int unsigned weight);
    logic [31:0] status;
    reg_read(qreg(q, QregStatus), status);
    if (status[1:0] == QueueRunning) begin
      reg_write(qreg(q, QregControl), 32'h0);
      wait_state(q, QueueIdle);
    end
    reg_write(qreg(q, QregSqBaseLo), 32'(sq_base(q)));
    reg_write(qreg(q, QregSqBaseHi), 32'(sq_base(q) >> 32));
    reg_write(qreg(q, QregSqSize), sq_log);
    reg_write(qreg(q, QregCqBaseLo), 32'(cq_base(q)));
    reg_write(qreg(q, QregCqBaseHi), 32'(cq_base(q) >> 32));
    reg_write(qreg(q, QregCqSize), cq_log);
    ring_size[q]  = 1 << sq_log;
    next_index[q] = 0;
    sq_tail[q]    = 0;
    cq_seen[q]    = 0;
    cq_phase[q]   = 1'b1;
    reg_write(qreg(q, QregControl), 32'(((weight - 1) << 8) | 1));
  endtask

  function automatic void add_descriptor(input int unsigned q, input bit irq_flag);
    desc_t descriptor;
    descriptor                         = '0;
    descriptor.opcode                  = 8'(OpNttForward);
    descriptor.flags                   = {7'b0, irq_flag};
    descriptor.log_n                   = 8'd10;
    descriptor.tag                     = $urandom();
    descriptor.a_addr                  = {$urandom(), $urandom()};
    descriptor.r_addr                  = {$urandom(), $urandom()};
    descriptor.a_len                   = 32'h2000;
    desc_mem[sq_base(q)+64*sq_tail[q]] = descriptor;
    sq_tail[q]                         = (sq_tail[q] + 1) % ring_size[q];
    submitted[q]++;
  endfunction

  task automatic submit(input int unsigned q, input int unsigned count,
                        input bit ring_doorbell = 1);
    for (int unsigned i = 0; i < count; i++) begin
      add_descriptor(q, 1'($urandom()));
    end
    if (ring_doorbell) begin
      reg_write(qreg(q, QregSqTail), sq_tail[q]);
    end
  endtask

  // Read CQ_TAIL and check every new record against the sequencer's results
  task automatic collect(input int unsigned q, input bit consume = 1);
    logic [31:0] tail;
    int unsigned size;
    reg_read(qreg(q, QregCqTail), tail);
    reg_read(qreg(q, QregCqSize), size);
    size = 1 << size;
    while (cq_seen[q] != int'(tail[15:0])) begin
      longint unsigned addr;
      cpl_t record;
      expect_t want;
      addr = cq_base(q) + 16 * cq_seen[q];
      check(cpl_mem.exists(addr), $sformatf("queue %0d record %0d not in memory", q, cq_seen[q]));
      check(expected[q].size() > 0, $sformatf("queue %0d record %0d unexpected", q, cq_seen[q]));
      if (cpl_mem.exists(addr) && expected[q].size() > 0) begin
        record = cpl_mem[addr];
        want   = expected[q].pop_front();
        check(
            record.sq_index == want.sq_index && record.tag == want.tag
              && record.ecc_count == want.ecc_count && record.phase == cq_phase[q]
              && record.flags_rsvd == '0 && record.reserved == '0
              && ((record.status == want.status && !want.must_abort)
               || (want.may_abort && want.status == StOk && record.status == StAborted)),
            $sformatf(
            "queue %0d record %0d: index %0d tag %08x status %0d phase %0b",
            q,
            cq_seen[q],
            record.sq_index,
            record.tag,
            record.status,
            record.phase
            ));
        cpl_mem.delete(addr);
        records_checked++;
      end
      cq_seen[q] = (cq_seen[q] + 1) % size;
      if (cq_seen[q] == 0) begin
        cq_phase[q] = !cq_phase[q];
      end
    end
    check(tail[16] == cq_phase[q], $sformatf("queue %0d CQ_TAIL phase", q));
    if (consume) begin
      reg_write(qreg(q, QregCqHead), tail[15:0]);
    end
  endtask

  // Wait until every submitted job of the queues in mask has its record
  task automatic drain(input logic [NumQueues-1:0] mask, input bit consume = 1);
    int unsigned cycles;
    bit busy;
    cycles = 0;
    do begin
      busy = 1'b0;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (mask[q]) begin
          collect(q, consume);
          if (handed[q] != submitted[q] || expected[q].size() != 0) begin
            busy = 1'b1;
          end
        end
      end
      cycles++;
    end while (busy && cycles < TimeoutCycles / 10);
    check(!busy, $sformatf("queues %b did not drain", mask));
  endtask

  task automatic wait_state(input int unsigned q, input queue_state_e state);
    logic [31:0] value;
    int unsigned tries;
    tries = 0;
    do begin
      reg_read(qreg(q, QregStatus), value);
      tries++;
    end while (value[1:0] != state && tries < 2000);
    check(value[1:0] == state, $sformatf("queue %0d state %0d, want %0d", q, value[1:0], state));
  endtask

  // Models state across a reset of the unit
  task automatic apply_reset(input int unsigned cycles);
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int unsigned q = 0; q < NumQueues; q++) begin
      expected[q].delete();
      handed[q] = 0;
      submitted[q] = 0;
      next_index[q] = 0;
      ring_size[q] = 1;
      abort_test[q] = 1'b0;
    end
    cpl_mem.delete();
    grants.delete();
    rst_n <= 1'b1;
  endtask

  // Weighted round robin as the interface describes it
  task automatic check_grants(input int unsigned count[NumQueues],
                              input int unsigned weight[NumQueues]);
    int unsigned remaining[NumQueues];
    int unsigned holder;
    int unsigned held;
    bit ok;
    ok = (grants.size() > 0);
    remaining = count;
    if (ok) begin
      holder = grants[0];
      held   = 1;
      remaining[holder]--;
      for (int i = 1; i < grants.size(); i++) begin
        if (!(remaining[holder] > 0 && held < weight[holder])) begin
          for (int step = 1; step <= NumQueues; step++) begin
            if (remaining[(holder+step)%NumQueues] > 0) begin
              holder = (holder + step) % NumQueues;
              held   = 0;
              break;
            end
          end
        end
        if (grants[i] != holder) begin
          ok = 1'b0;
          $display("jobq: grant %0d went to queue %0d, want %0d", i, grants[i], holder);
          break;
        end
        held++;
        remaining[holder]--;
      end
    end
    if (!ok) begin
      $display("jobq: weights %p counts %p grants %p", weight, count, grants);
    end
    check(ok, "grant sequence differs from the weighted round robin");
  endtask

  // Tests
  logic [31:0] value;

  task automatic test_reset_values();
    reg_expect(RegId, BlockId, "ID");
    reg_expect(RegVersion, BlockVersion, "VERSION");
    reg_expect(RegCapability, 32'h0004_1012, "CAPABILITY");
    reg_expect(RegEccCount, 0, "ECC_COUNT");
    reg_expect(12'h010, 0, "unmapped");
    reg_expect(12'h200, 0, "unmapped");
    reg_expect(12'hFFC, 0, "unmapped");
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned offset = 0; offset < 64; offset += 4) begin
        reg_expect(qreg(q, 6'(offset)), 0, $sformatf("queue %0d reset", q));
      end
    end
    check(irq == '0 && abort == '0, "irq or abort after reset");
  endtask

  task automatic test_access_types();
    int unsigned q;
    q = 3;
    reg_write(qreg(q, QregSqBaseLo), 32'hFFFF_FFFF);
    reg_expect(qreg(q, QregSqBaseLo), 32'hFFFF_FFC0, "SQ_BASE_LO");
    reg_write(qreg(q, QregSqBaseHi), 32'h1234_5678);
    reg_expect(qreg(q, QregSqBaseHi), 32'h1234_5678, "SQ_BASE_HI");
    reg_write(qreg(q, QregSqSize), 32'hFFFF_FFF3);
    reg_expect(qreg(q, QregSqSize), 32'h3, "SQ_SIZE");
    reg_write(qreg(q, QregCqBaseLo), 32'hFFFF_FFFF);
    reg_expect(qreg(q, QregCqBaseLo), 32'hFFFF_FFF0, "CQ_BASE_LO");
    reg_write(qreg(q, QregCqBaseHi), 32'h9ABC_DEF0);
    reg_expect(qreg(q, QregCqBaseHi), 32'h9ABC_DEF0, "CQ_BASE_HI");
    reg_write(qreg(q, QregCqSize), 32'h2);
    reg_expect(qreg(q, QregCqSize), 32'h2, "CQ_SIZE");
    reg_expect(qreg(q, QregCqTail), 32'h1_0000, "CQ_TAIL after CQ programming");
    reg_write(qreg(q, QregSqTail), 32'd8);
    reg_expect(qreg(q, QregSqTail), 0, "SQ_TAIL beyond the ring");
    reg_write(qreg(q, QregSqTail), 32'd5);
    reg_expect(qreg(q, QregSqTail), 5, "SQ_TAIL");
    reg_write(qreg(q, QregCqHead), 32'd4);
    reg_expect(qreg(q, QregCqHead), 0, "CQ_HEAD beyond the ring");
    reg_write(qreg(q, QregCqHead), 32'd3);
    reg_expect(qreg(q, QregCqHead), 3, "CQ_HEAD");
    reg_write(qreg(q, QregSqSize), 32'h3);
    reg_expect(qreg(q, QregSqTail), 0, "SQ_TAIL after SQ_SIZE");
    reg_write(qreg(q, QregCqSize), 32'h2);
    reg_expect(qreg(q, QregCqHead), 0, "CQ_HEAD after CQ_SIZE");
    reg_write(qreg(q, QregSqHead), 32'hFFFF);
    reg_write(qreg(q, QregCqTail), 32'hFFFF);
    reg_write(qreg(q, QregStatus), 32'hFFFF);
    reg_write(qreg(q, QregCplError), 32'hFFFF);
    reg_write(RegId, 0);
    reg_expect(qreg(q, QregSqHead), 0, "SQ_HEAD is read-only");
    reg_expect(qreg(q, QregCqTail), 32'h1_0000, "CQ_TAIL is read-only");
    reg_expect(qreg(q, QregStatus), 0, "STATUS is read-only");
    reg_expect(qreg(q, QregCplError), 0, "CPL_ERROR is read-only");
    reg_expect(RegId, BlockId, "ID is read-only");
    reg_write(qreg(q, QregIrqEnable), 32'hFFFF_FFFF);
    reg_expect(qreg(q, QregIrqEnable), 32'h7, "IRQ_ENABLE");
    reg_write(qreg(q, QregIrqEnable), 0);
    reg_write(qreg(q, QregControl), 32'hFFFF_FF00);
    reg_expect(qreg(q, QregControl), 32'h0F00, "CONTROL weight");

    // Enable needs both sizes
    reg_write(qreg(2, QregCqSize), 32'h4);
    reg_write(qreg(2, QregControl), 32'h1);
    reg_expect(qreg(2, QregControl), 0, "ENABLE with SQ_SIZE 0");
    reg_expect(qreg(2, QregStatus), 0, "IDLE with SQ_SIZE 0");

    // Abort of an idle queue stops it at once
    reg_write(qreg(q, QregAbort), 32'h1);
    reg_expect(qreg(q, QregAbort), 0, "ABORT reads zero");
    reg_expect(qreg(q, QregStatus), 32'(QueueStopped), "STOPPED after ABORT");
    reg_expect(qreg(q, QregIrqStatus), 32'h2, "IRQ_STATUS.STOPPED");
    check(abort[q] == 1'b0, "abort level after STOPPED");
    reg_write(qreg(q, QregIrqStatus), 32'h2);
    reg_expect(qreg(q, QregIrqStatus), 0, "IRQ_STATUS write one to clear");

    // Corrected error count
    @(posedge clk);
    ecc_corrected <= '{5'd16, 5'd3};
    repeat (10) @(posedge clk);
    ecc_corrected <= '{5'd0, 5'd0};
    @(posedge clk);
    reg_expect(RegEccCount, 190, "ECC_COUNT");
    reg_write(RegEccCount, 32'h1234);
    reg_expect(RegEccCount, 0, "ECC_COUNT after write");
  endtask

  task automatic test_single_queue();
    int unsigned q;
    q = 0;
    cq_error_free();
    setup_queue(q, 3, 2, 1);
    reg_write(qreg(q, QregIrqEnable), 32'h1);
    // More jobs than either ring holds, so both wrap and the phase flips
    for (int round = 0; round < 6; round++) begin
      submit(q, 1 + $urandom_range(5));
      drain(4'b0001);
    end
    reg_expect(qreg(q, QregSqHead), sq_tail[q], "SQ_HEAD after the jobs");
    reg_read(qreg(q, QregIrqStatus), value);
    check(value[IrqBitCompletion], "IRQ_STATUS.COMPLETION after jobs with IRQ");

    // The interrupt follows IRQ_STATUS and IRQ_ENABLE
    repeat (2) @(posedge clk);
    check(irq[q] == 1'b1, "irq_o with COMPLETION enabled");
    reg_write(qreg(q, QregIrqStatus), 32'h1);
    repeat (2) @(posedge clk);
    check(irq[q] == 1'b0, "irq_o after clear");

    // An interrupt only shows once the record is in memory
    add_descriptor(q, 1'b1);
    reg_write(qreg(q, QregSqTail), sq_tail[q]);
    begin
      int unsigned cycles;
      cycles = 0;
      while (!irq[q] && cycles < 2000) begin
        @(posedge clk);
        cycles++;
      end
      check(irq[q] && cpl_mem.exists(cq_base(q) + 16 * cq_seen[q]),
            "record in memory when the interrupt rises");
    end
    drain(4'b0001);
    reg_write(qreg(q, QregIrqStatus), 32'h7);

    // Clearing ENABLE: nothing more is fetched, accepted jobs finish
    submit(q, 3);
    reg_write(qreg(q, QregControl), 32'h0);
    repeat (200) @(posedge clk);
    wait_state(q, QueueIdle);
    reg_read(qreg(q, QregSqHead), value);
    begin
      int unsigned fetched;
      fetched = handed[q] - (submitted[q] - 3);
      check(value == (sq_tail[q] + ring_size[q] - 3 + fetched) % ring_size[q],
            "SQ_HEAD after ENABLE cleared");
      submitted[q] -= 3 - fetched;
      drain(4'b0001);
      submitted[q] += 3 - fetched;
    end
    reg_write(qreg(q, QregControl), 32'h1);
    drain(4'b0001);
  endtask

  task automatic cq_error_free();
    cpl_error_at.delete();
    desc_error_at.delete();
  endtask

  task automatic test_round_robin();
    int unsigned count [NumQueues];
    int unsigned weight[NumQueues];
    for (int round = 0; round < 4; round++) begin
      desc_hold   = 1'b1;
      seq_latency = 3;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        weight[q] = 1 + $urandom_range(round == 0 ? 3 : 15);
        count[q]  = (round == 3 && q == 1) ? 0 : 4 + $urandom_range(30);
        setup_queue(q, 6, 10, weight[q]);
      end
      grants.delete();
      for (int unsigned q = 0; q < NumQueues; q++) begin
        submit(q, count[q]);
      end
      desc_hold = 1'b0;
      drain(4'b1111);
      check_grants(count, weight);
      for (int unsigned q = 0; q < NumQueues; q++) begin
        reg_write(qreg(q, QregControl), 32'h0);
        wait_state(q, QueueIdle);
      end
    end
    seq_latency = 10;
  endtask

  // The holder empties while no job can be taken, which ends its run, and
  // then both queues get jobs again, one after the other. The queue that is
  // eligible first holds the grant for a new run of WEIGHT: the old holder
  // if it refills first, and otherwise the other queue, to which the grant
  // moves as soon as it is eligible.
  task automatic test_grant_resume();
    int unsigned weight [NumQueues];
    int unsigned pending[NumQueues];
    int unsigned want   [$];
    int unsigned first;
    int unsigned other;
    int unsigned leader;
    int unsigned follower;
    int unsigned holder;
    int unsigned held;
    seq_latency = 3;
    for (int round = 0; round < 4; round++) begin
      first = $urandom_range(NumQueues - 1);
      other = (first + 1 + $urandom_range(NumQueues - 2)) % NumQueues;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        weight[q]  = 1 + $urandom_range(round == 0 ? 1 : 7);
        pending[q] = 0;
      end
      setup_queue(first, 6, 10, weight[first]);
      setup_queue(other, 6, 10, weight[other]);

      // One job taken, and the held descriptor request blocks the next
      desc_hold = 1'b1;
      grants.delete();
      submit(first, 1);
      repeat (20) @(posedge clk);
      pending[first] = 1 + $urandom_range(2 * weight[first]);
      pending[other] = 1 + $urandom_range(2 * weight[other]);
      leader = (round % 2 == 0) ? other : first;
      follower = (leader == first) ? other : first;
      submit(leader, pending[leader]);
      submit(follower, pending[follower]);
      desc_hold = 1'b0;
      drain(4'(1 << first) | 4'(1 << other));

      // Model, starting with a new run of the queue that refilled first
      want.delete();
      want.push_back(first);
      holder = leader;
      held   = 0;
      while (pending[first] + pending[other] > 0) begin
        if (!(pending[holder] > 0 && held < weight[holder])) begin
          for (int unsigned step = 1; step <= NumQueues; step++) begin
            if (pending[(holder+step)%NumQueues] > 0) begin
              holder = (holder + step) % NumQueues;
              held   = 0;
              break;
            end
          end
        end
        want.push_back(holder);
        held++;
        pending[holder]--;
      end
      if (grants != want) begin
        $display("jobq: weights %p grants %p, want %p", weight, grants, want);
      end
      check(grants == want, $sformatf(
            "grants after queue %0d emptied and resumed with queue %0d", first, other));
      reg_write(qreg(first, QregControl), 32'h0);
      reg_write(qreg(other, QregControl), 32'h0);
      wait_state(first, QueueIdle);
      wait_state(other, QueueIdle);
    end
    seq_latency = 10;
  endtask

  // The holder empties its ring at each acceptance while the job table is
  // full and another queue waits, and gets one more job before a place frees.
  // Its run ends each time it empties, so the waiting queue must be accepted
  // within the holder's WEIGHT acceptances.
  task automatic test_refill_holder();
    localparam int unsigned Holder = 3;
    localparam int unsigned Waiting = 0;
    localparam int unsigned HolderWeight = 2;
    localparam int unsigned Refills = 8;
    int unsigned taken;
    int unsigned holder_taken;
    int unsigned cycles;
    seq_latency = 3;
    seq_hold = 1'b1;
    seq_credit = 0;
    setup_queue(Holder, 6, 10, HolderWeight);
    setup_queue(Waiting, 6, 10, 1);
    grants.delete();
    submit(Holder, JobSlots);
    cycles = 0;
    while (grants.size() < JobSlots && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    check(grants.size() == JobSlots, "holder's jobs not all taken");
    submit(Waiting, 4);

    // One more job for the holder, then one place in the table
    taken = JobSlots;
    holder_taken = 0;
    for (int unsigned refill = 0; refill < Refills; refill++) begin
      submit(Holder, 1);
      seq_credit = 1;
      cycles = 0;
      while (grants.size() == taken && cycles < 1000) begin
        @(posedge clk);
        cycles++;
      end
      if (grants.size() == taken || grants[taken] == Waiting) begin
        break;
      end
      taken++;
      holder_taken++;
    end
    check(grants.size() > taken && grants[taken] == Waiting, $sformatf(
          "waiting queue not taken after %0d jobs of the refilling holder, grants %p",
          holder_taken,
          grants
          ));
    check(holder_taken <= HolderWeight, $sformatf(
          "refilling holder took %0d jobs while another queue waited", holder_taken));

    seq_hold = 1'b0;
    drain(4'(1 << Holder) | 4'(1 << Waiting));
    reg_write(qreg(Holder, QregControl), 32'h0);
    reg_write(qreg(Waiting, QregControl), 32'h0);
    wait_state(Holder, QueueIdle);
    wait_state(Waiting, QueueIdle);
    seq_latency = 10;
  endtask

  task automatic test_abort();
    int unsigned q;
    int unsigned fetched_count;
    int unsigned start;
    q = 1;
    start = handed[q];
    seq_latency = 40;
    desc_latency = 20;
    cpl_latency = 80;
    setup_queue(q, 5, 4, 2);
    setup_queue(3, 5, 4, 1);
    submit(3, 10);
    submit(q, 20);
    repeat (150) @(posedge clk);
    abort_test[q] = 1'b1;
    foreach (expected[q][i]) expected[q][i].may_abort = 1'b1;
    reg_write(qreg(q, QregAbort), 32'h1);
    check(abort[q] == 1'b1, "abort level after ABORT");
    wait_state(q, QueueStopped);
    check(abort[q] == 1'b0, "abort level once STOPPED");
    reg_expect(qreg(q, QregControl), 32'h0100, "ENABLE reads zero once STOPPED");
    reg_read(qreg(q, QregIrqStatus), value);
    check(value[IrqBitStopped], "IRQ_STATUS.STOPPED");
    reg_read(qreg(q, QregSqHead), value);
    fetched_count = handed[q] - start;
    check(value == 32'(fetched_count), "SQ_HEAD equals the jobs accepted before the abort");
    submitted[q] -= 20 - fetched_count;
    drain(4'b1010);
    check(fetched_count < 20, "abort came before every job was accepted");
    abort_test[q] = 1'b0;

    // ENABLE resumes at SQ_HEAD
    submitted[q] += 20 - fetched_count;
    reg_write(qreg(q, QregControl), 32'h0101);
    drain(4'b0010);
    seq_latency  = 10;
    desc_latency = 8;
    cpl_latency  = 12;
  endtask

  task automatic test_record_error();
    int unsigned q;
    int unsigned fail_at;
    int unsigned retired;
    logic [31:0] cpl_error;
    q = 2;
    fail_at = 2;
    seq_latency = 6;
    setup_queue(q, 4, 4, 4);
    setup_queue(0, 4, 4, 4);
    cpl_error_at[cq_base(q)+16*fail_at] = 1'b1;
    submit(0, 12);
    submit(q, 12);
    wait_state(q, QueueError);
    reg_read(qreg(q, QregIrqStatus), value);
    check(value[IrqBitError], "IRQ_STATUS.ERROR");
    reg_expect(qreg(q, QregControl), 32'h0300, "ENABLE reads zero in ERROR");
    repeat (400) @(posedge clk);
    collect(q, 1'b0);
    reg_expect(qreg(q, QregCqTail), 32'h1_0000 | fail_at, "CQ_TAIL stops at the failed record");
    reg_read(qreg(q, QregCplError), cpl_error);
    check(expected[q].size() >= 1, "failed job expected");
    if (expected[q].size() >= 1) begin
      retired = expected[q].size() - 1;
      check(
          cpl_error[15:0] == expected[q][0].sq_index
            && cpl_error[23:16] == expected[q][0].status && cpl_error[31:24] == 8'(retired),
          $sformatf(
          "CPL_ERROR 0x%08x, want index %0d status %0d retired %0d",
          cpl_error,
          expected[q][0].sq_index,
          expected[q][0].status,
          retired
          ));
    end
    reg_expect(qreg(q, QregStatus), 32'(QueueError), "ERROR with no job in flight");
    drain(4'b0001);

    // Reprogramming the completion ring leaves ERROR
    expected[q].delete();
    cpl_error_at.delete();
    reg_write(qreg(q, QregCqSize), 32'h4);
    reg_expect(qreg(q, QregStatus), 32'(QueueIdle), "IDLE after CQ_SIZE");
    reg_expect(qreg(q, QregCplError), 0, "CPL_ERROR cleared");
    reg_expect(qreg(q, QregCqTail), 32'h1_0000, "CQ_TAIL after CQ_SIZE");
    cq_seen[q]  = 0;
    cq_phase[q] = 1'b1;
    reg_write(qreg(q, QregIrqStatus), 32'h7);
    reg_write(qreg(q, QregControl), 32'h0301);
    submit(q, 2);
    drain(4'b0100);
    seq_latency = 10;
  endtask

  // CQ_HEAD written past CQ_TAIL while jobs are in flight. A host that polls
  // the phase may consume a record before its write's response, which is
  // inside the occupied span. A head beyond that corrupts the ring, but the
  // jobs in flight still complete with their records and the queue goes on.
  task automatic test_head_past_tail();
    int unsigned q;
    int unsigned cycles;
    logic [31:0] tail;
    q = 0;
    cq_error_free();
    seq_latency = 3;
    cpl_delay = 300;
    cpl_early = 1'b1;
    setup_queue(q, 3, 2, 1);
    setup_queue(3, 3, 2, 1);
    submit(3, 4);
    submit(q, 2);
    reg_read(qreg(q, QregCqTail), tail);
    cycles = 0;
    while (!cpl_mem.exists(cq_base(q) + 16 * tail[15:0]) && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    reg_read(qreg(q, QregStatus), value);
    check(value[8+:JobIdxWidth+1] != 0, "a job in flight while the first record is outstanding");
    reg_expect(qreg(q, QregCqTail), tail, "CQ_TAIL before the response");
    reg_write(qreg(q, QregCqHead), (tail[15:0] + 1) % 4);
    reg_expect(qreg(q, QregCqHead), (tail[15:0] + 1) % 4, "CQ_HEAD past a record in flight");
    cpl_delay = 0;
    drain(4'b1001);

    // A head beyond every written record, with jobs in flight
    seq_latency = 200;
    submit(q, 2);
    wait_state(q, QueueRunning);
    do begin
      reg_read(qreg(q, QregStatus), value);
    end while (value[8+:JobIdxWidth+1] == 0);
    reg_read(qreg(q, QregCqTail), tail);
    reg_write(qreg(q, QregCqHead), (tail[15:0] + 2) % 4);
    reg_expect(qreg(q, QregCqHead), (tail[15:0] + 2) % 4, "CQ_HEAD beyond the records");
    submit(3, 3);
    seq_latency = 10;
    drain(4'b1001);
    submit(q, 5);
    drain(4'b0001);
    cpl_early = 1'b0;
  endtask

  task automatic test_desc_error();
    int unsigned q;
    q = 0;
    setup_queue(q, 3, 3, 1);
    reg_write(qreg(q, QregIrqStatus), 32'h7);
    desc_error_at[sq_base(q)+64*((sq_tail[q]+1)%ring_size[q])] = 1'b1;
    add_descriptor(q, 1'b0);
    add_descriptor(q, 1'b0);
    add_descriptor(q, 1'b0);
    reg_write(qreg(q, QregSqTail), sq_tail[q]);
    drain(4'b0001);
    reg_read(qreg(q, QregIrqStatus), value);
    check(value[IrqBitCompletion], "COMPLETION set by a descriptor error without the IRQ flag");
    desc_error_at.delete();
  endtask

  task automatic test_first_cycle();
    apply_reset(4);
    // rst_n rises at this edge, and the access is presented for the next cycle
    awaddr  <= qreg(1, QregIrqEnable);
    wdata   <= 32'h5;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    do @(posedge clk); while (!(awvalid && awready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    reg_expect(qreg(1, QregIrqEnable), 32'h5, "write in the first cycle after reset");
    apply_reset(3);
    araddr  <= RegId;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    check(rdata == BlockId, "read in the first cycle after reset");
    rready <= 1'b0;
  endtask

  // Stimulus
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    done = '0;
    ecc_corrected = '0;
    apply_reset(3);
    @(posedge clk);

    test_reset_values();
    test_access_types();
    apply_reset(2);
    @(posedge clk);
    test_single_queue();
    test_round_robin();
    test_grant_resume();
    test_refill_holder();
    test_abort();
    test_record_error();
    test_desc_error();
    test_head_past_tail();
    test_first_cycle();

    $display("jobq: %0d records checked in %0d cycles, %0d chosen during an abort",
             records_checked, now, strict_aborts);
    $display("jobq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(64'd10 * TimeoutCycles * 40);
    $error("jobq: timeout");
    $display("jobq: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
