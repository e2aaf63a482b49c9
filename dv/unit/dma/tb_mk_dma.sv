// Unit testbench of mk_dma with an AXI4 memory model

`timescale 1ns / 1ps

// The layout build's size (MaxLogN = 12) runs a shorter sequence of its own
module tb_mk_dma #(
    parameter int unsigned MaxLogN = 16
);
  import mk_pkg::*;

  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiIdWidth = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #0.2 rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic [AxiIdWidth-1:0] awid, arid, bid, rid;
  logic [AxiAddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  logic desc_req_valid, desc_req_ready, desc_rsp_valid, desc_rsp_error;
  logic [63:0] desc_req_addr;
  desc_t desc_rsp_data;
  logic cpl_req_valid, cpl_req_ready, cpl_rsp_valid, cpl_rsp_error;
  logic [63:0] cpl_req_addr;
  cpl_t cpl_req_data;
  logic [1:0] load_valid, load_ready, load_abort, load_done;
  load_cmd_t [1:0] load_cmd;
  load_plan_t [1:0] load_plan;
  chunk_plan_t store_runs;
  status_e [1:0] load_status;
  logic [1:0][1:0] ld_valid;
  logic [1:0] ld_ready;
  loc_t [1:0][1:0] ld_index;
  word_t [1:0][1:0] ld_data;
  logic store_valid, store_ready, store_abort, store_done;
  store_cmd_t store_cmd;
  status_e store_status;
  logic pts_issue, pts_valid, pts_ready;
  word_t pts_data;
  logic res_valid, res_ready, res_last;
  logic [511:0] res_data;
  logic [  6:0] res_bytes;

  mk_dma #(
      .AxiAddrWidth(AxiAddrWidth),
      .AxiIdWidth  (AxiIdWidth),
      .MaxLogN     (MaxLogN)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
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
      .ld_valid_o      (ld_valid),
      .ld_ready_i      (ld_ready),
      .ld_index_o      (ld_index),
      .ld_data_o       (ld_data),
      .store_valid_i   (store_valid),
      .store_ready_o   (store_ready),
      .store_cmd_i     (store_cmd),
      .store_runs_i    (store_runs),
      .store_abort_i   (store_abort),
      .store_done_o    (store_done),
      .store_status_o  (store_status),
      .pts_issue_i     (pts_issue),
      .pts_valid_i     (pts_valid),
      .pts_data_i      (pts_data),
      .pts_ready_o     (pts_ready),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_data_i      (res_data),
      .res_bytes_i     (res_bytes),
      .res_last_i      (res_last)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  // Memory, one 64-byte line per key
  logic [511:0] mem[longint unsigned];

  function automatic logic [511:0] line_init(input longint unsigned line);
    logic [511:0] v;
    for (int k = 0; k < 8; k++) begin
      v[64*k+:64] = (line * 64'h9E37_79B9_7F4A_7C15) ^ (64'(k) * 64'h0123_4567_89AB_CDEF);
    end
    return v;
  endfunction

  function automatic logic [511:0] get_line(input longint unsigned line);
    if (mem.exists(line)) return mem[line];
    return line_init(line);
  endfunction

  function automatic byte unsigned get_byte(input longint unsigned addr);
    logic [511:0] l;
    l = get_line(addr >> 6);
    return l[8*(addr%64)+:8];
  endfunction

  function automatic void set_byte(input longint unsigned addr, input byte unsigned v);
    logic [511:0] l;
    l = get_line(addr >> 6);
    l[8*(addr%64)+:8] = v;
    mem[addr>>6] = l;
  endfunction

  // Memory knobs
  int unsigned latency = 0;
  int unsigned ar_stall = 0, r_gap = 0, aw_stall = 0, w_stall = 0, b_gap = 0;
  longint unsigned read_err_lo = 0, read_err_hi = 0, write_err_lo = 0, write_err_hi = 0;

  // Operand read windows that the DUT may touch
  longint unsigned op_lo[2], op_hi[2];
  bit op_check[2];

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    logic [AxiIdWidth-1:0] id;
  } burst_t;

  burst_t rq0[$], rq1[$];
  burst_t awq[$];
  burst_t bq[$];
  bit werr_cur = 0;

  // Read address
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        b.addr = araddr;
        b.len  = arlen + 1;
        b.beat = 0;
        b.due  = cycle + latency;
        b.id   = arid;
        check(arsize == 3'd6 && arburst == 2'b01 && araddr[5:0] == 0, "AR size, burst, alignment");
        check(arlen < 16 && (araddr % 4096) + 64 * (arlen + 1) <= 4096, "AR length and 4 KiB");
        if (arid == 0) rq0.push_back(b);
        else begin
          bit in_range;
          in_range = 0;
          for (int s = 0; s < 2; s++) begin
            if (op_check[s] && araddr >= op_lo[s] && araddr + 64 * (arlen + 1) <= op_hi[s])
              in_range = 1;
          end
          check(in_range, $sformatf("operand read 0x%0h len %0d inside an operand", araddr, arlen));
          rq1.push_back(b);
        end
      end
      arready <= ($urandom_range(99) >= ar_stall);
    end
  end

  // Read data, ID 0 and ID 1 interleaved
  longint unsigned first_ar = 0, first_r = 0, last_r = 0, r_beats = 0;
  bit measuring = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        if (measuring && rid == 1) begin
          if (r_beats == 0) first_r = cycle;
          r_beats++;
          last_r = cycle;
        end
        if (rid == 0) begin
          rq0[0].beat++;
          if (rlast) void'(rq0.pop_front());
        end else begin
          rq1[0].beat++;
          if (rlast) void'(rq1.pop_front());
        end
      end
      if (!(rvalid && !rready)) begin
        bit ok0, ok1, pick1;
        ok0   = rq0.size() > 0 && rq0[0].due <= cycle;
        ok1   = rq1.size() > 0 && rq1[0].due <= cycle;
        pick1 = ok1 && (!ok0 || $urandom_range(1) == 1);
        if ((ok0 || ok1) && $urandom_range(99) >= r_gap) begin
          burst_t b;
          longint unsigned a;
          b = pick1 ? rq1[0] : rq0[0];
          a = b.addr + 64 * b.beat;
          rvalid <= 1'b1;
          rid <= b.id;
          rdata <= get_line(a >> 6);
          rresp <= (a >= read_err_lo && a < read_err_hi) ? 2'b10 : 2'b00;
          rlast <= (b.beat + 1 == b.len);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (measuring && arvalid && arready && arid == 1 && first_ar == 0) first_ar = cycle;
  end

  // Write address, data and response
  int unsigned writes_seen = 0;
  logic [511:0] wq_data[$];
  logic [63:0] wq_strb[$];
  bit wq_last[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        b.addr = awaddr;
        b.len  = awlen + 1;
        b.beat = 0;
        b.id   = awid;
        b.due  = 0;
        check(awsize == 3'd6 && awburst == 2'b01 && awaddr[5:0] == 0, "AW size, burst, alignment");
        check(awlen < 16 && (awaddr % 4096) + 64 * (awlen + 1) <= 4096, "AW length and 4 KiB");
        awq.push_back(b);
      end
      if (wvalid && wready) begin
        wq_data.push_back(wdata);
        wq_strb.push_back(wstrb);
        wq_last.push_back(wlast);
      end
      while (wq_data.size() > 0 && awq.size() > 0) begin
        longint unsigned a;
        logic [511:0] d;
        logic [63:0] st;
        bit last;
        d = wq_data.pop_front();
        st = wq_strb.pop_front();
        last = wq_last.pop_front();
        a = awq[0].addr + 64 * awq[0].beat;
        check(last == (awq[0].beat + 1 == awq[0].len), "WLAST position");
        if (a >= write_err_lo && a < write_err_hi) werr_cur = 1;
        else begin
          for (int k = 0; k < 64; k++) begin
            if (st[k]) set_byte(a + k, d[8*k+:8]);
          end
        end
        awq[0].beat++;
        if (last) begin
          burst_t b;
          b = awq.pop_front();
          b.due = cycle + latency / 2;
          b.beat = werr_cur;
          werr_cur = 0;
          bq.push_back(b);
          writes_seen++;
        end
      end
      awready <= ($urandom_range(99) >= aw_stall);
      wready  <= ($urandom_range(99) >= w_stall);
      if (!(bvalid && !bready)) begin
        if (bq.size() > 0 && bq[0].due <= cycle && $urandom_range(99) >= b_gap) begin
          burst_t b;
          b = bq.pop_front();
          bvalid <= 1'b1;
          bid <= b.id;
          bresp <= b.beat ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // Expected load words
  // The loop bounds are variables so that the checkers are not unrolled at each of their call
  // sites, which made one generated function of 600,000 lines and 4 GB to compile
  int unsigned word_lanes = Lanes;
  int unsigned point_bytes = 8;

  function automatic logic [63:0] operand_point(input load_cmd_t c, input longint unsigned n);
    logic [63:0] v = '0;
    if (8 * n < c.len) begin
      for (int k = 0; k < int'(point_bytes); k++) v[8*k+:8] = get_byte(c.addr + 8 * n + k);
    end
    return v;
  endfunction

  function automatic logic [63:0] operand_digit(input load_cmd_t c, input longint unsigned i);
    logic [63:0] v = '0;
    for (int k = 0; k < int'(c.digit_bits); k++) begin
      longint unsigned bitpos = i * c.digit_bits + k;
      if (bitpos / 8 < c.len) begin
        byte unsigned by = get_byte(c.addr + bitpos / 8);
        v[k] = by[bitpos%8];
      end
    end
    return v;
  endfunction

  // Lane l of a chunk load starts (l mod N2) segments and (l div N2) quarters past the offset
  function automatic longint unsigned chunk_lane_start(input load_plan_t p, input int l);
    int unsigned n2_count = 1 << p.chunk.split_log;
    return longint'(l % n2_count) * p.chunk.segment_stride +
        longint'(l / n2_count) * p.chunk.quarter_stride + p.chunk.offset;
  endfunction

  function automatic logic [63:0] chunk_value(input load_cmd_t c, input load_plan_t p, input int l,
                                              input longint unsigned j);
    logic [63:0] v = '0;
    longint unsigned rel = chunk_lane_start(p, l);
    if (c.is_int) begin
      for (int k = 0; k < int'(c.digit_bits); k++) begin
        longint unsigned bitpos = 8 * rel + j * c.digit_bits + k;
        if (bitpos / 8 < c.len) begin
          byte unsigned by = get_byte(c.addr + bitpos / 8);
          v[k] = by[bitpos%8];
        end
      end
    end else begin
      for (int k = 0; k < int'(point_bytes); k++) begin
        if (rel + 8 * j + k < c.len) v[8*k+:8] = get_byte(c.addr + rel + 8 * j + k);
      end
    end
    return v;
  endfunction

  // Lane runs of the schedule model, relative to the source, for the vector loads
  // Held in an object made by the first vector load, so that the existing tests see the same
  // random state as before
  class vec_lanes_c;
    bit on[2];
    longint lo[2][16];
    longint hi[2][16];
  endclass
  vec_lanes_c vec = null;

  function automatic logic [63:0] run_value(input load_cmd_t c, input longint lo, input longint hi,
                                            input longint unsigned j);
    logic [63:0] v = '0;
    if (lo < 0) return v;
    if (c.is_int) begin
      for (int k = 0; k < int'(c.digit_bits); k++) begin
        longint unsigned bitpos = 8 * lo + j * c.digit_bits + k;
        if (bitpos / 8 < hi) begin
          byte unsigned by = get_byte(c.addr + bitpos / 8);
          v[k] = by[bitpos%8];
        end
      end
    end else begin
      for (int k = 0; k < int'(point_bytes); k++) begin
        if (lo + 8 * j + k < hi) v[8*k+:8] = get_byte(c.addr + lo + 8 * j + k);
      end
    end
    return v;
  endfunction

  function automatic word_t expected_word(input load_cmd_t c, input load_plan_t p,
                                          input int unsigned j, input int s = -1);
    word_t w = '0;
    longint unsigned lane_points = 64'(1) << (c.log_n - 4);
    for (int l = 0; l < int'(word_lanes); l++) begin
      if (s >= 0 && vec != null && vec.on[s] && !p.linear) begin
        w[l] = run_value(c, vec.lo[s][l], vec.hi[s][l], j);
      end else if (p.linear) begin
        w[l] = operand_point(c, 16 * j + l);
      end else if (p.chunk.split_log != 0) begin
        w[l] = chunk_value(c, p, l, j);
      end else if (c.is_int) begin
        if (l < 8) w[l] = operand_digit(c, l * lane_points + j);
      end else begin
        w[l] = operand_point(c, l * lane_points + j);
      end
    end
    return w;
  endfunction

  // Load monitors
  bit seen[2][];
  int unsigned words_got[2];
  int unsigned ld_stall[2];
  load_cmd_t active_cmd[2];
  load_plan_t active_plan[2];
  int unsigned word_errors[2];

  for (genvar s = 0; s < 2; s++) begin : g_mon
    always @(posedge clk) begin
      if (rst_n) begin
        // A load through the datapath hands its words in order on slot 0 alone
        if (active_plan[s].datapath) begin
          check(!ld_valid[s][1], $sformatf("load %0d: slot 1 offered through the datapath", s));
        end
        if (ld_valid[s][0] && ld_ready[s]) begin
          for (int k = 0; k < 2; k++) begin
            int unsigned j;
            word_t expected;
            if (!ld_valid[s][k]) continue;
            j = ld_index[s][k];
            if (active_plan[s].datapath) begin
              check(j == words_got[s], $sformatf(
                    "load %0d: word %0d handed as word %0d", s, j, words_got[s]));
            end else begin
              check(^ld_index[s][k] == 1'(k), "slot parity");
            end
            if (j < seen[s].size()) begin
              check(!seen[s][j], $sformatf("load %0d word %0d delivered twice", s, j));
              seen[s][j] = 1;
              expected   = expected_word(active_cmd[s], active_plan[s], j, s);
              if (ld_data[s][k] !== expected) begin
                if (word_errors[s] < 4) begin
                  $display("load %0d word %0d: got %h exp %h", s, j, ld_data[s][k], expected);
                end
                word_errors[s]++;
              end
            end else check(0, "word index out of range");
            words_got[s]++;
          end
        end
        ld_ready[s] <= ($urandom_range(99) >= ld_stall[s]);
      end else begin
        ld_ready[s] <= 1'b0;
      end
    end
  end

  task automatic start_load(input int s, input load_cmd_t c, input load_plan_t p = '0);
    active_cmd[s] = c;
    active_plan[s] = p;
    seen[s] = new[1 << (c.log_n - 4)];
    words_got[s] = 0;
    word_errors[s] = 0;
    op_lo[s] = c.addr & ~64'h3f;
    op_hi[s] = (c.addr + c.len + 63) & ~64'h3f;
    op_check[s] = 1;
    @(posedge clk);
    load_cmd[s]   <= c;
    load_plan[s]  <= p;
    load_valid[s] <= 1'b1;
    do @(negedge clk); while (!(load_ready[s]));
    @(posedge clk);
    load_valid[s] <= 1'b0;
  endtask

  task automatic wait_load(input int s, input status_e exp_status, input string name);
    int unsigned n = 1 << (active_cmd[s].log_n - 4);
    do @(negedge clk); while (!(load_done[s]));
    @(posedge clk);
    op_check[s] = 0;
    if (exp_status == StOk) begin
      check(load_status[s] == StOk && words_got[s] == n && word_errors[s] == 0, $sformatf(
            "%s: status %0d words %0d of %0d, %0d wrong",
            name,
            load_status[s],
            words_got[s],
            n,
            word_errors[s]
            ));
    end else begin
      check(load_status[s] == exp_status, $sformatf(
            "%s: status %0d expected %0d", name, load_status[s], exp_status));
    end
    if (load_status[s] == exp_status && (exp_status != StOk || word_errors[s] == 0)) begin
      passed++;
      $display("%0d pass: %s", cycle, name);
    end else $display("FAIL %s", name);
  endtask

  task automatic fill_random(input longint unsigned addr, input int unsigned len);
    for (int unsigned i = 0; i < len; i++) set_byte(addr + i, 8'($urandom));
  endtask

  task automatic fill_points(input longint unsigned addr, input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      logic [63:0] v = {$urandom, $urandom};
      if (v >= Modulus) v = v - Modulus;
      for (int k = 0; k < 8; k++) set_byte(addr + 8 * i + k, v[8*k+:8]);
    end
  endtask

  function automatic load_cmd_t int_cmd(input longint unsigned addr, input int unsigned len,
                                        input int unsigned b, input int unsigned m);
    load_cmd_t c = '0;
    c.addr = addr;
    c.len = len;
    c.is_int = 1;
    c.digit_bits = 5'(b);
    c.log_n = 5'(m);
    return c;
  endfunction

  function automatic load_cmd_t point_cmd(input longint unsigned addr, input int unsigned len,
                                          input int unsigned m);
    load_cmd_t c = '0;
    c.addr  = addr;
    c.len   = len;
    c.log_n = 5'(m);
    return c;
  endfunction

  task automatic int_load(input int s, input longint unsigned addr, input int unsigned len,
                          input int unsigned b, input int unsigned m);
    fill_random(addr, len);
    start_load(s, int_cmd(addr, len, b, m));
    wait_load(s, StOk, $sformatf("int load b=%0d N=%0d len=%0d addr=%0h", b, 1 << m, len, addr));
  endtask

  task automatic point_load(input int s, input longint unsigned addr, input int unsigned count,
                            input int unsigned m);
    fill_points(addr, count);
    start_load(s, point_cmd(addr, 8 * count, m));
    wait_load(s, StOk, $sformatf("point load N=%0d count=%0d", 1 << m, count));
  endtask

  // Store drivers. The ready reaches the reader through the sequencer's register, a point word
  // read on that registered ready is registered by the address generator and again by the
  // sequencer before it shows on pts_issue_i, and leaves the scratchpad SpmReadLatency + 1
  // cycles after the read, or pts_extra cycles later still. The sequencer registers the strobe,
  // so pts_valid_i comes a cycle after the word on pts_data_i.
  byte unsigned store_bytes[];
  int unsigned pts_sent;
  word_t pts_pipe[$];
  int unsigned pts_due[$];
  int unsigned pts_rate = 100;
  int unsigned pts_extra = 0;
  bit pts_on = 0;
  logic pts_ready_q = 1'b0;
  logic pts_read_q = 1'b0;
  logic pts_word_q = 1'b0;

  always @(posedge clk) begin
    pts_valid   <= pts_word_q;
    pts_issue   <= pts_read_q;
    pts_word_q  <= 1'b0;
    pts_read_q  <= 1'b0;
    pts_ready_q <= pts_ready;
    if (pts_on) begin
      if (pts_due.size() > 0 && pts_due[0] == 0) begin
        void'(pts_due.pop_front());
        pts_word_q <= 1'b1;
        pts_data   <= pts_pipe.pop_front();
      end
      foreach (pts_due[i]) pts_due[i]--;
      if (pts_ready_q && pts_sent < store_bytes.size() / 128 && $urandom_range(99) < pts_rate) begin
        word_t w;
        for (int k = 0; k < 128; k++) w[k/8][8*(k%8)+:8] = store_bytes[128*pts_sent+k];
        pts_pipe.push_back(w);
        pts_due.push_back(SpmReadLatency - 1 + pts_extra);
        pts_read_q <= 1'b1;
        pts_sent++;
      end
    end
  end

  bit store_running = 0;

  task automatic drive_res();
    int unsigned off = 0;
    while (off < store_bytes.size() && store_running) begin
      int unsigned n = (store_bytes.size() - off > 64) ? 64 : store_bytes.size() - off;
      logic [511:0] d = {16{$urandom}};
      for (int k = 0; k < int'(n); k++) d[8*k+:8] = store_bytes[off+k];
      if ($urandom_range(99) < 20) begin
        res_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      res_valid <= 1'b1;
      res_data  <= d;
      res_bytes <= 7'(n);
      res_last  <= (off + n == store_bytes.size());
      do @(negedge clk); while (!(res_ready || !store_running));
      @(posedge clk);
      off += n;
    end
    res_valid <= 1'b0;
  endtask

  task automatic run_store(input longint unsigned addr, input int unsigned len, input bit is_int,
                           input int unsigned m, input status_e exp_status, input string name);
    longint unsigned lo = (addr >= 256) ? addr - 256 : 0;
    longint unsigned hi = addr + len + 256;
    byte unsigned old_bytes[];
    store_cmd_t c = '0;
    bit ok = 1;
    old_bytes = new[hi - lo];
    for (longint unsigned a = lo; a < hi; a++) old_bytes[a-lo] = get_byte(a);
    store_bytes = new[len];
    foreach (store_bytes[i]) store_bytes[i] = 8'($urandom);
    c.addr = addr;
    c.len = 33'(len);
    c.is_int = is_int;
    c.log_n = 5'(m);
    @(posedge clk);
    store_cmd   <= c;
    store_valid <= 1'b1;
    do @(negedge clk); while (!(store_ready));
    @(posedge clk);
    store_valid <= 1'b0;
    store_running = 1;
    if (is_int) begin
      fork
        drive_res();
      join_none
    end else begin
      pts_sent = 0;
      pts_on   = 1;
    end
    do @(negedge clk); while (!(store_done));
    store_running = 0;
    @(posedge clk);
    // Reads issued before the store ended still deliver their words
    while (pts_due.size() > 0) @(posedge clk);
    pts_on = 0;
    pts_due.delete();
    pts_pipe.delete();
    if (exp_status == StOk) begin
      for (longint unsigned a = lo; a < hi; a++) begin
        byte unsigned e = (a >= addr && a < addr + len) ? store_bytes[a-addr] : old_bytes[a-lo];
        if (get_byte(a) != e) begin
          if (ok) $display("%s: byte 0x%0h got %02h exp %02h", name, a, get_byte(a), e);
          ok = 0;
        end
      end
    end
    ok = ok && (store_status == exp_status);
    check(ok, $sformatf("%s: status %0d", name, store_status));
    if (ok) begin
      passed++;
      $display("%0d pass: %s", cycle, name);
    end
    repeat (4) @(posedge clk);
  endtask

  // Descriptor reads and completion records on the side
  longint unsigned desc_exp[$];
  int unsigned desc_got = 0, desc_sent = 0;

  always @(posedge clk) begin
    if (rst_n && desc_rsp_valid) begin
      longint unsigned a;
      a = desc_exp.pop_front();
      check(desc_rsp_error == (a >= read_err_lo && a < read_err_hi), "descriptor error flag");
      if (!desc_rsp_error) begin
        check(desc_rsp_data == get_line(a >> 6), $sformatf(
              "descriptor data at 0x%0h: %h vs %h",
              a,
              desc_rsp_data[63:0],
              get_line(
                  a >> 6
              ) & 64'hffff_ffff_ffff_ffff
              ));
      end
      desc_got++;
    end
  end

  task automatic desc_reads(input int unsigned n, input longint unsigned base);
    for (int unsigned i = 0; i < n; i++) begin
      longint unsigned a = base + 64 * $urandom_range(200);
      if ($urandom_range(3) != 0) begin
        desc_req_valid <= 1'b0;
        repeat ($urandom_range(1, 30)) @(posedge clk);
      end
      desc_req_valid <= 1'b1;
      desc_req_addr  <= a;
      desc_exp.push_back(a);
      do @(negedge clk); while (!(desc_req_ready));
      @(posedge clk);
      desc_sent++;
    end
    desc_req_valid <= 1'b0;
  endtask

  int unsigned cpl_got = 0, cpl_err = 0;
  cpl_t cpl_exp[int unsigned];
  always @(posedge clk) begin
    if (rst_n && cpl_rsp_valid) begin
      cpl_got++;
      if (cpl_rsp_error) cpl_err++;
    end
  end

  task automatic cpl_writes(input int unsigned n, input longint unsigned base);
    for (int unsigned i = 0; i < n; i++) begin
      longint unsigned a = base + 16 * i;
      cpl_t r;
      r = {$urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(3) != 0) begin
        cpl_req_valid <= 1'b0;
        repeat ($urandom_range(1, 20)) @(posedge clk);
      end
      cpl_req_valid <= 1'b1;
      cpl_req_addr  <= a;
      cpl_req_data  <= r;
      do @(negedge clk); while (!(cpl_req_ready));
      @(posedge clk);
      cpl_exp[i] = r;
    end
    cpl_req_valid <= 1'b0;
  endtask

  task automatic set_random_stalls(input bit on);
    ar_stall = on ? 30 : 0;
    r_gap = on ? 20 : 0;
    aw_stall = on ? 30 : 0;
    w_stall = on ? 25 : 0;
    b_gap = on ? 30 : 0;
    ld_stall[0] = on ? 20 : 0;
    ld_stall[1] = on ? 35 : 0;
  endtask

  // Two loads started together on an always-ready memory, with the bus figure from the first
  // operand AR to the last operand R beat
  longint unsigned span;

  // Beats that the lanes of an operand span: 16 lanes of 8 * N / 16 bytes for points, 8 lanes of
  // b * N / 128 bytes for integers
  function automatic longint unsigned operand_beats(input load_cmd_t c);
    longint unsigned lane_bytes, lo, hi, total;
    lane_bytes = c.is_int ? longint'(c.digit_bits) << (c.log_n - 7) : 64'(1) << (c.log_n - 1);
    total = 0;
    for (int l = 0; l < (c.is_int ? 8 : 16); l++) begin
      lo = c.addr + l * lane_bytes;
      hi = lo + lane_bytes;
      if (hi > c.addr + c.len) hi = c.addr + c.len;
      if (hi > lo) total += (hi + 63) / 64 - lo / 64;
    end
    return total;
  endfunction

  task automatic two_loads(input load_cmd_t c0, input load_cmd_t c1, input string name);
    measuring = 1;
    first_ar  = 0;
    r_beats   = 0;
    fork
      begin
        start_load(0, c0);
        wait_load(0, StOk, {name, ", scratchpad 0"});
      end
      begin
        start_load(1, c1);
        wait_load(1, StOk, {name, ", scratchpad 1"});
      end
    join
    measuring = 0;
    span = last_r - first_ar + 1;
    $display("dma: throughput %s %0d beats in %0d cycles (%0.1f%%)", name, r_beats, span,
             100.0 * r_beats / span);
  endtask

  // Largest gap between operand AR handshakes while gap_on is set
  bit gap_on = 0;
  longint unsigned last_operand_ar, max_ar_gap;

  always @(posedge clk) begin
    if (gap_on && arvalid && arready && arid == 1) begin
      if (last_operand_ar != 0 && cycle - last_operand_ar > max_ar_gap) begin
        max_ar_gap = cycle - last_operand_ar;
      end
      last_operand_ar = cycle;
    end
  end

  // Passes of a large job at N = N2 * 2^MaxLogN. A chunk of 16 * R points takes R consecutive
  // points or digits from each lane, chunk c starting c * R into every quarter.
  localparam int unsigned SegmentPoints = 1 << MaxLogN;

  function automatic int unsigned log2_of(input longint unsigned v);
    int unsigned r = 0;
    while ((64'(1) << r) < v) r++;
    return r;
  endfunction

  function automatic load_plan_t chunk_plan(
      input bit is_int, input int unsigned b, input int unsigned r_points,
      input int unsigned split_log, input int unsigned chunk_index);
    load_plan_t p = '0;
    longint unsigned n = longint'(SegmentPoints) << split_log;
    p.chunk.split_log = 2'(split_log);
    if (is_int) begin
      p.chunk.segment_stride = PassOffsetWidth'(b * SegmentPoints / 8);
      p.chunk.quarter_stride = PassOffsetWidth'(b * n / 128);
      p.chunk.offset = PassOffsetWidth'(b * chunk_index * r_points / 8);
    end else begin
      p.chunk.segment_stride = PassOffsetWidth'(8 * SegmentPoints);
      p.chunk.quarter_stride = PassOffsetWidth'(8 * n / 16);
      p.chunk.offset = PassOffsetWidth'(8 * chunk_index * r_points);
    end
    return p;
  endfunction

  task automatic chunk_load(input int s, input bit is_int, input int unsigned b,
                            input int unsigned r_points, input int unsigned split_log,
                            input longint unsigned addr, input int unsigned len,
                            input int unsigned chunk_index, input status_e exp_status,
                            input string name, input bit datapath = 0);
    load_cmd_t  c;
    load_plan_t p;
    p = chunk_plan(is_int, b, r_points, split_log, chunk_index);
    p.datapath = datapath;
    c = is_int ? int_cmd(addr, len, b, log2_of(16 * r_points)) :
        point_cmd(addr, len, log2_of(16 * r_points));
    // Canonical points on every run the lanes read, inside the operand
    if (!is_int) begin
      for (int l = 0; l < 16; l++) begin
        longint unsigned rel = chunk_lane_start(p, l);
        if (rel < len)
          fill_points(addr + rel, (len - rel) / 8 < r_points ? (len - rel) / 8 : r_points);
      end
    end
    start_load(s, c, p);
    wait_load(s, exp_status, $sformatf(
              "%s chunk load R=%0d N2=%0d chunk %0d len=%0d addr=%0h%s",
              is_int ? $sformatf(
                  "integer b=%0d", b
              ) : "point",
              r_points,
              1 << split_log,
              chunk_index,
              len,
              addr,
              name
              ));
  endtask

  task automatic linear_load(input int s, input longint unsigned addr, input int unsigned m,
                             input status_e exp_status, input string name, input bit datapath = 0);
    load_plan_t p = '0;
    p.linear   = 1'b1;
    p.datapath = datapath;
    start_load(s, point_cmd(addr, 8 << m, m), p);
    wait_load(s, exp_status, $sformatf("linear load N=%0d addr=%0h%s", 1 << m, addr, name));
  endtask

  // Run store of a chunk: run r of R points lands at its own address, in the order the points
  // arrive
  longint unsigned w_first_aw = 0, w_last = 0, w_beats = 0;
  bit w_measuring = 0;
  longint unsigned store_cycles;

  always @(posedge clk) begin
    if (w_measuring && awvalid && awready && awid == 0 && w_first_aw == 0) w_first_aw = cycle;
    if (w_measuring && wvalid && wready) begin
      w_beats++;
      w_last = cycle;
    end
  end

  task automatic run_store_runs(input longint unsigned addr, input int unsigned r_points,
                                input int unsigned split_log, input int unsigned chunk_index,
                                input status_e exp_status, input string name,
                                input int unsigned abort_after = 0);
    int unsigned m = log2_of(16 * r_points);
    int unsigned run_bytes = 8 * r_points;
    load_plan_t p;
    longint unsigned run_addr[16];
    byte unsigned want[longint unsigned];
    store_cmd_t c = '0;
    bit ok = 1;
    p = chunk_plan(0, 0, r_points, split_log, chunk_index);
    for (int r = 0; r < 16; r++) begin
      run_addr[r] = addr + chunk_lane_start(p, r);
      for (longint unsigned a = run_addr[r] - 64; a < run_addr[r] + run_bytes + 64; a++) begin
        if (!want.exists(a)) want[a] = get_byte(a);
      end
    end
    store_bytes = new[16 * run_bytes];
    foreach (store_bytes[i]) store_bytes[i] = 8'($urandom);
    for (int r = 0; r < 16; r++) begin
      for (int unsigned i = 0; i < run_bytes; i++) want[run_addr[r]+i] = store_bytes[r*run_bytes+i];
    end
    c.addr  = addr;
    c.len   = 33'(16 * run_bytes);
    c.log_n = 5'(m);
    @(posedge clk);
    store_cmd   <= c;
    store_runs  <= p.chunk;
    store_valid <= 1'b1;
    do @(negedge clk); while (!(store_ready));
    store_cycles = cycle;
    @(posedge clk);
    store_valid <= 1'b0;
    store_running = 1;
    pts_sent = 0;
    pts_on = 1;
    if (abort_after != 0) begin
      fork
        begin
          repeat (abort_after) @(posedge clk);
          store_abort <= 1'b1;
          @(posedge clk);
          store_abort <= 1'b0;
        end
      join_none
    end
    do @(negedge clk); while (!(store_done));
    store_cycles  = cycle - store_cycles + 1;
    store_running = 0;
    @(posedge clk);
    while (pts_due.size() > 0) @(posedge clk);
    pts_on = 0;
    pts_due.delete();
    pts_pipe.delete();
    if (exp_status == StOk) begin
      foreach (want[a]) begin
        if (get_byte(a) != want[a]) begin
          if (ok) $display("%s: byte 0x%0h got %02h exp %02h", name, a, get_byte(a), want[a]);
          ok = 0;
        end
      end
    end
    ok = ok && (store_status == exp_status);
    check(ok, $sformatf("%s: status %0d", name, store_status));
    if (ok) begin
      passed++;
      $display("%0d pass: run store R=%0d N2=%0d chunk %0d addr=%0h%s", cycle, r_points,
               1 << split_log, chunk_index, addr, name);
    end
    store_runs <= '0;
    repeat (4) @(posedge clk);
  endtask

  int unsigned round_bits[4] = '{8, 13, 24, 28};
  int unsigned point_offsets[8] = '{0, 8, 16, 24, 32, 40, 48, 56};
  string bus_misses[$];
  int unsigned chunk_rs  [3] = '{64, 256, 1024};
  typedef struct {
    int unsigned r_points;
    longint unsigned addr;
  } bus_run_t;
  bus_run_t bus_runs[3] = '{'{64, 64'hDA00_0000}, '{1024, 64'hDB00_0000}, '{1024, 64'hDC00_0008}};
  typedef struct {
    bit is_int;
    longint unsigned addr;
  } bus_chunk_t;
  bus_chunk_t bus_chunks[3] = '{'{0, 64'hA000_0000}, '{0, 64'hA000_0008}, '{1, 64'hB000_0003}};
  // Chunk loads and run stores of the schedule model's passes (chunk_vectors.py)
  typedef struct {
    string name;
    load_cmd_t cmd;
    load_plan_t plan;
    longint lo[16];
    longint hi[16];
  } vec_load_t;

  function automatic vec_load_t read_vec_load(input int fd);
    vec_load_t v;
    int unsigned is_int, b, log_n, order, split, linear;
    longint unsigned seg, group, offset, src, src_len;
    int code;
    code = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d %d",
        v.name,
        is_int,
        b,
        log_n,
        order,
        split,
        linear,
        seg,
        group,
        offset,
        src,
        src_len
    );
    v.plan = '0;
    v.plan.linear = 1'(linear);
    v.plan.chunk.order = chunk_order_e'(order);
    v.plan.chunk.split_log = 2'(split);
    v.plan.chunk.segment_stride = PassOffsetWidth'(seg);
    v.plan.chunk.quarter_stride = PassOffsetWidth'(group);
    v.plan.chunk.offset = PassOffsetWidth'(offset);
    v.cmd = is_int ? int_cmd(src, 32'(src_len), b, log_n) : point_cmd(src, 32'(src_len), log_n);
    for (int l = 0; l < 16; l++) code = $fscanf(fd, "%d %d", v.lo[l], v.hi[l]);
    return v;
  endfunction

  task automatic fill_vec_load(input vec_load_t v);
    if (v.cmd.is_int) begin
      for (int l = 0; l < 16; l++) begin
        if (v.lo[l] >= 0) fill_random(v.cmd.addr + v.lo[l], 32'(v.hi[l] - v.lo[l]));
      end
    end else if (v.plan.linear) begin
      fill_points(v.cmd.addr, v.cmd.len / 8);
    end else begin
      for (int l = 0; l < 16; l++) begin
        if (v.lo[l] >= 0) fill_points(v.cmd.addr + v.lo[l], 32'((v.hi[l] - v.lo[l]) / 8));
      end
    end
  endtask

  task automatic start_vec_load(input int s, input vec_load_t v);
    if (vec == null) vec = new;
    vec.on[s] = 1;
    for (int l = 0; l < 16; l++) begin
      vec.lo[s][l] = v.lo[l];
      vec.hi[s][l] = v.hi[l];
    end
    start_load(s, v.cmd, v.plan);
  endtask

  task automatic vec_store(input int fd, input string name, output longint unsigned beats,
                           input bit measure = 0);
    int unsigned log_n, order, split, nruns;
    longint unsigned seg, offset, dst;
    longint unsigned run_rel[4], run_bytes[4], total;
    byte unsigned want[longint unsigned];
    store_cmd_t c = '0;
    chunk_plan_t p = '0;
    bit ok = 1;
    int code;
    code  = $fscanf(fd, "%d %d %d %d %d %d %d", log_n, order, split, seg, offset, dst, nruns);
    total = 0;
    for (int r = 0; r < int'(nruns); r++) begin
      code = $fscanf(fd, "%d %d", run_rel[r], run_bytes[r]);
      total += run_bytes[r];
    end
    p.order = chunk_order_e'(order);
    p.split_log = 2'(split);
    p.segment_stride = PassOffsetWidth'(seg);
    p.offset = PassOffsetWidth'(offset);
    store_bytes = new[total];
    foreach (store_bytes[i]) store_bytes[i] = 8'($urandom);
    beats = 0;
    begin
      longint unsigned done_bytes = 0;
      for (int r = 0; r < int'(nruns); r++) begin
        longint unsigned a0 = dst + run_rel[r];
        for (longint unsigned a = a0 - 64; a < a0 + run_bytes[r] + 64; a++) begin
          if (!want.exists(a)) want[a] = get_byte(a);
        end
        for (longint unsigned i = 0; i < run_bytes[r]; i++) want[a0+i] = store_bytes[done_bytes+i];
        done_bytes += run_bytes[r];
        beats += (a0 + run_bytes[r] + 63) / 64 - a0 / 64;
      end
    end
    c.addr = dst;
    c.len = 33'(total);
    c.log_n = 5'(log_n);
    w_measuring = measure;
    w_first_aw = 0;
    w_beats = 0;
    @(posedge clk);
    store_cmd   <= c;
    store_runs  <= p;
    store_valid <= 1'b1;
    do @(negedge clk); while (!(store_ready));
    store_cycles = cycle;
    @(posedge clk);
    store_valid <= 1'b0;
    store_running = 1;
    pts_sent = 0;
    pts_on = 1;
    do @(negedge clk); while (!(store_done));
    store_cycles  = cycle - store_cycles + 1;
    store_running = 0;
    @(posedge clk);
    while (pts_due.size() > 0) @(posedge clk);
    pts_on = 0;
    pts_due.delete();
    pts_pipe.delete();
    begin
      int unsigned wrong = 0;
      foreach (want[a]) begin
        if (get_byte(a) != want[a]) begin
          if (ok) $display("%s: byte 0x%0h got %02h exp %02h", name, a, get_byte(a), want[a]);
          ok = 0;
          wrong++;
        end
      end
      if (!ok) $display("%s: %0d bytes wrong", name, wrong);
    end
    ok = ok && (store_status == StOk);
    check(ok, $sformatf("model store %s: status %0d", name, store_status));
    if (ok) begin
      passed++;
      $display("%0d pass: model store %s, %0d runs", cycle, name, nruns);
    end
    if (measure) begin
      w_measuring = 0;
      $display(
          "dma: throughput model run store %s, latency 200 %0d W beats (%0d expected) in %0d cycles (%0.1f%%), store %0d cycles",
          name, w_beats, beats, w_last - w_first_aw + 1,
          100.0 * w_beats / (w_last - w_first_aw + 1), store_cycles);
    end
    store_runs <= '0;
    repeat (4) @(posedge clk);
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_valid = '0;
    load_abort = '0;
    load_cmd = '0;
    load_plan = '0;
    store_runs = '0;
    store_valid = 0;
    store_abort = 0;
    store_cmd = '0;
    res_valid = 0;
    res_data = '0;
    res_bytes = '0;
    res_last = 0;
    desc_req_valid = 0;
    desc_req_addr = '0;
    cpl_req_valid = 0;
    cpl_req_addr = '0;
    cpl_req_data = '0;
    op_check = '{0, 0};
    ld_stall = '{0, 0};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (MaxLogN != 16) begin
      layout_loads();
      $display("dma: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "dma: failures");
      $finish;
    end

    // Integer loads at N = 256, with descriptor reads alongside
    latency = 20;
    set_random_stalls(1);
    fork
      desc_reads(8, 64'h5000_0000);
    join_none
    int_load(0, 64'h1000_0003, 300, 8, 8);
    int_load(1, 64'h1001_0011, 384, 24, 8);
    int_load(0, 64'h1002_003f, 41, 13, 8);
    int_load(1, 64'h1003_0020, 448, 28, 8);
    int_load(0, 64'h1004_0ff9, 1, 8, 8);
    int_load(0, 64'h1005_0fc1, 411, 13, 8);
    int_load(1, 64'h1006_0001, 5000, 13, 12);
    int_load(0, 64'h1007_0005, 9000, 24, 12);

    // Integer store at N = 256 sizes, then completion writes
    for (int unsigned len = 1; len <= 200; len += 1 + len / 4) begin
      run_store(64'h2000_0000 + 64'(len * 4099 % 4096), len, 1, 8, StOk, $sformatf(
                "int store len %0d", len));
    end
    fork
      cpl_writes(6, 64'h7000_0000);
    join_none
    run_store(64'h2100_0fe3, 777, 1, 8, StOk, "int store across 4 KiB");
    repeat (400) @(posedge clk);
    check(cpl_got == 6 && cpl_err == 0, "completion responses");
    begin
      bit ok;
      ok = (cpl_got == 6);
      for (int unsigned i = 0; i < 6; i++) begin
        for (int k = 0; k < 16; k++)
        ok &= (get_byte(64'h7000_0000 + 16 * i + k) == cpl_exp[i][8*k+:8]);
      end
      check(ok, "completion records in memory");
      if (ok) passed++;
    end
    wait (desc_sent == 8);
    repeat (300) @(posedge clk);
    check(desc_got == 8, "descriptor responses");
    if (desc_got == 8) passed++;

    // Point loads
    point_load(0, 64'h3000_0008, 256, 8);
    point_load(1, 64'h3100_0040, 100, 8);
    point_load(0, 64'h3200_0018, 4096, 12);
    point_load(1, 64'h3300_0000, 3000, 12);

    // Two loads at once
    fill_random(64'h4000_0007, 700);
    fill_points(64'h4100_0008, 4096);
    fork
      begin
        start_load(0, int_cmd(64'h4000_0007, 700, 26, 12));
        wait_load(0, StOk, "two loads, integer");
      end
      begin
        start_load(1, point_cmd(64'h4100_0008, 8 * 4096, 12));
        wait_load(1, StOk, "two loads, points");
      end
      desc_reads(6, 64'h5000_0000);
    join

    // Point stores
    run_store(64'h6000_0000, 8 * 256, 0, 8, StOk, "point store N=256");
    run_store(64'h6100_0008, 8 * 4096, 0, 12, StOk, "point store N=4096 unaligned");
    for (int extra = 1; extra <= 6; extra += 5) begin
      pts_extra = extra;
      run_store(64'h6180_0018, 8 * 4096, 0, 12, StOk, $sformatf(
                "point store N=4096, %0d more cycles of read latency", extra));
    end
    write_err_lo = 64'h6190_2400;
    write_err_hi = 64'h6190_2440;
    run_store(64'h6190_0018, 8 * 4096, 0, 12, StWriteError,
              "point store N=4096 with a write error, 6 more cycles of read latency");
    write_err_lo = 0;
    write_err_hi = 0;
    pts_extra = 0;

    // Error paths
    fill_points(64'h3400_0000, 4096);
    set_byte(64'h3400_0000 + 8 * 3000 + 7, 8'hff);
    set_byte(64'h3400_0000 + 8 * 3000 + 6, 8'hff);
    set_byte(64'h3400_0000 + 8 * 3000 + 5, 8'hff);
    set_byte(64'h3400_0000 + 8 * 3000 + 4, 8'hff);
    start_load(0, point_cmd(64'h3400_0000, 8 * 4096, 12));
    wait_load(0, StNoncanonical, "noncanonical point");
    read_err_lo = 64'h3500_1000;
    read_err_hi = 64'h3500_1040;
    fill_points(64'h3500_0000, 4096);
    start_load(1, point_cmd(64'h3500_0000, 8 * 4096, 12));
    wait_load(1, StReadError, "read error");
    read_err_lo  = 0;
    read_err_hi  = 0;
    write_err_lo = 64'h6200_0400;
    write_err_hi = 64'h6200_0440;
    run_store(64'h6200_0010, 8000, 1, 12, StWriteError, "write error");
    write_err_lo = 0;
    write_err_hi = 0;
    fill_points(64'h3600_0000, 4096);
    start_load(0, point_cmd(64'h3600_0000, 8 * 4096, 12));
    repeat (300) @(posedge clk);
    load_abort[0] <= 1'b1;
    @(posedge clk);
    load_abort[0] <= 1'b0;
    wait_load(0, StAborted, "load abort");
    int_load(0, 64'h1008_0005, 1000, 20, 12);

    // Large store and the throughput case
    set_random_stalls(0);
    latency = 0;
    // Two integer loads at N = 256 started together, one round each. The issue walk visits the
    // eight integer lanes once, one burst a cycle, and the round state that follows the last lane
    // grants the waiting load, which issues in the next cycle. So the second load's first AR comes
    // at most two cycles after the first load's last one.
    foreach (round_bits[i]) begin
      int unsigned b;
      b = round_bits[i];
      fill_random(64'h1100_0000, 16 * b + 64);
      fill_random(64'h1180_0000, 16 * b + 64);
      gap_on = 1;
      last_operand_ar = 0;
      max_ar_gap = 0;
      fork
        begin
          start_load(0, int_cmd(64'h1100_0000 + 64'(b), 16 * b - 3, b, 8));
          wait_load(0, StOk, $sformatf("round hand-over b=%0d, scratchpad 0", b));
        end
        begin
          start_load(1, int_cmd(64'h1180_0000 + 64'(2 * b), 16 * b, b, 8));
          wait_load(1, StOk, $sformatf("round hand-over b=%0d, scratchpad 1", b));
        end
      join
      gap_on = 0;
      check(max_ar_gap <= 2, $sformatf(
            "round hand-over b=%0d: %0d cycles between operand ARs", b, max_ar_gap));
    end
    run_store(64'h6300_0021, 196608, 1, 16, StOk, "int store 196608 bytes");
    // One point operand at each point offset into its first line. The beats per cycle and the
    // operand bytes per bus byte, from the first operand AR to the last R beat, must reach 90%.
    // A miss is reported at the end, so that the cases after it still run.
    latency = 200;
    foreach (point_offsets[i]) begin
      longint unsigned a;
      bit met;
      a = 64'h8000_0000 + 64'h10_0000 * i + 64'(point_offsets[i]);
      fill_points(a, 65536);
      measuring = 1;
      first_ar  = 0;
      r_beats   = 0;
      start_load(0, point_cmd(a, 8 * 65536, 16));
      wait_load(0, StOk, $sformatf("point load N=65536 at line offset %0d, latency 200",
                                   point_offsets[i]));
      measuring = 0;
      span = last_r - first_ar + 1;
      $display(
          "dma: throughput point load N=65536 at line offset %0d, latency 200 %0d beats in %0d cycles (%0.1f%%), operand bytes per bus byte %0.1f%%, from the first R beat %0.1f%% and %0.1f%%",
          point_offsets[i], r_beats, span, 100.0 * r_beats / span, 100.0 * 8 * 65536 / (64 * span),
          100.0 * r_beats / (last_r - first_r + 1), 100.0 * 8 * 65536 / (64 * (last_r - first_r + 1)));
      met = r_beats * 10 >= span * 9 && 8 * 65536 * 10 >= 64 * span * 9;
      if (met) passed++;
      else begin
        bus_misses.push_back($sformatf(
                             "point load N=65536 at line offset %0d: %0d beats in %0d cycles, below 90%%",
                             point_offsets[i], r_beats, span));
      end
    end

    // Two point operands off the beat grid, so every lane reads one beat more and a pair of
    // points can span two rounds. The bus figure must reach 90%.
    fill_points(64'h8400_0008, 65536);
    fill_points(64'h8500_0038, 65536);
    two_loads(point_cmd(64'h8400_0008, 8 * 65536, 16), point_cmd(64'h8500_0038, 8 * 65536, 16),
              "two point loads N=65536, latency 200");
    check(r_beats * 10 >= span * 9, "two point loads, throughput at least 90%");
    if (r_beats * 10 >= span * 9) passed++;

    // Two integer operands of 1,536 beats each, the second one off the beat grid (1,544 beats).
    // The unpackers take 2,048 cycles at two words per cycle and the gather port reads one beat
    // per cycle, so the bus bounds the time at (beats + latency) * 1.1 cycles.
    fill_random(64'h8200_0000, 98304);
    fill_random(64'h8300_0005, 98304);
    begin
      load_cmd_t c0, c1;
      longint unsigned beats;
      c0 = int_cmd(64'h8200_0000, 98304, 24, 16);
      c1 = int_cmd(64'h8300_0005, 98304, 24, 16);
      beats = operand_beats(c0) + operand_beats(c1);
      two_loads(c0, c1, "two integer loads N=65536 b=24, latency 200");
      check(r_beats == beats && span * 10 <= (beats + latency) * 11, $sformatf(
            "two integer loads: %0d beats in %0d cycles, bound %0d",
            r_beats,
            span,
            (beats + latency) * 11 / 10
            ));
      if (r_beats == beats && span * 10 <= (beats + latency) * 11) passed++;
    end

    // Point store of N = 65,536, W beats from the first result AW to the last W beat
    w_measuring = 1;
    w_first_aw = 0;
    w_beats = 0;
    run_store(64'h6400_0000, 8 * 65536, 0, 16, StOk, "point store N=65536, B latency 100");
    w_measuring = 0;
    $display(
        "dma: throughput point store N=65536, B latency 100 %0d W beats in %0d cycles (%0.1f%%)",
        w_beats, w_last - w_first_aw + 1, 100.0 * w_beats / (w_last - w_first_aw + 1));
    check(w_beats == 8192 && w_beats * 10 >= (w_last - w_first_aw + 1) * 9,
          "point store, W beats at least 90%");
    if (w_beats == 8192 && w_beats * 10 >= (w_last - w_first_aw + 1) * 9) passed++;

    set_random_stalls(1);
    latency = 200;
    int_load(1, 64'h1009_0003, 98304, 24, 16);

    // Chunk loads of cross passes at R = 64, 256 and 1,024 and N2 = 2 and 4, with stalls and
    // 200-cycle reads. Integer operands hold at most N/2 digits, so their upper segments read
    // nothing, and the point operands of some runs end inside a lane.
    foreach (chunk_rs[i]) begin
      for (int unsigned split_log = 1; split_log <= 2; split_log++) begin
        int unsigned r_points, chunks, b;
        longint unsigned n;
        r_points = chunk_rs[i];
        n = longint'(SegmentPoints) << split_log;
        chunks = n / (16 * r_points);
        b = split_log == 1 ? 24 : 23;
        chunk_load(i % 2, 0, 0, r_points, split_log, 64'hA000_0000 + 64'(8 * i), 8 * n,
                   $urandom_range(chunks - 1), StOk, "");
        chunk_load((i + 1) % 2, 0, 0, r_points, split_log, 64'hA800_0040,
                   8 * (n - SegmentPoints / 2 - r_points / 2), chunks / 2 - 1, StOk,
                   ", operand ends inside a lane");
        chunk_load(i % 2, 1, b, r_points, split_log, 64'hB000_0003 + 64'(i), b * n / 16 - 5,
                   $urandom_range(chunks - 1), StOk, "");
      end
    end

    // Linear loads, off the 1 KiB grid so that lanes split at 4 KiB
    fill_points(64'hC000_0fc0, 65536);
    linear_load(0, 64'hC000_0fc0, 8, StOk, "");
    linear_load(1, 64'hC000_0fc0, 11, StOk, "");
    linear_load(0, 64'hC000_0fc0, 12, StOk, "");
    linear_load(1, 64'hC000_0000 + 64'h2_0000, 14, StOk, "");

    // A chunk load and a linear load side by side
    fork
      chunk_load(0, 0, 0, 256, 2, 64'hA000_0000, 8 * 4 * SegmentPoints, 5, StOk,
                 ", beside a linear load");
      linear_load(1, 64'hC000_0fc0, 12, StOk, ", beside a chunk load");
    join

    // Run stores
    foreach (chunk_rs[i]) begin
      for (int unsigned split_log = 1; split_log <= 2; split_log++) begin
        int unsigned chunks;
        chunks   = (SegmentPoints << split_log) / (16 * chunk_rs[i]);
        pts_rate = (split_log == 1) ? 100 : 70;
        run_store_runs(64'hD000_0000 + 64'(8 * (i + split_log)), chunk_rs[i], split_log,
                       $urandom_range(chunks - 1), StOk, "");
      end
    end
    pts_rate = 100;
    run_store_runs(64'hD800_0000, 1024, 2, 3, StOk, ", on the beat grid");

    // The smallest chunk, 256 points: runs of two chunks of 64 bytes and lanes of 16 points
    run_store_runs(64'hD880_0008, 16, 1, 100, StOk, "");
    run_store_runs(64'hD8C0_0000, 16, 2, 1000, StOk, "");
    chunk_load(0, 0, 0, 16, 2, 64'hA000_0008, 8 * 4 * SegmentPoints, 77, StOk, "");
    chunk_load(1, 1, 24, 16, 1, 64'hB000_0001, 24 * 2 * SegmentPoints / 16 - 9, 300, StOk, "");

    // Error paths of the new modes
    fill_points(64'hA000_0000 + 8 * SegmentPoints + 8 * 256 * 7, 256);
    read_err_lo = 64'hA000_0000 + 8 * SegmentPoints + 8 * 256 * 7 + 64 * 9;
    read_err_hi = read_err_lo + 64;
    chunk_load(1, 0, 0, 256, 1, 64'hA000_0000, 8 * 2 * SegmentPoints, 7, StReadError,
               ", read error in a lane");
    read_err_lo = 64'hC000_0fc0 + 64 * 300;
    read_err_hi = read_err_lo + 64;
    linear_load(0, 64'hC000_0fc0, 12, StReadError, ", read error");
    read_err_lo = 0;
    read_err_hi = 0;
    begin
      load_plan_t p;
      longint unsigned a;
      p = chunk_plan(0, 0, 64, 2, 9);
      fill_points(64'hA000_0000 + chunk_lane_start(p, 13), 64);
      a = 64'hA000_0000 + chunk_lane_start(p, 13) + 8 * 40;
      for (int k = 4; k < 8; k++) set_byte(a + k, 8'hff);
      start_load(0, point_cmd(64'hA000_0000, 8 * 4 * SegmentPoints, 10), p);
      wait_load(0, StNoncanonical, "noncanonical point in a chunk load");
    end
    set_byte(64'hC000_0fc0 + 8 * 1000 + 7, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 1000 + 6, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 1000 + 5, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 1000 + 4, 8'hff);
    linear_load(1, 64'hC000_0fc0, 12, StNoncanonical, ", noncanonical point");
    write_err_lo = 64'hD900_0000 + 8 * SegmentPoints + 8 * 64 * 3 + 64;
    write_err_hi = write_err_lo + 64;
    run_store_runs(64'hD900_0008, 64, 1, 3, StWriteError, ", write error in a run");
    write_err_lo = 0;
    write_err_hi = 0;

    // Aborts in the middle of the new modes, each followed by a run of the same mode
    run_store_runs(64'hD900_0008, 256, 2, 5, StAborted, ", aborted", 300);
    run_store_runs(64'hD900_0010, 64, 2, 7, StOk, ", after an aborted one");
    begin
      load_plan_t p;
      p = chunk_plan(0, 0, 1024, 2, 0);
      for (int l = 0; l < 16; l++) fill_points(64'hA000_0000 + chunk_lane_start(p, l), 1024);
      start_load(1, point_cmd(64'hA000_0000, 8 * 4 * SegmentPoints, 14), p);
      repeat (400) @(posedge clk);
      load_abort[1] <= 1'b1;
      @(posedge clk);
      load_abort[1] <= 1'b0;
      wait_load(1, StAborted, "chunk load abort");
      p = '0;
      p.linear = 1'b1;
      start_load(0, point_cmd(64'hC002_0000, 8 * 4096, 12), p);
      repeat (350) @(posedge clk);
      load_abort[0] <= 1'b1;
      @(posedge clk);
      load_abort[0] <= 1'b0;
      wait_load(0, StAborted, "linear load abort");
    end
    linear_load(0, 64'hC000_0000 + 64'h2_0000, 12, StOk, ", after an aborted one");

    // Bus use at 200-cycle latency on an always-ready memory. The bus bounds a load at its beats
    // plus the latency, and the time must stay within 10% of that. Scratch regions are 64-byte
    // aligned. An operand off the beat grid reads one beat more per lane, and its unpacker waits
    // for the next beat of every lane at each beat edge, which costs about 2 cycles in 18.
    set_random_stalls(0);
    latency = 200;
    foreach (bus_chunks[i]) begin
      longint unsigned n, beats;
      load_plan_t p;
      load_cmd_t c;
      string kind;
      n = 4 * SegmentPoints;
      kind = bus_chunks[i].is_int ? "integer b=23" : "point";
      p = chunk_plan(bus_chunks[i].is_int, 23, 1024, 2, 6);
      c = bus_chunks[i].is_int ? int_cmd(bus_chunks[i].addr, 23 * n / 16, 23, 14) :
          point_cmd(bus_chunks[i].addr, 8 * n, 14);
      beats = 0;
      for (int l = 0; l < 16; l++) begin
        longint unsigned lo, hi;
        lo = c.addr + chunk_lane_start(p, l);
        hi = lo + (c.is_int ? 23 * 1024 / 8 : 8 * 1024);
        if (hi > c.addr + c.len) hi = c.addr + c.len;
        if (hi > lo) beats += (hi + 63) / 64 - lo / 64;
      end
      measuring = 1;
      first_ar  = 0;
      r_beats   = 0;
      chunk_load(i % 2, c.is_int, 23, 1024, 2, c.addr, c.len, 6, StOk, ", latency 200");
      measuring = 0;
      span = last_r - first_ar + 1;
      $display(
          "dma: throughput %0s chunk load C=16384 N2=4 at %0h, latency 200 %0d beats in %0d cycles (%0.1f%%)",
          kind, c.addr, r_beats, span, 100.0 * r_beats / span);
      check(r_beats == beats && span * 10 <= (beats + latency) * 11, $sformatf(
            "chunk load at %0h: %0d beats in %0d cycles, bound %0d",
            c.addr,
            r_beats,
            span,
            (beats + latency) * 11 / 10
            ));
      if (r_beats == beats && span * 10 <= (beats + latency) * 11) passed++;
    end
    fill_points(64'hC100_0fc0, 65536);
    measuring = 1;
    first_ar  = 0;
    r_beats   = 0;
    linear_load(0, 64'hC100_0fc0, 16, StOk, ", latency 200");
    measuring = 0;
    span = last_r - first_ar + 1;
    $display("dma: throughput linear load N=65536, latency 200 %0d beats in %0d cycles (%0.1f%%)",
             r_beats, span, 100.0 * r_beats / span);
    check(r_beats == 8192 && span * 10 <= (8192 + latency) * 11, "linear load, bus bound");
    if (r_beats == 8192 && span * 10 <= (8192 + latency) * 11) passed++;
    // Run stores: W beats from the first result AW to the last W beat, and the whole store from
    // its command to its completion, which waits for the last B response
    foreach (bus_runs[i]) begin
      longint unsigned started;
      w_measuring = 1;
      w_first_aw = 0;
      w_beats = 0;
      started = cycle;
      run_store_runs(bus_runs[i].addr, bus_runs[i].r_points, 2, 1, StOk, ", latency 200");
      w_measuring = 0;
      $display(
          "dma: throughput run store R=%0d N2=4 at %0h, latency 200 %0d W beats in %0d cycles (%0.1f%%), store %0d cycles",
          bus_runs[i].r_points, bus_runs[i].addr, w_beats, w_last - w_first_aw + 1,
          100.0 * w_beats / (w_last - w_first_aw + 1), store_cycles);
      check(w_beats * 10 >= (w_last - w_first_aw + 1) * 9, "run store, W beats at least 90%");
      if (w_beats * 10 >= (w_last - w_first_aw + 1) * 9) passed++;
    end

    // The passes of the schedule model at 200 cycles of latency with stalls
    begin
      string vec_path, tag;
      int fd, code;
      vec_load_t pair[2];
      int unsigned npair = 0;
      if (!$value$plusargs("chunk_vectors=%s", vec_path)) vec_path = "chunk_vectors.txt";
      fd = $fopen(vec_path, "r");
      check(fd != 0, "chunk vectors open");
      set_random_stalls(1);
      latency = 200;
      while (fd != 0) begin
        code = $fscanf(fd, "%s", tag);
        if (code != 1 || tag == "E") break;
        if (tag == "L") begin
          vec_load_t v;
          v = read_vec_load(fd);
          fill_vec_load(v);
          start_vec_load(0, v);
          wait_load(0, StOk, {"model load ", v.name});
          vec.on[0] = 0;
        end else if (tag == "S") begin
          string name;
          longint unsigned beats;
          code = $fscanf(fd, "%s", name);
          vec_store(fd, name, beats);
        end else if (tag == "P") begin
          pair[npair] = read_vec_load(fd);
          npair++;
          if (npair == 2) run_pair(pair);
        end else if (tag == "BL") begin
          vec_load_t v;
          longint unsigned beats = 0;
          v = read_vec_load(fd);
          for (int l = 0; l < 16; l++) begin
            if (v.lo[l] >= 0)
              beats += (v.cmd.addr + v.hi[l] + 63) / 64 - (v.cmd.addr + v.lo[l]) / 64;
          end
          fill_vec_load(v);
          measuring = 1;
          first_ar  = 0;
          r_beats   = 0;
          start_vec_load(0, v);
          wait_load(0, StOk, {"model load ", v.name, ", latency 200"});
          measuring = 0;
          vec.on[0] = 0;
          span = last_r - first_ar + 1;
          $display(
              "dma: throughput model chunk load %s, latency 200 %0d beats (%0d expected) in %0d cycles (%0.1f%%)",
              v.name, r_beats, beats, span, 100.0 * r_beats / span);
          check(r_beats == beats, "model chunk load beats");
        end else if (tag == "BS") begin
          string name;
          longint unsigned beats;
          code = $fscanf(fd, "%s", name);
          vec_store(fd, name, beats, 1);
          check(w_beats == beats, "model run store beats");
        end
      end
      if (fd != 0) $fclose(fd);
      check(npair == 2, "chunk load pair in the vectors");
    end

    datapath_loads();
    integer_rounds();
    linear_short_loads();
    operand_lines(75);

    // Bus misses at point offsets, unless listed as a known failure
    if (bus_misses.size() != 0) begin
      string all_misses;
      all_misses = bus_misses[0];
      for (int i = 1; i < bus_misses.size(); i++) all_misses = {all_misses, "; ", bus_misses[i]};
      if ($test$plusargs("known_point_offset_bus")) begin
        $display("dma: KNOWN FAIL point_offset_bus: %s", all_misses);
      end else begin
        check(1'b0, all_misses);
      end
    end else if ($test$plusargs("known_point_offset_bus")) begin
      $display("dma: point_offset_bus passes but is listed as a known failure");
    end
    $display("dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dma: failures");
    $finish;
  end

  // Loads through the datapath, one word per cycle on slot 0: chunk loads of every order and
  // linear loads, their error paths, and the bus use of a chunk load, which stays bound by the
  // bus because a point word is two beats
  task automatic datapath_loads();
    set_random_stalls(1);
    latency = 200;
    fill_points(64'hC000_0fc0, 4096);
    chunk_load(0, 0, 0, 256, 1, 64'hA000_0000, 8 * 2 * SegmentPoints, 3, StOk,
               ", through the datapath", 1);
    chunk_load(1, 1, 23, 64, 2, 64'hB000_0003, 23 * 4 * SegmentPoints / 16 - 5, 11, StOk,
               ", through the datapath", 1);
    chunk_load(0, 0, 0, 16, 2, 64'hA000_0008, 8 * 4 * SegmentPoints, 77, StOk,
               ", through the datapath", 1);
    linear_load(1, 64'hC000_0fc0, 12, StOk, ", through the datapath", 1);
    linear_load(0, 64'hC000_0fc0, 8, StOk, ", through the datapath", 1);
    fork
      chunk_load(0, 0, 0, 256, 2, 64'hA000_0000, 8 * 4 * SegmentPoints, 5, StOk,
                 ", through the datapath beside a linear load", 1);
      linear_load(1, 64'hC000_0fc0, 12, StOk, ", beside a chunk load through the datapath");
    join

    // Error paths
    set_byte(64'hC000_0fc0 + 8 * 700 + 7, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 700 + 6, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 700 + 5, 8'hff);
    set_byte(64'hC000_0fc0 + 8 * 700 + 4, 8'hff);
    linear_load(0, 64'hC000_0fc0, 12, StNoncanonical, ", noncanonical point through the datapath",
                1);
    fill_points(64'hC000_0fc0, 4096);
    read_err_lo = 64'hC000_0fc0 + 64 * 500;
    read_err_hi = read_err_lo + 64;
    linear_load(1, 64'hC000_0fc0, 12, StReadError, ", read error through the datapath", 1);
    read_err_lo = 0;
    read_err_hi = 0;
    begin
      load_plan_t p;
      p = chunk_plan(0, 0, 1024, 2, 1);
      p.datapath = 1'b1;
      for (int l = 0; l < 16; l++) fill_points(64'hA000_0000 + chunk_lane_start(p, l), 1024);
      start_load(0, point_cmd(64'hA000_0000, 8 * 4 * SegmentPoints, 14), p);
      repeat (500) @(posedge clk);
      load_abort[0] <= 1'b1;
      @(posedge clk);
      load_abort[0] <= 1'b0;
      wait_load(0, StAborted, "chunk load abort through the datapath");
    end
    chunk_load(0, 0, 0, 64, 2, 64'hA000_0000, 8 * 4 * SegmentPoints, 2, StOk,
               ", through the datapath after an aborted one", 1);

    // The schedule model's chunk and linear loads, and the chunk pair, through the datapath
    vector_loads("", 1'b1, 1'b0);

    // Linear loads of two chunks started together, whose words are taken one chunk after the
    // other, as the de-interleave hands them to datapath 0. Each has 8 rounds, so alternating
    // slot grants would fill all three slots with the second chunk's rounds.
    fill_points(64'hC200_0000, 2 * 16384);
    linear_pair(64'hC200_0000, 14);
    linear_pair(64'hC200_0000 + 8 * 16384, 12);

    // Bus use of a point chunk load through the datapath
    set_random_stalls(0);
    begin
      longint unsigned beats;
      load_plan_t p;
      load_cmd_t c;
      p = chunk_plan(0, 0, 1024, 2, 6);
      c = point_cmd(64'hA000_0008, 8 * 4 * SegmentPoints, 14);
      beats = 0;
      for (int l = 0; l < 16; l++) begin
        longint unsigned lo, hi;
        lo = c.addr + chunk_lane_start(p, l);
        hi = lo + 8 * 1024;
        if (hi > c.addr + c.len) hi = c.addr + c.len;
        if (hi > lo) beats += (hi + 63) / 64 - lo / 64;
      end
      measuring = 1;
      first_ar  = 0;
      r_beats   = 0;
      chunk_load(1, 0, 0, 1024, 2, c.addr, c.len, 6, StOk, ", through the datapath, latency 200",
                 1);
      measuring = 0;
      span = last_r - first_ar + 1;
      $display(
          "dma: throughput point chunk load through the datapath C=16384 N2=4, latency 200 %0d beats in %0d cycles (%0.1f%%)",
          r_beats, span, 100.0 * r_beats / span);
      check(r_beats == beats && span * 10 <= (beats + latency) * 11, $sformatf(
            "chunk load through the datapath: %0d beats in %0d cycles, bound %0d",
            r_beats,
            span,
            (beats + latency) * 11 / 10
            ));
      if (r_beats == beats && span * 10 <= (beats + latency) * 11) passed++;
    end
  endtask

  function automatic bit has_text(input string text, input string part);
    if (part.len() == 0) return 1;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // The schedule model's loads whose names hold only, alternating between the channels, and
  // its stores when stores is set. The chunk pair runs where its name holds only.
  task automatic vector_loads(input string only, input bit datapath, input bit stores);
    string vec_path, tag, name, rest, how;
    int fd, code;
    int unsigned count = 0;
    vec_load_t pair[2];
    int unsigned npair = 0;
    how = datapath ? ", through the datapath" : "";
    if (!$value$plusargs("chunk_vectors=%s", vec_path)) vec_path = "chunk_vectors.txt";
    fd = $fopen(vec_path, "r");
    check(fd != 0, "chunk vectors open");
    while (fd != 0) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "L") begin
        vec_load_t v;
        v = read_vec_load(fd);
        if (!has_text(v.name, only)) continue;
        v.plan.datapath = datapath;
        fill_vec_load(v);
        start_vec_load(count % 2, v);
        wait_load(count % 2, StOk, {"model load ", v.name, how});
        vec.on[count%2] = 0;
        count++;
      end else if (tag == "P") begin
        pair[npair] = read_vec_load(fd);
        pair[npair].plan.datapath = datapath;
        pair[npair].name = {pair[npair].name, how};
        npair++;
        if (npair == 2 && has_text(pair[0].name, only)) begin
          run_pair(pair);
          set_random_stalls(1);
        end
      end else if (tag == "S" && stores) begin
        longint unsigned beats;
        code = $fscanf(fd, "%s", name);
        if (has_text(name, only)) vec_store(fd, name, beats);
        else code = $fgets(rest, fd);
      end else begin
        code = $fgets(rest, fd);
      end
    end
    if (fd != 0) $fclose(fd);
    check(count != 0, $sformatf("chunk vectors with %s", only));
  endtask

  // Linear loads of two consecutive chunks of 2^m points on the two channels, the second one's
  // words taken only once the first load has ended
  task automatic linear_pair(input longint unsigned addr, input int unsigned m);
    load_plan_t p = '0;
    bit finished = 0;
    longint unsigned started = cycle;
    p.linear   = 1'b1;
    p.datapath = 1'b1;
    set_random_stalls(0);
    ld_stall[1] = 100;
    fork
      begin
        fork
          start_load(0, point_cmd(addr, 8 << m, m), p);
          start_load(1, point_cmd(addr + (8 << m), 8 << m, m), p);
        join
        fork
          begin
            wait_load(0, StOk, $sformatf(
                      "linear load N=%0d through the datapath, started with the next chunk", 1 << m
                      ));
            ld_stall[1] = 0;
          end
          wait_load(
              1, StOk, $sformatf(
              "linear load N=%0d through the datapath, started with the previous chunk", 1 << m));
        join
        finished = 1;
      end
      begin
        repeat (20000) @(posedge clk);
      end
    join_any
    disable fork;
    check(finished, $sformatf("linear load pair ended within 20000 cycles (%0d)", cycle - started));
    if (!finished) $fatal(1, "dma: linear load pair hung");
    ld_stall = '{0, 0};
  endtask

  // Layout build: loads and stores at N1 = 4,096, with chunks of N1 and the negacyclic forward
  // cross's lanes of N1/8 points (log_n = MaxLogN + 1)
  task automatic layout_loads();
    latency = 20;
    set_random_stalls(1);
    int_load(0, 64'h1000_0003, 300, 8, 8);
    int_load(1, 64'h1007_0005, 13000, 26, 12);
    point_load(0, 64'h3200_0018, 4096, 12);
    point_load(1, 64'h3300_0000, 3000, 12);
    run_store(64'h6100_0008, 8 * 4096, 0, 12, StOk, "point store N=4096 unaligned");
    run_store(64'h2100_0fe3, 777, 1, 8, StOk, "int store across 4 KiB");
    for (int unsigned split_log = 1; split_log <= 2; split_log++) begin
      chunk_load(0, 0, 0, 256, split_log, 64'hA000_0000, 8 * SegmentPoints << split_log, 0, StOk,
                 "");
      chunk_load(1, 0, 0, 256, split_log, 64'hA000_0008, 8 * SegmentPoints << split_log, 0, StOk,
                 ", through the datapath", 1);
      chunk_load(0, 1, 26 - split_log, 256, split_log, 64'hB000_0003,
                 (26 - split_log) * (SegmentPoints << split_log) / 16 - 3, 0, StOk,
                 ", through the datapath", 1);
    end
    fill_points(64'hC000_0fc0, 4096);
    linear_load(0, 64'hC000_0fc0, 12, StOk, "");
    linear_load(1, 64'hC000_0fc0, 12, StOk, ", through the datapath", 1);
    latency = 200;
    vector_loads("N1=4096", 1'b0, 1'b1);
    vector_loads("N1=4096", 1'b1, 1'b0);
    fill_points(64'hC200_0000, 2 * 4096);
    linear_pair(64'hC200_0000, 12);
    integer_rounds();
    linear_short_loads();
    operand_lines(50);
  endtask

  // Linear load of len bytes at any point address, zero past its end, and the beats it reads:
  // from the one holding its first byte to the one holding its last, none for an empty operand
  task automatic linear_load_len(input int s, input longint unsigned addr, input int unsigned len,
                                 input int unsigned m, input bit datapath, input string name,
                                 input status_e exp_status = StOk);
    load_plan_t p = '0;
    longint unsigned beats;
    p.linear = 1'b1;
    p.datapath = datapath;
    beats = (len == 0) ? 0 : (addr + len + 63) / 64 - addr / 64;
    measuring = 1;
    r_beats = 0;
    start_load(s, point_cmd(addr, len, m), p);
    wait_load(s, exp_status, $sformatf(
              "linear load N=%0d len=%0d addr=%0h%s%s",
              1 << m,
              len,
              addr,
              datapath ? ", through the datapath" : "",
              name
              ));
    measuring = 0;
    if (exp_status == StOk)
      check(r_beats == beats, $sformatf(
            "linear load len=%0d addr=%0h: %0d beats read, %0d expected", len, addr, r_beats, beats
            ));
  endtask

  // Linear loads off the beat grid and shorter than their chunk, as the de-interleave reads an
  // operand at any point address and up to its length only
  task automatic linear_short_loads();
    int unsigned offsets[4] = '{8, 24, 56, 0};
    set_random_stalls(1);
    latency = 20;
    fill_points(64'hC300_0000, 2 * 16384 + 16);
    foreach (offsets[i]) begin
      longint unsigned a;
      a = 64'hC300_0000 + 64'(offsets[i]);
      linear_load_len(i % 2, a, 8 * 4096, 12, 1, "");
      linear_load_len((i + 1) % 2, a, 8 * 1000, 12, i % 2 == 0, "");
      linear_load_len(i % 2, a, 8 * 2049, 12, 1, "");
      linear_load_len((i + 1) % 2, a, 8 * 5, 8, 0, "");
      linear_load_len(i % 2, a, 8 * 255, 8, 1, "");
      linear_load_len((i + 1) % 2, a, 0, 12, 1, "");
      if (MaxLogN > 12) linear_load_len(i % 2, a, 8 * (16384 - 3), 14, 1, "");
    end

    // A noncanonical point just past the end is never read
    set_byte(64'hC300_0008 + 8 * 1000 + 7, 8'hff);
    set_byte(64'hC300_0008 + 8 * 1000 + 6, 8'hff);
    set_byte(64'hC300_0008 + 8 * 1000 + 5, 8'hff);
    set_byte(64'hC300_0008 + 8 * 1000 + 4, 8'hff);
    linear_load_len(0, 64'hC300_0008, 8 * 1000, 12, 1, ", noncanonical point past its end");
    linear_load_len(1, 64'hC300_0008, 8 * 1001, 12, 1, ", noncanonical last point", StNoncanonical);
    fill_points(64'hC300_0000, 2 * 16384 + 16);

    // Two chunks off the beat grid started together
    latency = 200;
    linear_pair(64'hC300_0008, (MaxLogN > 12) ? 14 : 12);
  endtask

  // Lines of an operand. Each operand AR may only cover lines from the one holding the operand's
  // first byte to the one holding its last, and each of those lines is read once for every lane
  // of the load whose bytes it holds. So a line is read exactly once unless a lane boundary falls
  // inside it, as it does for starts off the line grid and for integer lanes of b * N / 128
  // bytes. A linear load is one run of the operand's bytes, and the lanes of a chunk load are its
  // runs of R points or digits. The expected counts come from the operand's address and length,
  // the chunk plan and the lane sizes of the load's description.
  bit lines_on = 0;
  longint unsigned lines_ar[$];
  int unsigned lines_ar_beats[$];
  int unsigned lines_expected[longint unsigned];
  int unsigned lines_read[longint unsigned];
  int unsigned lines_once = 0, lines_shared = 0;

  always @(posedge clk) begin
    if (rst_n && lines_on && arvalid && arready && arid == 1) begin
      lines_ar.push_back(araddr);
      lines_ar_beats.push_back(arlen + 1);
    end
  end

  task automatic lines_load(input int s, input load_cmd_t c, input load_plan_t p);
    longint unsigned lane_bytes, first_line, last_line, lo, hi;
    int unsigned lanes, n2_count;
    bit ok = 1;
    bit chunk;
    string name;
    chunk = !p.linear && p.chunk.split_log != 0;
    n2_count = 1 << p.chunk.split_log;
    lanes = p.linear ? 1 : (c.is_int && !chunk) ? 8 : 16;
    if (p.linear) lane_bytes = 64'(8) << c.log_n;
    else if (chunk)
      lane_bytes = c.is_int ? c.digit_bits * (64'(1) << (c.log_n - 4)) / 8 :
        64'(1) << (c.log_n - 1);
    else lane_bytes = c.is_int ? longint'(c.digit_bits) << (c.log_n - 7) : 64'(1) << (c.log_n - 1);
    first_line = c.addr / 64;
    last_line  = (c.addr + c.len - 1) / 64;
    lines_expected.delete();
    lines_read.delete();
    for (int unsigned l = 0; l < lanes; l++) begin
      // Integer chunk lanes of segments at or above N2/2 hold no digits
      if (chunk && c.is_int && l % n2_count >= n2_count / 2) continue;
      lo = c.addr + (chunk ? chunk_lane_start(p, l) : l * lane_bytes);
      hi = lo + lane_bytes;
      if (hi > c.addr + c.len) hi = c.addr + c.len;
      if (hi > lo) begin
        for (longint unsigned line = lo / 64; line <= (hi - 1) / 64; line++) begin
          if (lines_expected.exists(line)) lines_expected[line]++;
          else lines_expected[line] = 1;
        end
      end
    end
    name = $sformatf(
        "operand lines, %s%s N=%0d len=%0d addr=%0h",
        c.is_int ? $sformatf(
            "integer b=%0d", c.digit_bits
        ) : "points",
        p.linear ? ", linear load" : chunk ? $sformatf(
            ", chunk load N2=%0d offset %0h", n2_count, p.chunk.offset
        ) : "",
        1 << c.log_n,
        c.len,
        c.addr
    );
    lines_ar.delete();
    lines_ar_beats.delete();
    lines_on = 1;
    start_load(s, c, p);
    wait_load(s, StOk, name);
    lines_on = 0;
    foreach (lines_ar[i]) begin
      for (
          longint unsigned line = lines_ar[i] / 64;
          line < lines_ar[i] / 64 + lines_ar_beats[i];
          line++
      ) begin
        if (line < first_line || line > last_line) begin
          if (ok)
            $display(
                "%s: AR at %0h of %0d beats reads line %0h",
                name,
                lines_ar[i],
                lines_ar_beats[i],
                line
            );
          ok = 0;
        end
        if (lines_read.exists(line)) lines_read[line]++;
        else lines_read[line] = 1;
      end
    end
    foreach (lines_expected[line]) begin
      int unsigned got;
      got = lines_read.exists(line) ? lines_read[line] : 0;
      if (got != lines_expected[line]) begin
        if (ok)
          $display(
              "%s: line %0h read %0d times, %0d expected", name, line, got, lines_expected[line]
          );
        ok = 0;
      end
      if (lines_expected[line] == 1) lines_once++;
      else lines_shared++;
    end
    foreach (lines_read[line]) begin
      if (!lines_expected.exists(line)) ok = 0;
    end
    check(ok, {name, ": lines read"});
    if (ok) passed++;
  endtask

  // Random starts and lengths: points at any multiple of 8 bytes, integers at any byte and
  // digit width, linear loads at any point address, and chunk loads of cross passes at any
  // chunk. Lengths lie anywhere up to the operand's largest or end near a lane boundary.
  int unsigned lines_rs[3] = '{16, 64, 256};

  task automatic operand_lines(input int unsigned cases);
    set_random_stalls(1);
    lines_once   = 0;
    lines_shared = 0;
    for (int unsigned i = 0; i < cases; i++) begin
      int unsigned kind, m, b, lane, unit, r_points, split_log, chunks, n2_count;
      longint unsigned addr, len, most, run_bytes;
      bit is_int;
      load_cmd_t c;
      load_plan_t p;
      latency = $urandom_range(1) ? 20 : 200;
      kind = i % 5;
      is_int = (kind == 1 || kind == 4);
      p = '0;
      m = $urandom_range(12, 8);
      b = $urandom_range(MaxDigitBits, MinDigitBits);
      addr = 64'h1_0000_0000 + 64'(i) * 64'h40_0000 + 64'($urandom_range(4095));
      unit = is_int ? 1 : 8;
      addr = addr / unit * unit;
      if (kind < 3) begin
        p.linear = (kind == 2);
        most = is_int ? b * (1 << m) / 16 : 8 * (1 << m);
        if ($urandom_range(1)) begin
          len = unit * $urandom_range(most / unit, 1);
        end else begin
          // Near the end of lane 1 to 15, or 1 to 7 for integers
          lane = $urandom_range(is_int ? 7 : 15, 1);
          len  = is_int ? lane * (b * (1 << m) / 128) : lane * (1 << (m - 1));
          len  = len + unit * $urandom_range(2) - unit;
        end
      end else begin
        split_log = $urandom_range(2, 1);
        n2_count = 1 << split_log;
        r_points = lines_rs[$urandom_range(2)];
        chunks = (SegmentPoints << split_log) / (16 * r_points);
        b = (split_log == 1) ? 24 : 23;
        m = log2_of(16 * r_points);
        p = chunk_plan(is_int, b, r_points, split_log, $urandom_range(chunks - 1));
        most = is_int ? longint'(b) * (SegmentPoints << split_log) / 16 :
            longint'(8) * (SegmentPoints << split_log);
        run_bytes = is_int ? b * r_points / 8 : 8 * r_points;
        if ($urandom_range(1)) begin
          len = most - unit * $urandom_range(4);
        end else begin
          // Inside the run of a lane that holds data
          lane = $urandom_range(15);
          if (is_int && lane % n2_count >= n2_count / 2) lane = lane - n2_count / 2;
          len = chunk_lane_start(p, lane) + unit * $urandom_range(run_bytes / unit, 1);
        end
      end
      if (is_int) begin
        if (kind == 1) fill_random(addr, len);
        c = int_cmd(addr, len, b, m);
      end else begin
        if (kind == 3) begin
          for (int l = 0; l < 16; l++) begin
            longint unsigned rel = chunk_lane_start(p, l);
            if (rel < len)
              fill_points(addr + rel, (len - rel) / 8 < r_points ? (len - rel) / 8 : r_points);
          end
        end else fill_points(addr, len / 8);
        c = point_cmd(addr, len, m);
      end
      lines_load(i % 2, c, p);
    end
    $display("dma: operand lines, %0d cases, %0d lines read once, %0d lines at lane boundaries",
             cases, lines_once, lines_shared);
  endtask

  // Round grants of each load, from the read engine's grant lines
  int unsigned rounds_got[2];

  for (genvar s = 0; s < 2; s++) begin : g_rounds
    always @(posedge clk) begin
      if (rst_n && load_valid[s] && load_ready[s]) rounds_got[s] = 0;
      else if (rst_n && dut.round_gnt[s]) rounds_got[s]++;
    end
  end

  // Integer chunk loads read the 8 lanes of segments below N2/2 in rounds of 32 beats, so a
  // round of a lane holds 32 beats of it, and a lane of b * R / 8 bytes takes that over 32
  // rounds
  task automatic integer_rounds();
    set_random_stalls(1);
    latency = 20;
    for (int unsigned split_log = 1; split_log <= 2; split_log++) begin
      foreach (round_bits[i]) begin
        int unsigned b, r_points, most;
        load_plan_t p;
        longint unsigned addr, len;
        b = round_bits[i];
        r_points = (MaxLogN > 12 && i % 2 == 1) ? 1024 : 256;
        addr = 64'hB000_0003 + 64'(i);
        len = b * (SegmentPoints << split_log) / 16;
        p = chunk_plan(1, b, r_points, split_log, 1);
        most = 0;
        for (int l = 0; l < 16; l++) begin
          longint unsigned lo, hi;
          if (l % (1 << split_log) >= (1 << split_log) / 2) continue;
          lo = addr + chunk_lane_start(p, l);
          hi = lo + b * r_points / 8;
          if (hi > addr + len) hi = addr + len;
          if (hi > lo && (hi + 63) / 64 - lo / 64 > most) most = (hi + 63) / 64 - lo / 64;
        end
        chunk_load(i % 2, 1, b, r_points, split_log, addr, len, 1, StOk, ", through the datapath",
                   1);
        check(rounds_got[i%2] == (most + 31) / 32, $sformatf(
              "integer chunk load b=%0d R=%0d N2=%0d: %0d rounds, %0d expected",
              b,
              r_points,
              1 << split_log,
              rounds_got[i%2],
              (most + 31) / 32
              ));
        if (rounds_got[i%2] == (most + 31) / 32) passed++;
      end
    end
  endtask

  // Two chunk loads of a pass started together, each of 8 rounds, whose words are taken one
  // chunk after the other. Alternating slot grants would fill all three slots with the second
  // chunk's rounds and stop the first.
  task automatic run_pair(input vec_load_t pair[2]);
    set_random_stalls(0);
    fill_vec_load(pair[0]);
    fill_vec_load(pair[1]);
    begin
      bit finished = 0;
      longint unsigned started = cycle;
      ld_stall[1] = 100;
      fork
        begin
          fork
            start_vec_load(0, pair[0]);
            start_vec_load(1, pair[1]);
          join
          fork
            begin
              wait_load(0, StOk, {"model load ", pair[0].name, ", started with the next chunk"});
              ld_stall[1] = 0;
            end
            wait_load(1, StOk, {"model load ", pair[1].name, ", started with the previous chunk"});
          join
          finished = 1;
        end
        begin
          repeat (20000) @(posedge clk);
        end
      join_any
      disable fork;
      check(finished, $sformatf("chunk load pair ended within 20000 cycles (%0d)", cycle - started
            ));
      if (!finished) $fatal(1, "dma: chunk load pair hung");
      vec.on   = '{0, 0};
      ld_stall = '{0, 0};
    end
  endtask

  initial begin
    #2000000;
    $display(
        "wr state %0d buf %0d comm %0d writes %0d results %0d packed %b run %b flush %b rem %0d burst_empty %b aw %b w %b worder_empty %b",
        dut.u_wr.state_q, dut.u_wr.buf_count_q, dut.u_wr.committed_q, dut.u_wr.writes_q,
        dut.u_wr.results_q, dut.u_wr.pack_done, dut.u_wr.u_pack.run_q, dut.u_wr.u_pack.flush_q,
        dut.u_wr.u_pack.remaining_q, dut.u_wr.burst_empty, awvalid, wvalid, dut.u_wr.worder_empty);
    $display("dma: timeout, %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
