// AXI4 read engine: descriptor fetches, operand bursts and the gather buffer
//
// Descriptor reads use ID 0 and go straight back to the queues. Operand bursts use ID 1 and
// land in the gather buffer, which has three round slots of 256 beats (16 lanes by 16 beats for
// points, 8 lanes by 32 beats for integers). Each slot is a 1R1W RAM, so the R beat write and the
// unpackers' lane read never contend. A slot is taken for each round before its bursts go out, so
// RREADY stays high, and is given back once its last beat has been read into the lane windows.

`include "mk_assert.svh"

module mk_dma_rd
  import mk_pkg::*;
#(
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned AxiIdWidth = 4,
    localparam int unsigned BeatAddrWidth = AxiAddrWidth - AxiBeatBytesLog2,
    localparam int unsigned SlotAddrWidth = LaneIdxWidth + $clog2(MaxBurstBeats)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 read channels
    output logic [   AxiIdWidth-1:0] m_axi_arid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_arlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_arsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_arburst_o,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    input  logic [   AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [ AxiDataWidth-1:0] m_axi_rdata_i,
    // verilator lint_off UNUSEDSIGNAL  // SLVERR and DECERR both have bit 1 set
    input  logic [ AxiRespWidth-1:0] m_axi_rresp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     m_axi_rlast_i,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,

    // Descriptor reads
    input  logic                      desc_req_valid_i,
    output logic                      desc_req_ready_o,
    // verilator lint_off UNUSEDSIGNAL  // descriptors are 64-byte aligned and below 2^AxiAddrWidth
    input  logic  [HostAddrWidth-1:0] desc_req_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      desc_rsp_valid_o,
    output desc_t                     desc_rsp_data_o,
    output logic                      desc_rsp_error_o,

    // Load control, one per scratchpad
    input  logic [MaxDatapaths-1:0]                    round_req_i,
    input  logic [MaxDatapaths-1:0]                    round_active_i,
    output logic [MaxDatapaths-1:0]                    round_gnt_o,
    input  logic [MaxDatapaths-1:0]                    burst_valid_i,
    output logic [MaxDatapaths-1:0]                    burst_ready_o,
    input  logic [MaxDatapaths-1:0][BeatAddrWidth-1:0] burst_beat_i,
    input  logic [MaxDatapaths-1:0][BurstLenWidth-1:0] burst_len_i,
    input  logic [MaxDatapaths-1:0][ LaneIdxWidth-1:0] burst_lane_i,
    input  logic [MaxDatapaths-1:0][SlotAddrWidth-1:0] burst_addr_i,
    input  logic [MaxDatapaths-1:0]                    burst_last_i,
    input  logic [MaxDatapaths-1:0]                    load_end_i,
    output logic [MaxDatapaths-1:0]                    read_error_o,
    output logic [MaxDatapaths-1:0]                    drained_o,

    // Unpackers
    input  logic [MaxDatapaths-1:0]                    release_i,
    input  logic [MaxDatapaths-1:0]                    gather_req_i,
    input  logic [MaxDatapaths-1:0][RoundTagWidth-1:0] gather_round_i,
    input  logic [MaxDatapaths-1:0][SlotAddrWidth-1:0] gather_addr_i,
    output logic [MaxDatapaths-1:0]                    gather_valid_o,
    output logic [AxiDataWidth-1:0]                    gather_data_o,
    output logic [MaxDatapaths-1:0]                    arrive_valid_o,
    output logic [LaneIdxWidth-1:0]                    arrive_lane_o
);

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotIdxWidth = 2;
  localparam int unsigned SlotDepth = Lanes * MaxBurstBeats;
  localparam int unsigned MaxReads = 32;
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);
  localparam int unsigned RoundTags = 2 ** RoundTagWidth;

  typedef struct packed {
    logic                     load;
    logic [LaneIdxWidth-1:0]  lane;
    logic [SlotIdxWidth-1:0]  slot;
    logic [SlotAddrWidth-1:0] addr;
  } track_t;

  // Read address channel
  logic ar_load;
  logic ar_take_desc;
  logic ar_take_burst;
  logic burst_sel;
  logic [ReadCountWidth-1:0] reads_q;
  logic [MaxDatapaths-1:0][ReadCountWidth-1:0] load_reads_q, load_reads_d;
  logic [AxiIdWidth-1:0] ar_id_q;
  logic [AxiAddrWidth-1:0] ar_addr_q;
  logic [AxiLenWidth-1:0] ar_len_q;
  logic ar_valid_q;
  logic [SlotIdxWidth-1:0] cur_slot_q;
  logic last_gnt_q;

  // A round is granted only once the active round has taken its last burst, so the load that
  // sends bursts is always the one of the last grant. Selecting by the grant register keeps the
  // round-active inputs, and the hold buffers on them, off the burst select's wide fan-out.
  assign burst_sel = last_gnt_q;
  assign ar_load   = (!ar_valid_q || m_axi_arready_i) && (32'(reads_q) < MaxReads);

  // Request skids
  // Both requests are taken into a one-entry skid whenever it is empty, so the ready flops only
  // look at the skid. A request that finds the address slot free passes the skid by. The burst
  // takes its slot and lane with it, because a round granted while it waits moves the slot.
  typedef struct packed {
    logic [BeatAddrWidth-1:0] beat;
    logic [BurstLenWidth-1:0] len;
    track_t                   track;
  } burst_t;

  logic desc_ready_q, desc_take, desc_avail, desc_pend_q, desc_pend_d;
  logic [BeatAddrWidth-1:0] desc_beat, desc_pend_beat_q;
  // One ready copy per load control
  (* keep *) logic [MaxDatapaths-1:0] burst_ready_q;
  logic burst_take, burst_avail, burst_pend_q, burst_pend_d;
  burst_t burst_in, burst_pend_data_q, burst_next;

  assign desc_take = desc_req_valid_i && desc_ready_q;
  assign desc_avail = desc_pend_q || desc_take;
  assign desc_beat = desc_pend_q ? desc_pend_beat_q
                                 : desc_req_addr_i[AxiAddrWidth-1:AxiBeatBytesLog2];
  assign burst_take = burst_valid_i[burst_sel] && burst_ready_q[burst_sel];
  assign burst_avail = burst_pend_q || burst_take;
  assign burst_in = '{
          beat: burst_beat_i[burst_sel],
          len: burst_len_i[burst_sel],
          track: '{
              load: burst_sel,
              lane: burst_lane_i[burst_sel],
              slot: cur_slot_q,
              addr: burst_addr_i[burst_sel]
          }
      };
  assign burst_next = burst_pend_q ? burst_pend_data_q : burst_in;

  assign ar_take_desc = ar_load && desc_avail;
  assign ar_take_burst = ar_load && !desc_avail && burst_avail;
  assign desc_pend_d = desc_avail && !ar_take_desc;
  assign burst_pend_d = burst_avail && !ar_take_burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pend_q   <= 1'b0;
      desc_ready_q  <= 1'b1;
      burst_pend_q  <= 1'b0;
      burst_ready_q <= '1;
    end else begin
      desc_pend_q   <= desc_pend_d;
      desc_ready_q  <= !desc_pend_d;
      burst_pend_q  <= burst_pend_d;
      burst_ready_q <= {MaxDatapaths{!burst_pend_d}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_take && !ar_take_desc) begin
      desc_pend_beat_q <= desc_req_addr_i[AxiAddrWidth-1:AxiBeatBytesLog2];
    end
    if (burst_take && !ar_take_burst) begin
      burst_pend_data_q <= burst_in;
    end
  end

  assign desc_req_ready_o = desc_ready_q;
  assign burst_ready_o = burst_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take_desc || ar_take_burst) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take_desc) begin
      ar_id_q   <= AxiIdWidth'(RdIdRing);
      ar_addr_q <= {desc_beat, AxiBeatBytesLog2'(0)};
      ar_len_q  <= '0;
    end else if (ar_take_burst) begin
      ar_id_q   <= AxiIdWidth'(RdIdOperand);
      ar_addr_q <= {burst_next.beat, AxiBeatBytesLog2'(0)};
      ar_len_q  <= AxiLenWidth'(burst_next.len - BurstLenWidth'(1));
    end
  end

  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_arsize_o = AxiSizeWidth'(AxiBeatBytesLog2);
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arvalid_o = ar_valid_q;

  // Read data channel, registered
  logic r_valid_q;
  logic r_operand_q;
  logic [AxiDataWidth-1:0] r_data_q;
  logic r_error_q;
  logic r_last_q;
  logic r_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && r_ready_q) begin
      r_operand_q <= (m_axi_rid_i == AxiIdWidth'(RdIdOperand));
      r_data_q <= m_axi_rdata_i;
      r_error_q <= m_axi_rresp_i[AxiRespErrorBit];
      r_last_q <= m_axi_rlast_i;
    end
  end

  // Descriptor beats get a valid of their own, set from the same R handshake
  logic desc_rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_rsp_valid_q <= 1'b0;
    end else begin
      desc_rsp_valid_q <= m_axi_rvalid_i && r_ready_q && (m_axi_rid_i != AxiIdWidth'(RdIdOperand));
    end
  end

  assign m_axi_rready_o   = r_ready_q;
  assign desc_rsp_valid_o = desc_rsp_valid_q;
  assign desc_rsp_data_o  = desc_t'(r_data_q);
  assign desc_rsp_error_o = r_error_q;

  // Outstanding operand bursts in issue order
  track_t track_head;
  logic track_full, track_empty;
  logic track_pop;
  logic [BurstBeatWidth-1:0] beat_q;
  logic r_operand_beat;

  assign r_operand_beat = r_valid_q && r_operand_q;
  assign track_pop = r_operand_beat && r_last_q;

  // verilator lint_off PINCONNECTEMPTY  // the fill count is not needed
  mk_fifo #(
      .Width($bits(track_t)),
      .Depth(MaxReads)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (ar_take_burst),
      .data_i (burst_next.track),
      .full_o (track_full),
      .pop_i  (track_pop),
      .data_o (track_head),
      .empty_o(track_empty),
      .count_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (r_operand_beat) begin
      beat_q <= r_last_q ? '0 : beat_q + 1'b1;
    end
  end

  // Outstanding read counts. A load's count takes its bursts as they leave the load control,
  // so a burst still in the skid keeps the load from draining.
  logic r_done;
  assign r_done = r_valid_q && r_last_q;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      load_reads_d[s] = load_reads_q[s] + ReadCountWidth'(burst_take && burst_sel == 1'(s)) -
          ReadCountWidth'(track_pop && track_head.load == 1'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      load_reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadCountWidth'(ar_take_desc || ar_take_burst) - ReadCountWidth'(r_done);
      load_reads_q <= load_reads_d;
    end
  end

  // Load events
  // Arrivals and errors leave a register a cycle after the beat is written into its slot, and
  // the drained flag is the compare of the next count.
  logic [MaxDatapaths-1:0] drained_q, read_error_q, arrive_valid_q;
  logic [LaneIdxWidth-1:0] arrive_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '1;
      read_error_q <= '0;
      arrive_valid_q <= '0;
      arrive_lane_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        drained_q[s] <= (load_reads_d[s] == '0);
        read_error_q[s] <= r_operand_beat && track_head.load == 1'(s) && r_error_q;
        arrive_valid_q[s] <= r_operand_beat && track_head.load == 1'(s);
      end
      if (r_operand_beat) begin
        arrive_lane_q <= track_head.lane;
      end
    end
  end

  assign drained_o = drained_q;
  assign read_error_o = read_error_q;
  assign arrive_valid_o = arrive_valid_q;
  assign arrive_lane_o = arrive_lane_q;

  // Round slots
  logic [Slots-1:0] busy_q, busy_d;
  logic [Slots-1:0] owner_q;
  logic [MaxDatapaths-1:0][RoundTags-1:0][SlotIdxWidth-1:0] slot_of_q;
  logic [MaxDatapaths-1:0][RoundTagWidth-1:0] alloc_tag_q, head_tag_q;
  logic have_free;
  logic [SlotIdxWidth-1:0] free_slot;
  logic gnt_any;
  logic gnt_load;

  always_comb begin
    have_free = 1'b0;
    free_slot = '0;
    for (int unsigned i = Slots; i > 0; i--) begin
      if (!busy_q[i-1]) begin
        have_free = 1'b1;
        free_slot = SlotIdxWidth'(i - 1);
      end
    end
  end

  // Rounds alternate between two active loads. The grant leaves a register, so the round is
  // decided a cycle early: in the cycle that the active round's last burst is taken, or once no
  // round is active. Nothing is granted while a grant is on its way, because the load that got
  // it still shows its request and no round as active.
  logic [MaxDatapaths-1:0] round_gnt_q, round_gnt_d;
  logic round_closing;

  assign round_closing = burst_take && burst_last_i[burst_sel];

  always_comb begin
    gnt_any = have_free && ((round_active_i == '0) || round_closing) && (round_req_i != '0) &&
        (round_gnt_q == '0);
    if (round_req_i == 2'b11) begin
      gnt_load = !last_gnt_q;
    end else begin
      gnt_load = round_req_i[1];
    end
    round_gnt_d = '0;
    round_gnt_d[gnt_load] = gnt_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_gnt_q <= '0;
    end else begin
      round_gnt_q <= round_gnt_d;
    end
  end

  assign round_gnt_o = round_gnt_q;

  always_comb begin
    busy_d = busy_q;
    for (int unsigned s = 0; s < 2; s++) begin
      if (load_end_i[s]) begin
        for (int unsigned i = 0; i < Slots; i++) begin
          if (owner_q[i] == 1'(s)) begin
            busy_d[i] = 1'b0;
          end
        end
      end else if (release_i[s]) begin
        busy_d[slot_of_q[s][head_tag_q[s]]] = 1'b0;
      end
    end
    if (gnt_any) begin
      busy_d[free_slot] = 1'b1;
    end
  end

  // Slot age, older_q[i][j] set when slot i was granted before slot j
  logic [Slots-1:0][Slots-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (gnt_any) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        older_q[i][free_slot] <= (i != 32'(free_slot));
        older_q[free_slot][i] <= 1'b0;
      end
    end
  end

  // The unpacker of the older head round has the gather port first. Sharing it evenly would
  // stretch both rounds to twice their read time and keep two slots from the issue side.
  logic [MaxDatapaths-1:0][SlotIdxWidth-1:0] head_slot;
  logic [MaxDatapaths-1:0] holds_round;
  logic head_older;
  logic gather_first_q;

  for (genvar s = 0; s < 2; s++) begin : g_head
    assign head_slot[s]   = slot_of_q[s][head_tag_q[s]];
    assign holds_round[s] = (alloc_tag_q[s] != head_tag_q[s]);
  end

  // Compare by slot so that the unused fourth code reads zero
  always_comb begin
    head_older = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      for (int j = 0; j < Slots; j++) begin
        if (32'(head_slot[1]) == i && 32'(head_slot[0]) == j) begin
          head_older = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_first_q <= 1'b0;
    end else begin
      gather_first_q <= holds_round[1] && (!holds_round[0] || head_older);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      owner_q <= '0;
      slot_of_q <= '0;
      alloc_tag_q <= '0;
      head_tag_q <= '0;
      last_gnt_q <= 1'b0;
      cur_slot_q <= '0;
    end else begin
      busy_q <= busy_d;
      for (int unsigned s = 0; s < 2; s++) begin
        if (load_end_i[s]) begin
          alloc_tag_q[s] <= '0;
          head_tag_q[s]  <= '0;
        end else begin
          if (release_i[s]) begin
            head_tag_q[s] <= head_tag_q[s] + 1'b1;
          end
          if (gnt_any && gnt_load == 1'(s)) begin
            alloc_tag_q[s] <= alloc_tag_q[s] + 1'b1;
          end
        end
      end
      if (gnt_any) begin
        owner_q[free_slot] <= gnt_load;
        slot_of_q[gnt_load][alloc_tag_q[gnt_load]] <= free_slot;
        last_gnt_q <= gnt_load;
        cur_slot_q <= free_slot;
      end
    end
  end

  // Gather buffer
  // Each unpacker sends its lane reads on credits, at most GatherCredits of them outstanding, and
  // they wait here in a queue of that depth. A read that finds its queue empty is served at once,
  // and its data leaves the data register two cycles later. Every request returns exactly one
  // gather valid, which is also its credit. The queue of a load that ends is emptied without
  // reads, one request a cycle, because its slots are freed then.
  localparam int unsigned GatherCountWidth = $clog2(GatherCredits + 1);

  typedef struct packed {
    logic [RoundTagWidth-1:0] round;
    logic [SlotAddrWidth-1:0] addr;
  } gather_t;

  gather_t [MaxDatapaths-1:0][GatherCredits-1:0] gather_queue_q;
  logic [MaxDatapaths-1:0][GatherCountWidth-1:0] gather_count_q, gather_count_d;
  logic [MaxDatapaths-1:0] gather_flush_q, gather_flushing;
  logic [MaxDatapaths-1:0] gather_head_valid, gather_want, gather_pop;
  gather_t [MaxDatapaths-1:0] gather_in, gather_head;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      gather_in[s] = '{round: gather_round_i[s], addr: gather_addr_i[s]};
      gather_head[s] = (gather_count_q[s] == '0) ? gather_in[s] : gather_queue_q[s][0];
      gather_head_valid[s] = (gather_count_q[s] != '0) || gather_req_i[s];
      gather_flushing[s] = load_end_i[s] || gather_flush_q[s];
      gather_want[s] = gather_head_valid[s] && !gather_flushing[s];
    end
  end

  logic gather_sel;
  logic gather_any;
  logic [SlotIdxWidth-1:0] gather_slot;
  logic [SlotIdxWidth-1:0] gather_slot_q;
  logic [MaxDatapaths-1:0] gather_popped_q, gather_valid_q;
  logic [Slots-1:0][AxiDataWidth-1:0] slot_rdata;
  logic [AxiDataWidth-1:0] gather_pick, gather_data_q;

  always_comb begin
    if (gather_want == 2'b11) begin
      gather_sel = gather_first_q;
    end else begin
      gather_sel = gather_want[1];
    end
    gather_any  = (gather_want != '0);
    gather_slot = slot_of_q[gather_sel][gather_head[gather_sel].round];
    for (int unsigned s = 0; s < 2; s++) begin
      gather_pop[s] = (gather_flushing[s] && gather_head_valid[s]) ||
          (gather_any && gather_sel == 1'(s));
      gather_count_d[s] = gather_count_q[s] + GatherCountWidth'(gather_req_i[s]) -
          GatherCountWidth'(gather_pop[s]);
    end
  end

  // Queue registers, shifted on a pop
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned e = 0; e < GatherCredits; e++) begin
        if (gather_pop[s] && gather_count_q[s] > GatherCountWidth'(e + 1)) begin
          if (e + 1 < GatherCredits) begin
            gather_queue_q[s][e] <= gather_queue_q[s][e+1];
          end
        end else if (gather_req_i[s] && GatherCountWidth'(e) ==
                     gather_count_q[s] - GatherCountWidth'(gather_pop[s])) begin
          gather_queue_q[s][e] <= gather_in[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_count_q  <= '0;
      gather_flush_q  <= '0;
      gather_popped_q <= '0;
      gather_valid_q  <= '0;
      gather_slot_q   <= '0;
    end else begin
      gather_count_q <= gather_count_d;
      for (int unsigned s = 0; s < 2; s++) begin
        gather_flush_q[s] <= gather_flushing[s] && (gather_count_d[s] != '0);
      end
      gather_popped_q <= gather_pop;
      gather_valid_q  <= gather_popped_q;
      if (gather_any) begin
        gather_slot_q <= gather_slot;
      end
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    mk_ram_2p #(
        .Depth(SlotDepth),
        .Width(AxiDataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (r_operand_beat && track_head.slot == SlotIdxWidth'(i)),
        .waddr_i(track_head.addr + SlotAddrWidth'(beat_q)),
        .wdata_i(r_data_q),
        .re_i   (gather_any && gather_slot == SlotIdxWidth'(i)),
        .raddr_i(gather_head[gather_sel].addr),
        .rdata_o(slot_rdata[i])
    );
  end

  // Three slots: the loop matches codes 0 to 2 alone and leaves the unused fourth code at zero
  always_comb begin
    gather_pick = '0;
    for (int i = 0; i < Slots; i++) begin
      if (32'(gather_slot_q) == i) begin
        gather_pick = slot_rdata[i];
      end
    end
  end

  // Loaded in every cycle, because the unpackers read it only with its valid
  always_ff @(posedge clk_i) begin
    gather_data_q <= gather_pick;
  end

  assign gather_valid_o = gather_valid_q;
  assign gather_data_o  = gather_data_q;

  // Assertions
  `MK_ASSERT_HANDSHAKE(ArHandshake, m_axi_arvalid_o, m_axi_arready_i, {
                       m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}, clk_i, rst_ni)
  `MK_ASSERT(ArLenRange, m_axi_arvalid_o |-> 32'(m_axi_arlen_o) < MaxBurstBeats, clk_i, rst_ni)
  `MK_ASSERT(
      ArNoPageCross,
      m_axi_arvalid_o |-> 32'(m_axi_araddr_o[PageBytesLog2-1:AxiBeatBytesLog2]) + 32'(m_axi_arlen_o) < 2 ** PageBeatWidth,
      clk_i, rst_ni)
  `MK_ASSERT(ArAligned, m_axi_arvalid_o |-> m_axi_araddr_o[AxiBeatBytesLog2-1:0] == '0, clk_i,
             rst_ni)
  `MK_ASSERT(ReadsInRange, 32'(reads_q) <= MaxReads, clk_i, rst_ni)
  `MK_ASSERT(RIdKnown, m_axi_rvalid_i && m_axi_rready_o |-> 32'(m_axi_rid_i) < 2, clk_i, rst_ni)
  `MK_ASSERT(ROperandTracked, r_operand_beat |-> !track_empty, clk_i, rst_ni)
  `MK_ASSERT(TrackNoOverflow, ar_take_burst |-> !track_full, clk_i, rst_ni)
  `MK_ASSERT(ReadsPerLoad,
             load_reads_q[0] + load_reads_q[1] <= reads_q + ReadCountWidth'(burst_pend_q), clk_i,
             rst_ni)
  // Skids: one entry each, taken only while empty, and the ready flops say so
  `MK_ASSERT(DescSkidReady, desc_req_ready_o == !desc_pend_q, clk_i, rst_ni)
  `MK_ASSERT(BurstSkidReady, burst_ready_o == {MaxDatapaths{!burst_pend_q}}, clk_i, rst_ni)
  `MK_ASSERT(DescSkidNoOverflow, desc_take |-> !desc_pend_q, clk_i, rst_ni)
  `MK_ASSERT(BurstSkidNoOverflow, burst_take |-> !burst_pend_q, clk_i, rst_ni)
  `MK_ASSERT(BurstSkidOwnLoad, burst_pend_q |-> load_reads_q[burst_pend_data_q.track.load] != '0,
             clk_i, rst_ni)
  `MK_ASSERT(DescSkidFirst, desc_pend_q && ar_load |-> ar_take_desc, clk_i, rst_ni)
  `MK_ASSERT(RoundSlotFree, gnt_any |-> !busy_q[free_slot], clk_i, rst_ni)
  for (genvar s = 0; s < 2; s++) begin : g_release_checks
    `MK_ASSERT(
        ReleaseOwnSlot,
        release_i[s] && !load_end_i[s] |-> busy_q[head_slot[s]] && owner_q[head_slot[s]] == 1'(s),
        clk_i, rst_ni)
  end
  `MK_ASSERT(
      WriteHeldSlot,
      r_operand_beat |-> busy_q[track_head.slot] && owner_q[track_head.slot] == track_head.load,
      clk_i, rst_ni)
  `MK_ASSERT(ReadHeldSlot, gather_any |-> busy_q[gather_slot] && owner_q[gather_slot] == gather_sel,
             clk_i, rst_ni)
  `MK_ASSERT(OneRoundActive, round_active_i != 2'b11, clk_i, rst_ni)
  for (genvar s = 0; s < 2; s++) begin : g_active_checks
    `MK_ASSERT(ActiveLastGranted, round_active_i[s] |-> last_gnt_q == 1'(s), clk_i, rst_ni)
  end
  // Round grants: one at a time and only on a request. The load control registers its round
  // request from its next state, so a load asks no more in the cycle after its grant arrives.
  `MK_ASSERT(RoundGrantOne, $onehot0(round_gnt_o), clk_i, rst_ni)
  `MK_ASSERT(RoundGrantOnRequest, (round_gnt_d & ~round_req_i) == '0, clk_i, rst_ni)
  `MK_ASSERT(RoundGrantApart, round_gnt_o != '0 |-> round_gnt_d == '0, clk_i, rst_ni)
  // An early grant only follows the last burst of the round that was active
  `MK_ASSERT(RoundCloseLast, round_closing |=> round_active_i == '0, clk_i, rst_ni)
  for (genvar s = 0; s < 2; s++) begin : g_round_checks
    `MK_ASSERT(RoundGrantOnce, round_gnt_o[s] |=> !round_req_i[s], clk_i, rst_ni)
  end
  // Gather queues: never past the credits, and a flush only once the load has ended
  for (genvar s = 0; s < 2; s++) begin : g_gather_checks
    `MK_ASSERT(GatherNoOverflow, 32'(gather_count_q[s]) + 32'(gather_req_i[s]) <= GatherCredits,
               clk_i, rst_ni)
    `MK_ASSERT(GatherNoUnderflow, gather_pop[s] |-> gather_head_valid[s], clk_i, rst_ni)
    `MK_ASSERT(GatherFlushDrains, gather_flush_q[s] |-> gather_count_q[s] != '0, clk_i, rst_ni)
  end
  `MK_ASSERT(BurstFromActive, burst_valid_i != '0 |-> (burst_valid_i & ~round_active_i) == '0,
             clk_i, rst_ni)
  `MK_ASSERT_KNOWN(DescReqKnown, desc_req_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(RValidKnown, m_axi_rvalid_i, clk_i, rst_ni)

endmodule
