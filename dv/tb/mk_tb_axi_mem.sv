// Sparse AXI4 memory with latency, stalls, error ranges and protocol checks

`include "mk_assert.svh"

// The model updates its queues in place within one clock edge
/* verilator lint_off BLKSEQ */
// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
// Whole transaction records are passed where a function reads only some fields
/* verilator lint_off UNUSEDSIGNAL */

module mk_tb_axi_mem
  import mk_pkg::*;
#(
    parameter int unsigned AddrWidth = 48,
    parameter int unsigned IdWidth   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  IdWidth-1:0] awid_i,
    input  logic [AddrWidth-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,
    input  logic                 awvalid_i,
    output logic                 awready_o,

    input  logic [AxiDataWidth-1:0] wdata_i,
    input  logic [AxiStrbWidth-1:0] wstrb_i,
    input  logic                    wlast_i,
    input  logic                    wvalid_i,
    output logic                    wready_o,

    output logic [IdWidth-1:0] bid_o,
    output logic [        1:0] bresp_o,
    output logic               bvalid_o,
    input  logic               bready_i,

    input  logic [  IdWidth-1:0] arid_i,
    input  logic [AddrWidth-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    input  logic [          2:0] arsize_i,
    input  logic [          1:0] arburst_i,
    input  logic                 arvalid_i,
    output logic                 arready_o,

    output logic [     IdWidth-1:0] rid_o,
    output logic [AxiDataWidth-1:0] rdata_o,
    output logic [             1:0] rresp_o,
    output logic                    rlast_o,
    output logic                    rvalid_o,
    input  logic                    rready_i
);

  localparam int unsigned BeatBytes = AxiStrbWidth;
  localparam int unsigned MaxReads = 32;
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned WriteBuffer = 64;

  // Error range kinds, as the command files give them
  localparam int unsigned ReadSlvErr = 1;
  localparam int unsigned ReadDecErr = 2;
  localparam int unsigned WriteSlvErr = 3;
  localparam int unsigned WriteDecErr = 4;
  localparam int unsigned ReadForbidden = 5;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [63:0]        addr;
    logic [7:0]         len;
    logic [7:0]         beat;
    logic [63:0]        due;
  } read_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [63:0]        addr;
    logic [7:0]         len;
  } aw_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } w_t;

  typedef struct packed {
    logic [IdWidth-1:0]                         id;
    logic [1:0]                                 resp;
    logic [63:0]                                due;
    logic [63:0]                                addr;
    logic [7:0]                                 len;
    logic                                       committed;
    logic [MaxBurstBeats-1:0][AxiDataWidth-1:0] data;
    logic [MaxBurstBeats-1:0][AxiStrbWidth-1:0] strb;
  } b_t;

  // Settings
  int unsigned rd_latency = 20;
  int unsigned rd_jitter = 0;
  int unsigned ar_stall = 0;
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned r_gap = 0;
  int unsigned b_gap = 0;
  int unsigned b_latency = 0;
  int unsigned b_jitter = 4;
  bit commit_at_b = 1'b0;
  bit interleave = 1'b0;
  // The oldest due read or response goes first instead of a random one, so
  // that a run repeats cycle for cycle
  bit oldest_first = 1'b0;
  // Fixed patterns that hold WREADY low, and B responses and R beats back,
  // for the first cycles of every period, counted from the last change of a
  // pattern
  int unsigned w_period = 0;
  int unsigned w_hold = 0;
  int unsigned b_period = 0;
  int unsigned b_hold = 0;
  int unsigned r_period = 0;
  int unsigned r_hold = 0;
  longint unsigned pattern_start = 0;

  // Contents and ranges
  logic [7:0] mem[logic [63:0]];
  logic [63:0] allow_lo[$];
  logic [63:0] allow_hi[$];
  logic [63:0] read_lo[$];
  logic [63:0] read_hi[$];
  logic [63:0] error_lo[$];
  logic [63:0] error_hi[$];
  int unsigned error_kind[$];

  // Transactions in flight
  read_t reads[$];
  aw_t aws[$];
  w_t ws[$];
  b_t bs[$];
  b_t building;
  int unsigned w_beat;
  longint unsigned now = 0;
  logic r_locked;
  logic [IdWidth-1:0] r_lock_id;

  int errors = 0;
  int reads_outstanding;
  int writes_outstanding;

  function automatic void fail(input string message);
    $display("ERROR: axi memory: %s (time %0t)", message, $time);
    errors++;
  endfunction

  function automatic logic [7:0] read_byte(input logic [63:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void write_byte(input logic [63:0] addr, input logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic void allow(input logic [63:0] addr, input logic [63:0] length);
    allow_lo.push_back(addr);
    allow_hi.push_back(addr + length);
  endfunction

  function automatic void allow_clear();
    allow_lo.delete();
    allow_hi.delete();
  endfunction

  // Reads are open to the lines that hold a byte of these ranges
  function automatic void read_allow(input logic [63:0] addr, input logic [63:0] length);
    read_lo.push_back(addr);
    read_hi.push_back(addr + length);
  endfunction

  function automatic void add_error(input logic [63:0] addr, input logic [63:0] length,
                                    input int unsigned kind);
    error_lo.push_back(addr);
    error_hi.push_back(addr + length);
    error_kind.push_back(kind);
  endfunction

  function automatic void clear_errors();
    error_lo.delete();
    error_hi.delete();
    error_kind.delete();
  endfunction

  function automatic int unsigned range_kind(input logic [63:0] addr, input logic [63:0] length,
                                             input bit write);
    for (int i = 0; i < error_lo.size(); i++) begin
      if (addr < error_hi[i] && error_lo[i] < addr + length &&
          ((error_kind[i] >= WriteSlvErr && error_kind[i] <= WriteDecErr) == write)) begin
        return error_kind[i];
      end
    end
    return 0;
  endfunction

  // A write error range answers a beat only where the beat writes into it, so
  // a record that shares its 64-byte line with a failing one is not failed too
  function automatic int unsigned write_kind(input logic [63:0] addr,
                                             input logic [AxiStrbWidth-1:0] strb);
    for (int i = 0; i < BeatBytes; i++) begin
      int unsigned kind;
      if (!strb[i]) continue;
      kind = range_kind(addr + 64'(i), 64'd1, 1'b1);
      if (kind != 0) return kind;
    end
    return 0;
  endfunction

  function automatic bit allowed(input logic [63:0] addr);
    for (int i = 0; i < allow_lo.size(); i++) begin
      if (addr >= allow_lo[i] && addr < allow_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_needed(input logic [63:0] line);
    for (int i = 0; i < read_lo.size(); i++) begin
      if (line < read_hi[i] && read_lo[i] < line + BeatBytes) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_writable(input logic [63:0] line);
    for (int i = 0; i < allow_lo.size(); i++) begin
      if (line < allow_hi[i] && allow_lo[i] < line + BeatBytes) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Last byte of the nearest read range below a line, for the message
  function automatic logic [63:0] last_byte_below(input logic [63:0] line);
    logic [63:0] nearest;
    nearest = '0;
    for (int i = 0; i < read_lo.size(); i++) begin
      if (read_hi[i] <= line && read_hi[i] > nearest) nearest = read_hi[i];
    end
    return nearest - 64'd1;
  endfunction

  function automatic void check_read_lines(input logic [63:0] addr, input logic [7:0] len);
    for (int beat = 0; beat <= int'(len); beat++) begin
      logic [63:0] line;
      line = addr + 64'(beat) * BeatBytes;
      if (!line_needed(line)) begin
        logic [63:0] below;
        below = last_byte_below(line);
        fail($sformatf(
             "read burst at %h len %0d takes line %h, outside the jobs' ranges", addr, len, line));
        $display("  the nearest range below the line ends at byte %h", below);
        break;
      end
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit held(input int unsigned period, input int unsigned hold);
    if (period == 0) return 1'b0;
    return (now - pattern_start) % 64'(period) < 64'(hold);
  endfunction

  function automatic void check_burst(input string channel, input logic [IdWidth-1:0] id,
                                      input logic [63:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    if (size != 3'(AxiBeatBytesLog2)) fail($sformatf("%s size %0d", channel, size));
    if (burst != AxiBurstIncr) fail($sformatf("%s burst type %0d", channel, burst));
    if (len > 8'(MaxBurstBeats - 1)) fail($sformatf("%s len %0d", channel, len));
    if (addr[5:0] != 6'd0) fail($sformatf("%s address %h not beat aligned", channel, addr));
    if (64'(addr[11:0]) + (64'(len) + 1) * BeatBytes > 64'd4096) begin
      fail($sformatf("%s burst at %h len %0d crosses 4 KiB", channel, addr, len));
    end
    if (id > 1) fail($sformatf("%s id %0d", channel, id));
  endfunction

  function automatic void commit(input b_t burst);
    for (int beat = 0; beat <= int'(burst.len); beat++) begin
      for (int i = 0; i < BeatBytes; i++) begin
        if (burst.strb[beat][i]) begin
          mem[burst.addr+64'(beat*BeatBytes+i)] = burst.data[beat][8*i+:8];
        end
      end
    end
  endfunction

  // Index of the oldest entry of each ID that is due, chosen at random
  function automatic int pick_read();
    int candidates[$];
    logic [(1<<IdWidth)-1:0] seen;
    seen = '0;
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= now && (interleave || !r_locked || reads[i].id == r_lock_id)) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) return -1;
    if (oldest_first) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_response();
    int candidates[$];
    logic [(1<<IdWidth)-1:0] seen;
    seen = '0;
    for (int i = 0; i < bs.size(); i++) begin
      if (!seen[bs[i].id]) begin
        seen[bs[i].id] = 1'b1;
        if (bs[i].due <= now) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (oldest_first) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic logic [AxiDataWidth-1:0] beat_data(input logic [63:0] addr);
    logic [AxiDataWidth-1:0] data;
    for (int i = 0; i < BeatBytes; i++) data[8*i+:8] = read_byte(addr + 64'(i));
    return data;
  endfunction

  function automatic void present_read(input int index);
    read_t entry;
    logic [63:0] addr;
    int unsigned kind;
    entry = reads[index];
    addr  = entry.addr + 64'(entry.beat) * BeatBytes;
    kind  = range_kind(addr, 64'(BeatBytes), 1'b0);
    rid_o <= entry.id;
    rlast_o <= entry.beat == entry.len;
    rvalid_o <= 1'b1;
    rdata_o <= kind != 0 ? {(AxiDataWidth / 32) {32'hDEAD_BEEF}} : beat_data(addr);
    rresp_o <= kind == ReadSlvErr ? AxiRespSlvErr : kind == ReadDecErr ? AxiRespDecErr : AxiRespOkay;
    // The lock follows every burst, so that a change of the interleave setting
    // in mid-burst never leaves it set
    r_locked <= entry.beat != entry.len;
    r_lock_id <= entry.id;
  endfunction

  // Accept W beats for the oldest AW burst
  function automatic void pair_writes();
    while (aws.size() > 0 && ws.size() > 0) begin
      aw_t aw;
      w_t w;
      logic [63:0] addr;
      aw = aws[0];
      w = ws.pop_front();
      addr = aw.addr + 64'(w_beat) * BeatBytes;
      if (w_beat == 0) begin
        building = b_t'(0);
        building.id = aw.id;
        building.addr = aw.addr;
        building.len = aw.len;
      end
      if (w.last != (w_beat == int'(aw.len))) begin
        fail($sformatf(
             "WLAST %0b at beat %0d of burst at %h len %0d", w.last, w_beat, aw.addr, aw.len));
      end
      // A beat without strobes still must not address a line the jobs do not write
      if (!line_writable(addr)) begin
        fail($sformatf("write beat on line %h outside the allowed ranges", addr));
      end
      for (int i = 0; i < BeatBytes; i++) begin
        if (w.strb[i] && !allowed(addr + 64'(i))) begin
          fail($sformatf("write strobe outside the allowed ranges at %h", addr + 64'(i)));
          break;
        end
      end
      if (write_kind(addr, w.strb) == WriteSlvErr) building.resp = AxiRespSlvErr;
      if (write_kind(addr, w.strb) == WriteDecErr) building.resp = AxiRespDecErr;
      building.data[w_beat] = w.data;
      building.strb[w_beat] = w.strb;
      if (w_beat == int'(aw.len)) begin
        void'(aws.pop_front());
        w_beat = 0;
        building.due = now + 64'(b_latency) + 64'($urandom % (b_jitter == 0 ? 1 : b_jitter));
        if (!commit_at_b && building.resp == AxiRespOkay) begin
          commit(building);
          building.committed = 1'b1;
        end
        bs.push_back(building);
      end else begin
        w_beat++;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      aws.delete();
      ws.delete();
      bs.delete();
      w_beat = 0;
      r_locked <= 1'b0;
      r_lock_id <= '0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      int index;
      now++;

      // Requests
      if (arvalid_i && arready_o) begin
        read_t entry;
        check_burst("AR", arid_i, 64'(araddr_i), arlen_i, arsize_i, arburst_i);
        if (range_kind(64'(araddr_i), (64'(arlen_i) + 1) * BeatBytes, 1'b0) == ReadForbidden) begin
          fail($sformatf("read of forbidden address %h", araddr_i));
        end
        check_read_lines(64'(araddr_i), arlen_i);
        entry.id   = arid_i;
        entry.addr = 64'(araddr_i);
        entry.len  = arlen_i;
        entry.beat = '0;
        entry.due  = now + 64'(rd_latency) + (rd_jitter != 0 ? 64'($urandom % rd_jitter) : 64'd0);
        reads.push_back(entry);
        if (reads.size() > MaxReads) fail($sformatf("%0d reads outstanding", reads.size()));
      end
      if (awvalid_i && awready_o) begin
        aw_t entry;
        check_burst("AW", awid_i, 64'(awaddr_i), awlen_i, awsize_i, awburst_i);
        entry.id   = awid_i;
        entry.addr = 64'(awaddr_i);
        entry.len  = awlen_i;
        aws.push_back(entry);
        if (aws.size() + bs.size() > MaxWrites) begin
          fail($sformatf("%0d writes outstanding", aws.size() + bs.size()));
        end
      end
      if (wvalid_i && wready_o) ws.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
      pair_writes();

      // Read data
      if (rvalid_o && rready_i) begin
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].id == rid_o) begin
            if (reads[i].beat == reads[i].len) reads.delete(i);
            else reads[i].beat++;
            break;
          end
        end
      end
      if (!rvalid_o || rready_i) begin
        index = chance(r_gap) || held(r_period, r_hold) ? -1 : pick_read();
        if (index >= 0) present_read(index);
        else rvalid_o <= 1'b0;
      end

      // Write responses
      if (bvalid_o && bready_i) begin
        for (int i = 0; i < bs.size(); i++) begin
          if (bs[i].id == bid_o) begin
            if (!bs[i].committed && bs[i].resp == AxiRespOkay) commit(bs[i]);
            bs.delete(i);
            break;
          end
        end
      end
      if (!bvalid_o || bready_i) begin
        index = chance(b_gap) || held(b_period, b_hold) ? -1 : pick_response();
        if (index >= 0) begin
          bid_o <= bs[index].id;
          bresp_o <= bs[index].resp;
          bvalid_o <= 1'b1;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      awready_o <= !chance(aw_stall);
      wready_o  <= ws.size() < WriteBuffer && !chance(w_stall) && !held(w_period, w_hold);
      arready_o <= !chance(ar_stall);
      reads_outstanding  = reads.size();
      writes_outstanding = aws.size() + bs.size();
    end
  end

  // Manager side of the handshakes
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (awvalid_i !== 1'b0 || wvalid_i !== 1'b0 || arvalid_i !== 1'b0) begin
        fail("AXI4 valid high during reset");
      end
      if (bready_i !== 1'b0 || rready_i !== 1'b0) fail("AXI4 ready high during reset");
    end else if ($isunknown({awvalid_i, wvalid_i, arvalid_i, bready_i, rready_i})) begin
      fail("AXI4 valid or ready unknown");
    end
  end

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_o |=>
      awvalid_i && $stable(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else fail("AW changed before ready");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_o |=>
      wvalid_i && $stable(
      {wdata_i, wstrb_i, wlast_i}
  ))
  else fail("W changed before ready");

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_o |=>
      arvalid_i && $stable(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else fail("AR changed before ready");

  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i |-> !$isunknown(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else fail("AW payload unknown");

  a_ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |-> !$isunknown(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else fail("AR payload unknown");

  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> !$isunknown(
      {wstrb_i, wlast_i}
  ))
  else fail("W strobes unknown");

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + 1));
  end

endmodule
