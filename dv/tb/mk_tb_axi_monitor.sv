// Passive AXI4 protocol checks at the engine's manager port, kept apart from the memory model

`include "mk_assert.svh"

// The checker updates its queues in place within one clock edge
/* verilator lint_off BLKSEQ */
// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */

module mk_tb_axi_monitor
  import mk_pkg::*;
#(
    parameter int unsigned AddrWidth = 48,
    parameter int unsigned IdWidth   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  IdWidth-1:0] awid_i,
    input logic [AddrWidth-1:0] awaddr_i,
    input logic [          7:0] awlen_i,
    input logic                 awvalid_i,
    input logic                 awready_i,

    input logic [AxiDataWidth-1:0] wdata_i,
    input logic [AxiStrbWidth-1:0] wstrb_i,
    input logic                    wlast_i,
    input logic                    wvalid_i,
    input logic                    wready_i,

    input logic [IdWidth-1:0] bid_i,
    input logic [        1:0] bresp_i,
    input logic               bvalid_i,
    input logic               bready_i,

    input logic [  IdWidth-1:0] arid_i,
    input logic [AddrWidth-1:0] araddr_i,
    input logic [          7:0] arlen_i,
    input logic                 arvalid_i,
    input logic                 arready_i,

    input logic [     IdWidth-1:0] rid_i,
    input logic [AxiDataWidth-1:0] rdata_i,
    input logic [             1:0] rresp_i,
    input logic                    rlast_i,
    input logic                    rvalid_i,
    input logic                    rready_i
);

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned MaxReads = 32;
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned RecordBytes = 16;

  typedef struct {
    logic [IdWidth-1:0] id;
    logic [63:0]        addr;
    logic [7:0]         len;
  } request_t;

  // Reads per ID, oldest first, and beats already returned of the oldest
  int unsigned read_len[NumIds][$];
  int unsigned read_beat[NumIds];
  int reads_open = 0;

  // Write addresses and write data bursts not yet paired, in issue order
  request_t aw_open[$];
  int unsigned w_bursts[$];
  int unsigned w_beats = 0;
  int unsigned w_first_strb_beat = 0;

  // Writes whose address and last beat are both in, per ID, waiting for B
  int unsigned b_pending[NumIds];
  int writes_open = 0;

  int errors = 0;
  longint unsigned handshakes = 0;

  function automatic void fail(input string message);
    $display("ERROR: axi monitor: %s (time %0t)", message, $time);
    errors++;
  endfunction

  function automatic bit is_record_strobe(input logic [AxiStrbWidth-1:0] strb);
    for (int group = 0; group < AxiStrbWidth / RecordBytes; group++) begin
      if (strb == AxiStrbWidth'({RecordBytes{1'b1}}) << (group * RecordBytes)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pairs W bursts with their write addresses in order
  function automatic void pair_bursts();
    while (aw_open.size() > 0 && w_bursts.size() > 0) begin
      request_t aw;
      int unsigned beats;
      aw = aw_open.pop_front();
      beats = w_bursts.pop_front();
      if (beats != int'(aw.len) + 1) begin
        fail($sformatf(
             "write burst at %h id %0d has len %0d and %0d W beats", aw.addr, aw.id, aw.len, beats
             ));
      end
      b_pending[aw.id]++;
    end
  endfunction

  function automatic void clear();
    for (int id = 0; id < NumIds; id++) begin
      read_len[id].delete();
      read_beat[id] = 0;
      b_pending[id] = 0;
    end
    aw_open.delete();
    w_bursts.delete();
    w_beats = 0;
    reads_open = 0;
    writes_open = 0;
  endfunction

  // Nothing requested and not answered, and no W data without its address
  function automatic bit idle();
    return reads_open == 0 && writes_open == 0 && w_beats == 0 && w_bursts.size() == 0;
  endfunction

  function automatic string open_summary();
    return $sformatf(
        "%0d reads, %0d writes, %0d unpaired W bursts and %0d W beats open",
        reads_open,
        writes_open,
        w_bursts.size(),
        w_beats
    );
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin

      // Read requests
      if (arvalid_i && arready_i) begin
        handshakes++;
        if (arid_i == IdWidth'(RdIdRing) && arlen_i != 8'd0) begin
          fail($sformatf("descriptor read at %h has len %0d", araddr_i, arlen_i));
        end
        read_len[arid_i].push_back(int'(arlen_i));
        reads_open++;
        if (reads_open > MaxReads) fail($sformatf("%0d reads outstanding", reads_open));
      end

      // Read data, in order per ID and only for a request
      if (rvalid_i && rready_i) begin
        handshakes++;
        if (read_len[rid_i].size() == 0) begin
          fail($sformatf("R beat for id %0d with no read outstanding", rid_i));
        end else begin
          if (rlast_i != (read_beat[rid_i] == read_len[rid_i][0])) begin
            fail($sformatf(
                 "RLAST %0b at beat %0d of a read of len %0d, id %0d",
                 rlast_i,
                 read_beat[rid_i],
                 read_len[rid_i][0],
                 rid_i
                 ));
          end
          if (read_beat[rid_i] == read_len[rid_i][0]) begin
            void'(read_len[rid_i].pop_front());
            read_beat[rid_i] = 0;
            reads_open--;
          end else begin
            read_beat[rid_i]++;
          end
        end
      end

      // Write requests
      if (awvalid_i && awready_i) begin
        request_t aw;
        handshakes++;
        if (awid_i == IdWidth'(WrIdCompletion) && awlen_i != 8'd0) begin
          fail($sformatf("record write at %h has len %0d", awaddr_i, awlen_i));
        end
        aw.id   = awid_i;
        aw.addr = 64'(awaddr_i);
        aw.len  = awlen_i;
        aw_open.push_back(aw);
        writes_open++;
        if (writes_open > MaxWrites) fail($sformatf("%0d writes outstanding", writes_open));
      end

      // Write data
      if (wvalid_i && wready_i) begin
        handshakes++;
        for (int i = 0; i < AxiStrbWidth; i++) begin
          if (wstrb_i[i] && $isunknown(wdata_i[8*i+:8])) begin
            fail($sformatf("W byte %0d strobed with unknown data", i));
            break;
          end
        end
        // A record beat is the oldest unpaired address, or a later one once W runs ahead
        if (aw_open.size() > w_bursts.size() &&
            aw_open[w_bursts.size()].id == IdWidth'(WrIdCompletion) &&
            !is_record_strobe(
                wstrb_i
            )) begin
          fail($sformatf("record beat with strobes %h", wstrb_i));
        end
        w_beats++;
        if (wlast_i) begin
          w_bursts.push_back(w_beats);
          w_beats = 0;
        end
      end
      pair_bursts();

      // Write responses, only once both the address and the last beat are in
      if (bvalid_i && bready_i) begin
        handshakes++;
        if (b_pending[bid_i] == 0) begin
          fail($sformatf("B for id %0d before its write address and last beat", bid_i));
        end else begin
          b_pending[bid_i]--;
          writes_open--;
        end
      end
    end
  end

  // Subordinate side of the handshakes, which the memory model drives
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i |=>
      rvalid_i && $stable(
      {rid_i, rdata_i, rresp_i, rlast_i}
  ))
  else fail("R changed before ready");

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i |=>
      bvalid_i && $stable(
      {bid_i, bresp_i}
  ))
  else fail("B changed before ready");

  // The engine reserves room for every read and write response it issues
  a_r_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> rready_i)
  else fail("R held off by the engine");

  a_b_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> bready_i)
  else fail("B held off by the engine");

endmodule
