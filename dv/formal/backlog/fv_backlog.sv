// Backlog harness: one address generator driving one switcher at a fixed size

// The environment is the address generator proof's, with every stall a free
// input: commands of any kind, aborts, twiddle factors that arrive in any
// cycle after their request, a load source and the store's back-pressure.
// The switcher's writes go back to the address generator as in the engine,
// and a free hold on the room stands for the other switcher's room in the
// default build.
// The properties sit in mk_swr and its bank FIFOs under MK_SWR_ROOM_KEPT: reads
// come only with room, the backlog of both bank FIFOs never passes the FIFO
// depth, and no push ever finds a full RAM.
module fv_backlog
  import mk_pkg::*;
#(
    parameter int unsigned LogN = 9,
    // verilator lint_off VARHIDDEN
    // Named as on mk_agu, which it is passed to
    parameter int unsigned MinLogN = 8
    // verilator lint_on VARHIDDEN
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Commands
    input  logic                        cmd_valid_i,
    input  agu_op_e                     cmd_op_i,
    input  xform_e                      cmd_xform_i,
    input  logic    [StageIdxWidth-1:0] cmd_stage_i,
    input  logic                        cmd_negacyclic_i,
    input  logic                        cmd_twist_i,
    output logic                        cmd_ready_o,
    input  logic                        abort_i,
    output logic                        done_o,
    // Environment
    input  logic                        tw_avail_i,
    input  logic                        tw_req_ready_i,
    input  logic                        tw_ld_avail_i,
    input  logic                        tw_ld_req_ready_i,
    input  logic                        st_ready_i,
    input  logic    [              1:0] ld_offer_i,
    // Reads held for other reasons: the other switcher's room, the route
    input  logic                        hold_i,
    output logic                        room_o
);

  localparam int unsigned MaxLogN = 12;
  localparam int unsigned Width = LogN - 4;
  localparam int unsigned Words = 1 << Width;
  localparam int unsigned Stages = (LogN + 3) / 4;
  localparam int unsigned CountWidth = Width + 2;

  typedef logic [CountWidth-1:0] count_t;

  // Pending command
  logic      pend_q;
  pass_cmd_t pend_cmd_q;
  pass_cmd_t cmd;
  logic      dut_ready;
  logic      accept;

  always_comb begin
    cmd            = '0;
    cmd.op         = (cmd_op_i == AguIdle) ? AguStage : cmd_op_i;
    cmd.xform      = cmd_xform_i;
    cmd.log_n      = log_n_t'(LogN);
    cmd.stage      = (32'(cmd_stage_i) < Stages) ? cmd_stage_i : StageIdxWidth'(Stages - 1);
    cmd.negacyclic = cmd_negacyclic_i;
    cmd.twist      = cmd_twist_i;
  end

  // As the sequencer does, no pass is offered while the abort is high
  assign cmd_ready_o = !pend_q;
  assign accept = pend_q && !abort_i && dut_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= 1'b0;
      pend_cmd_q <= '0;
    end else if (!pend_q) begin
      pend_q     <= cmd_valid_i;
      pend_cmd_q <= cmd;
    end else if (accept) begin
      pend_q <= 1'b0;
    end
  end

  // Load source, words in location order
  count_t       ld_next_q;
  logic   [1:0] ld_hold_q;
  logic   [1:0] ld_valid;
  logic         ld_ready;
  loc_t   [1:0] ld_index;
  count_t       ld_left;

  assign ld_left = count_t'(Words) - ld_next_q;
  assign ld_index[0] = loc_t'(ld_next_q);
  assign ld_index[1] = loc_t'(ld_next_q) + 1'b1;
  assign ld_valid[0] = (ld_left != '0) && (ld_offer_i[0] || ld_hold_q[0]);
  assign ld_valid[1] = ld_valid[0] && (ld_left > count_t'(1)) && (^ld_index[0] != ^ld_index[1])
                    && (ld_offer_i[1] || ld_hold_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_next_q <= '0;
      ld_hold_q <= '0;
    end else begin
      ld_hold_q <= ld_valid & ~{2{ld_ready}};
      if (accept && pend_cmd_q.op == AguLoad) begin
        ld_next_q <= '0;
      end else if (ld_ready) begin
        ld_next_q <= ld_next_q + count_t'(ld_valid[0]) + count_t'(ld_valid[1]);
      end
    end
  end

  // Twiddle factors, available only once requested. The generator registers
  // its claims, so the claim on its way is taken off the tokens.
  logic   tw_req_valid;
  logic   tw_claim;
  logic   tw_ld_req_valid;
  logic   tw_ld_claim;
  count_t tw_tokens_q;
  count_t tw_ld_tokens_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_tokens_q    <= '0;
      tw_ld_tokens_q <= '0;
    end else if (abort_i) begin
      tw_tokens_q    <= '0;
      tw_ld_tokens_q <= '0;
    end else begin
      tw_tokens_q <= tw_tokens_q + count_t'(tw_req_valid && tw_req_ready_i) - count_t'(tw_claim);
      tw_ld_tokens_q <= tw_ld_tokens_q + count_t'(tw_ld_req_valid && tw_ld_req_ready_i)
                      - count_t'(tw_ld_claim);
    end
  end

  // Address generator and switcher, closed as in the engine
  logic      rd_valid;
  spm_loc_t  rd_loc;
  swr_mode_t swr_mode;
  logic      swr_valid;
  word_tag_t swr_tag;
  logic      wr_valid;
  logic      room;

  // Outputs the checks never look at stay open, so the proofs drop their logic
  /* verilator lint_off PINCONNECTEMPTY */
  mk_agu #(
      .MaxLogN(MaxLogN),
      .Index  (0),
      .MinLogN(MinLogN)
  ) u_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (pend_q && !abort_i),
      .cmd_ready_o      (dut_ready),
      .cmd_i            (pend_cmd_q),
      .done_o           (done_o),
      .abort_i          (abort_i),
      .rd_valid_o       (rd_valid),
      .rd_loc_o         (rd_loc),
      .bu_mode_o        (),
      .mm_sel_o         (),
      .swr_mode_o       (swr_mode),
      .swr_valid_o      (swr_valid),
      .swr_tag_o        (swr_tag),
      .wr_done_i        (wr_valid),
      .wb_room_i        (room && !hold_i),
      .tw_req_valid_o   (tw_req_valid),
      .tw_req_ready_i   (tw_req_ready_i),
      .tw_req_o         (),
      .tw_avail_i       (tw_avail_i && tw_tokens_q > count_t'(tw_claim)),
      .tw_claim_o       (tw_claim),
      .tw_pop_o         (),
      .ld_valid_i       (ld_valid),
      .ld_ready_o       (ld_ready),
      .ld_index_i       (ld_index),
      .ld_data_i        ('0),
      .ld_wr_valid_o    (),
      .ld_wr_addr_o     (),
      .ld_wr_data_o     (),
      .tl_valid_o       (),
      .tl_data_o        (),
      .tw_ld_req_valid_o(tw_ld_req_valid),
      .tw_ld_req_ready_i(tw_ld_req_ready_i),
      .tw_ld_req_o      (),
      .tw_ld_avail_i    (tw_ld_avail_i && tw_ld_tokens_q > count_t'(tw_ld_claim)),
      .tw_ld_claim_o    (tw_ld_claim),
      .tw_ld_pop_o      (),
      .st_ready_i       (st_ready_i),
      .st_valid_o       (),
      .st_loc_o         ()
  );

  mk_swr u_swr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mode_i    (swr_mode),
      .in_valid_i(swr_valid),
      .in_data_i ('0),
      .in_tag_i  (swr_tag),
      .rd_valid_i(rd_valid),
      .rd_bank_i (rd_loc.bank),
      .wr_valid_o(wr_valid),
      .wr_loc_o  (),
      .wr_data_o (),
      .empty_o   (),
      .room_o    (room),
      .flush_i   (abort_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign room_o = room;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end
`else
  // The same properties as concurrent assertions for the event simulator
  localparam int unsigned FifoDepth = 32;

  int unsigned failures = 0;
  int unsigned peak_backlog;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      peak_backlog <= 0;
    end else if (32'(u_swr.backlog) > peak_backlog) begin
      peak_backlog <= 32'(u_swr.backlog);
    end
  end

  ReadsHonourRoomSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> $past(room))
  else begin
    failures++;
    $error("%m: stage read on bank %0d without room", rd_loc.bank);
  end

  BacklogWithinDepthSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(u_swr.backlog) <= FifoDepth)
  else begin
    failures++;
    $error("%m: backlog of %0d words", u_swr.backlog);
  end

  for (genvar b = 0; b < 2; b++) begin : g_check
    NoOverflowSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_swr.g_bank[b].u_fifo.push_i |-> u_swr.g_bank[b].u_fifo.bypass
        || 32'(u_swr.g_bank[b].u_fifo.ram_count_q) < FifoDepth)
    else begin
      failures++;
      $error("%m: push into the full RAM of bank %0d", b);
    end
  end
`endif

endmodule
