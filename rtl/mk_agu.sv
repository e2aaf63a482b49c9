// Address generator of one scratchpad

`include "mk_assert.svh"

// A pass is taken into the issue slot as soon as the previous one has
// issued its last read, so its twiddle requests run ahead while the
// previous pass drains. Its reads wait until that pass is complete, which
// the completion slot decides from the write count. Stage reads follow a
// Gray-coded counter whose bits are rotated onto the switcher's field, so
// every transposition group is 16 consecutive words and the read bank
// alternates each cycle. Each read's location travels with the word to the
// switcher as its tag. Stage reads also wait for the switcher's write-back
// room, which only long twiddle stalls ever take away. The chunk passes of
// large jobs are loads and stores with their own decoder (decode_chunk).
module mk_agu
  import mk_pkg::*;
  import mk_agu_pkg::*;
#(
    parameter int unsigned MaxLogN      = 16,
    parameter int unsigned Index        = 0,
    parameter int unsigned NumDatapaths = 2,
    // verilator lint_off VARHIDDEN
    // The name is fixed by the interface and shadows the package constant
    parameter int unsigned MinLogN      = 8
    // verilator lint_on VARHIDDEN
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  pass_cmd_t                 cmd_i,
    output logic                      done_o,
    input  logic                      abort_i,
    // Stage reads
    output logic                      rd_valid_o,
    output spm_loc_t                  rd_loc_o,
    // Datapath controls
    output bu_mode_t                  bu_mode_o,
    output mm_sel_e                   mm_sel_o,
    output swr_mode_t                 swr_mode_o,
    // Tags at the multiplier outputs
    output logic                      swr_valid_o,
    output word_tag_t                 swr_tag_o,
    input  logic                      wr_done_i,
    input  logic                      wb_room_i,
    // Stage twiddles
    output logic                      tw_req_valid_o,
    input  logic                      tw_req_ready_i,
    output tw_req_t                   tw_req_o,
    input  logic                      tw_avail_i,
    output logic                      tw_claim_o,
    output logic                      tw_pop_o,
    // Loads
    input  logic      [LoadSlots-1:0] ld_valid_i,
    output logic                      ld_ready_o,
    input  loc_t      [LoadSlots-1:0] ld_index_i,
    input  word_t     [LoadSlots-1:0] ld_data_i,
    output logic      [LoadSlots-1:0] ld_wr_valid_o,
    output spm_addr_t [LoadSlots-1:0] ld_wr_addr_o,
    output word_t     [LoadSlots-1:0] ld_wr_data_o,
    // Twisted loads
    output logic                      tl_valid_o,
    output word_t                     tl_data_o,
    output logic                      tw_ld_req_valid_o,
    input  logic                      tw_ld_req_ready_i,
    output tw_req_t                   tw_ld_req_o,
    input  logic                      tw_ld_avail_i,
    output logic                      tw_ld_claim_o,
    output logic                      tw_ld_pop_o,
    // Store reads
    input  logic                      st_ready_i,
    output logic                      st_valid_o,
    output spm_loc_t                  st_loc_o
);

  localparam int unsigned CountWidth = LocWidth + 1;
  localparam int unsigned TagStages = SpmStageReadLatency + BuStages + MulModStages;
  localparam int unsigned LoadTap = SpmStageReadLatency;
  localparam int unsigned PopStages = SpmStageReadLatency + BuStages;
  localparam int unsigned AbortDrainCycles = 32;
  localparam int unsigned DrainWidth = $clog2(AbortDrainCycles + 1);
  localparam logic Leader = (Index == 0);
  // With one datapath, the second address generator leads operand B's stages
  localparam bit CanLead = Leader || (NumDatapaths == 1);

  typedef logic [CountWidth-1:0] count_t;

  // Issue slot
  logic      accept;
  logic      a_active_q;
  logic      a_start_q;
  logic      a_abort_q;
  agu_pass_t a_cfg_q;
  logic      a_lead_q;
  logic      a_go;
  logic      a_run;
  logic      a_stop;
  logic      a_finish;

  // Completion slot
  logic      b_active_q;
  logic      b_abort_q;
  logic      b_drain_q;
  count_t    b_expect_q;
  logic      b_finish;

  // The ready is the issue slot's next empty flag. The sequencer never offers a
  // pass while its abort is raised, so the abort stays out of it.
  logic      cmd_ready_q;

  assign cmd_ready_o = cmd_ready_q;
  assign accept = cmd_valid_i && cmd_ready_q;
  assign a_go = a_active_q && !b_active_q;
  assign a_run = a_go && !a_abort_q;
  assign a_stop = a_abort_q || abort_i;

  // Next state of the slots, for the load ready register
  agu_pass_t a_cfg_d;
  logic      a_active_d;
  logic      a_abort_d;
  logic      b_active_d;
  logic      ld_go_d;

  assign a_cfg_d    = accept ? decode_command(cmd_i, Leader) : a_cfg_q;
  assign a_active_d = accept || (a_active_q && !a_finish);
  assign a_abort_d  = a_active_q ? a_abort_q || (abort_i && b_active_q) : !accept && a_abort_q;
  assign b_active_d = b_active_q ? !b_finish : a_finish;
  assign ld_go_d    = a_active_d && !b_active_d && !a_abort_d && (a_cfg_d.op == AguLoad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q <= 1'b1;
    end else begin
      cmd_ready_q <= !accept && (!a_active_q || a_finish);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_active_q <= 1'b0;
      a_start_q  <= 1'b0;
      a_abort_q  <= 1'b0;
      a_cfg_q    <= '0;
      a_lead_q   <= Leader;
    end else begin
      a_start_q <= accept;
      if (accept) begin
        a_active_q <= 1'b1;
        a_lead_q   <= Leader || cmd_i.solo;
        a_cfg_q    <= a_cfg_d;
      end else if (a_finish) begin
        a_active_q <= 1'b0;
      end
      // An abort finishes a pass at once unless the completion slot is busy,
      // so the flag is only set while that slot holds the previous pass.
      if (!a_active_q) begin
        if (accept) begin
          a_abort_q <= 1'b0;
        end
      end else if (abort_i && b_active_q) begin
        a_abort_q <= 1'b1;
      end
    end
  end

  // Stage and store reads
  count_t words;
  loc_t   count_q;
  logic   count_last;
  logic   rd_ready;
  logic   st_ready;
  logic   rd_issue;
  logic   st_issue;
  logic   ld_last;

  assign words = count_t'(a_cfg_q.last_word) + 1'b1;
  assign count_last = (count_q == a_cfg_q.last_word);
  // The abort and the handshake inputs are kept to the last gates before the
  // registers. ld_last ignores the abort, which a_finish takes on its own.
  assign rd_ready = (a_cfg_q.op == AguStage) && (!a_cfg_q.factor || tw_avail_i) && wb_room_i;
  assign st_ready = (a_cfg_q.op == AguStore) && st_ready_i;
  assign rd_issue = a_run && rd_ready && !abort_i;
  assign st_issue = a_run && st_ready && !abort_i;
  assign a_finish = (a_run && count_last && (rd_ready || st_ready)) || ld_last || (a_go && a_stop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (accept) begin
      count_q <= '0;
    end else if (rd_issue || st_issue) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Each bank, the parity of its location, has a register of its own
  logic rd_valid_q;
  logic rd_last_q;
  loc_t rd_loc;
  loc_t rd_loc_q;
  logic rd_bank_q;
  logic st_valid_q;
  loc_t st_loc;
  loc_t st_loc_q;
  logic st_bank_q;

  assign rd_loc = apply_map(gray(count_q), a_cfg_q.bit_map, a_cfg_q.last_word);
  assign st_loc = apply_map(count_q, a_cfg_q.bit_map, a_cfg_q.last_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
      rd_loc_q   <= '0;
      rd_bank_q  <= 1'b0;
      st_valid_q <= 1'b0;
      st_loc_q   <= '0;
      st_bank_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_issue;
      st_valid_q <= st_issue;
      if (rd_issue) begin
        rd_last_q <= count_last;
        rd_loc_q  <= rd_loc;
        rd_bank_q <= ^rd_loc;
      end
      if (st_issue) begin
        st_loc_q  <= st_loc;
        st_bank_q <= ^st_loc;
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_loc_o   = '{bank: rd_bank_q, addr: spm_addr_t'(rd_loc_q >> 1)};
  assign st_valid_o = st_valid_q;
  assign st_loc_o   = '{bank: st_bank_q, addr: spm_addr_t'(st_loc_q >> 1)};

  // Datapath controls, loaded when a pass starts
  logic ctrl_writes_q;
  logic ctrl_factor_q;
  logic ctrl_lead_q;
  loc_t ctrl_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bu_mode_o     <= '{op: BuBypass, radix: Radix16};
      mm_sel_o      <= MmOne;
      swr_mode_o    <= '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
      ctrl_writes_q <= 1'b0;
      ctrl_factor_q <= 1'b0;
      ctrl_lead_q   <= Leader;
      ctrl_mask_q   <= '0;
    end else if (a_go) begin
      bu_mode_o     <= a_cfg_q.bu_mode;
      mm_sel_o      <= a_cfg_q.mm_sel;
      swr_mode_o    <= a_cfg_q.swr_mode;
      ctrl_writes_q <= a_cfg_q.writes;
      ctrl_factor_q <= a_cfg_q.factor;
      ctrl_lead_q   <= a_lead_q;
      ctrl_mask_q   <= a_cfg_q.last_word;
    end
  end

  // Loads
  logic ld_busy;
  logic ld_send;
  logic tl_valid;
  loc_t tl_loc;
  logic tl_last_q;

  mk_agu_load u_load (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .twist_i          (a_cfg_q.twist),
      .chunk_i          (a_cfg_q.chunk_load),
      .chunk_avail_i    (!a_cfg_q.factor || tw_avail_i),
      .log_n_i          (a_cfg_q.log_n),
      .last_word_i      (a_cfg_q.load_last),
      .start_i          (a_start_q && (a_cfg_q.op == AguLoad)),
      .go_i             (a_run && (a_cfg_q.op == AguLoad)),
      .go_next_i        (ld_go_d),
      .twist_next_i     (a_cfg_d.twist),
      .chunk_next_i     (a_cfg_d.chunk_load),
      .kill_i           (a_stop),
      .last_o           (ld_last),
      .busy_o           (ld_busy),
      .ld_valid_i       (ld_valid_i),
      .ld_ready_o       (ld_ready_o),
      .ld_index_i       (ld_index_i),
      .ld_data_i        (ld_data_i),
      .ld_wr_valid_o    (ld_wr_valid_o),
      .ld_wr_addr_o     (ld_wr_addr_o),
      .ld_wr_data_o     (ld_wr_data_o),
      .send_o           (ld_send),
      .tl_valid_o       (tl_valid),
      .tl_data_o        (tl_data_o),
      .tl_loc_o         (tl_loc),
      .tw_ld_req_valid_o(tw_ld_req_valid_o),
      .tw_ld_req_ready_i(tw_ld_req_ready_i),
      .tw_ld_req_o      (tw_ld_req_o),
      .tw_ld_avail_i    (tw_ld_avail_i),
      .tw_ld_claim_o    (tw_ld_claim_o),
      .tw_ld_pop_o      (tw_ld_pop_o)
  );

  assign tl_valid_o = tl_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tl_last_q <= 1'b0;
    end else begin
      tl_last_q <= ld_last;
    end
  end

  // Tags to the switcher
  // Twisted load words skip the scratchpad read, so they join the line at
  // the tap that leaves BuStages + MulModStages to go.
  logic      [TagStages-1:0] line_busy_q;
  logic      [TagStages-1:0] line_valid_q;
  word_tag_t [TagStages-1:0] line_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_busy_q  <= '0;
      line_valid_q <= '0;
      line_tag_q   <= '0;
    end else begin
      for (int s = TagStages - 1; s > 0; s--) begin
        line_busy_q[s]  <= line_busy_q[s-1];
        line_valid_q[s] <= line_valid_q[s-1];
        line_tag_q[s]   <= line_tag_q[s-1];
      end
      line_busy_q[0]  <= rd_valid_q;
      line_valid_q[0] <= rd_valid_q && ctrl_writes_q;
      line_tag_q[0]   <= '{loc: rd_loc_q, last: rd_last_q};
      if (tl_valid) begin
        line_busy_q[LoadTap]  <= 1'b1;
        line_valid_q[LoadTap] <= 1'b1;
        line_tag_q[LoadTap]   <= '{loc: tl_loc, last: tl_last_q};
      end
      // The switcher is flushed for as long as the abort is held, so the
      // words still in the datapath are dropped here rather than arriving
      // there as part groups.
      if (abort_i) begin
        line_valid_q <= '0;
      end
    end
  end

  assign swr_valid_o = line_valid_q[TagStages-1];
  assign swr_tag_o   = line_tag_q[TagStages-1];

  // Stage twiddles
  // Chunk loads of either generator take their factors from the stage
  // channel, because both reach the multipliers of datapath 0. A chunk word's
  // factor pops when the word reaches the multipliers, LoadTap stages later
  // on the line than a stage read's.
  logic                 stage_factor;
  logic                 chunk_factor;
  logic                 chunk_claim;
  logic                 chunk_pop;
  logic [PopStages-1:0] pop_q;

  assign stage_factor = CanLead && (a_cfg_q.op == AguStage) && a_cfg_q.factor && a_lead_q;
  assign chunk_factor = (a_cfg_q.op == AguLoad) && a_cfg_q.chunk_load && a_cfg_q.factor;
  assign chunk_claim  = ld_send && chunk_factor;
  assign chunk_pop    = tl_valid && chunk_factor;

  mk_agu_twreq u_twreq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (a_start_q && (stage_factor || chunk_factor)),
      .kill_i        (a_stop),
      .last_word_i   (a_cfg_q.load_last),
      .bit_map_i     (a_cfg_q.bit_map),
      .tw_i          (a_cfg_q.tw),
      .tw_req_valid_o(tw_req_valid_o),
      .tw_req_ready_i(tw_req_ready_i),
      .tw_req_o      (tw_req_o)
  );

  // The claim leaves a register, and the generator's avail_o counts it as on
  // its way for that cycle
  logic tw_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_claim_q <= 1'b0;
    end else begin
      tw_claim_q <= (rd_issue && stage_factor) || chunk_claim;
    end
  end

  assign tw_claim_o = tw_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= '0;
    end else begin
      pop_q <= {pop_q[PopStages-2:0], CanLead && rd_valid_q && ctrl_factor_q && ctrl_lead_q};
      if (chunk_pop) begin
        pop_q[LoadTap] <= 1'b1;
      end
    end
  end

  assign tw_pop_o = pop_q[PopStages-1];

  if (!CanLead) begin : g_follower
    // The follower's stage factors are the leader's, so it only waits on tw_avail_i
    logic unused_lead;
    assign unused_lead = ^{a_lead_q, ctrl_lead_q};

    `MK_ASSERT(FollowerFused, accept && cmd_i.op == AguStage |-> cmd_i.xform == XformMulForward,
               clk_i, rst_ni)
  end

  // Completion
  count_t                  wr_count_q;
  logic   [DrainWidth-1:0] quiet_q;
  logic                    pipe_empty;

  assign pipe_empty = !(|line_busy_q) && !(|pop_q) && !ld_busy && !rd_valid_q && !st_valid_q;
  assign b_finish = b_active_q && (b_abort_q ? (quiet_q == '0) :
                    (wr_count_q == b_expect_q) && (!b_drain_q || pipe_empty));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_active_q <= 1'b0;
      b_abort_q  <= 1'b0;
      b_drain_q  <= 1'b0;
      b_expect_q <= '0;
      wr_count_q <= '0;
      quiet_q    <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= b_finish;

      // A pass finishes only into an idle slot, so the slot's fields follow the
      // issue slot until then and a_finish sets the valid bit alone
      if (b_active_q) begin
        b_active_q <= !b_finish;
        b_abort_q  <= b_abort_q || (abort_i && !b_finish);
      end else begin
        b_active_q <= a_finish;
        b_abort_q <= a_stop;
        b_drain_q  <= (a_cfg_q.op == AguStage)
                    || (a_cfg_q.op == AguLoad && (a_cfg_q.twist || a_cfg_q.chunk_load));
        b_expect_q <= (a_cfg_q.writes && a_cfg_q.op != AguStore) ? words : '0;
      end

      if (b_finish) begin
        wr_count_q <= '0;
      end else begin
        wr_count_q <= wr_count_q + count_t'(wr_done_i) + count_t'(ld_wr_valid_o[0])
                    + count_t'(ld_wr_valid_o[1]);
      end
      if (!pipe_empty || rd_issue || st_issue || tl_valid) begin
        quiet_q <= DrainWidth'(AbortDrainCycles);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  // Checks
  count_t reads_q;
  count_t b_words_q;
  logic   b_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      b_words_q <= '0;
      b_stage_q <= 1'b0;
    end else begin
      reads_q <= b_finish ? '0 : reads_q + count_t'(rd_valid_q);
      if (!b_active_q) begin
        b_words_q <= words;
        b_stage_q <= (a_cfg_q.op == AguStage);
      end
    end
  end

  `MK_ASSERT_INIT(MaxLogNRange, MaxLogN >= 12 && MaxLogN <= MaxLogNLimit)
  `MK_ASSERT_INIT(MinLogNRange, MinLogN == 4 || MinLogN == 6 || MinLogN == 8)
  `MK_ASSERT_INIT(IndexRange, Index <= 1)
  `MK_ASSERT_INIT(DatapathCount, NumDatapaths == 1 || NumDatapaths == 2)

  `MK_ASSERT_HANDSHAKE(Cmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `MK_ASSERT(CmdApartFromAbort, cmd_valid_i |-> !abort_i, clk_i, rst_ni)
  `MK_ASSERT(CmdReadyWhenEmpty, cmd_ready_o == !a_active_q, clk_i, rst_ni)
  `MK_ASSERT(ReadBankParity, rd_bank_q == ^rd_loc_q, clk_i, rst_ni)
  `MK_ASSERT(StoreBankParity, st_bank_q == ^st_loc_q, clk_i, rst_ni)
  `MK_ASSERT(
      CmdSizeInRange,
      accept |-> 32'(cmd_i.log_n) >= MinLogN && 32'(cmd_i.log_n) <= MaxLogN && (cmd_i.log_n >= 5'd8 || cmd_i.log_n == 5'd4 || cmd_i.log_n == 5'd6),
      clk_i, rst_ni)
  `MK_ASSERT(CmdStageInRange, accept && cmd_i.op == AguStage |-> cmd_i.stage < num_stages(
                              cmd_i.log_n), clk_i, rst_ni)
  `MK_ASSERT(CmdNotIdle, accept |-> cmd_i.op != AguIdle, clk_i, rst_ni)
  `MK_ASSERT(
      CmdChunkLegal,
      accept && cmd_i.chunk.pass != ChunkOff |-> cmd_i.op inside {AguLoad, AguStore} && cmd_i.log_n >= 5'd12 && cmd_i.chunk.split_log inside {2'd1, 2'd2} && !cmd_i.twist && !cmd_i.solo,
      clk_i, rst_ni)
  `MK_ASSERT(
      CmdSubJobLegal,
      accept && cmd_i.large_job.sub_job |-> cmd_i.chunk.pass == ChunkOff && cmd_i.large_job.split_log inside {2'd1, 2'd2} && 32'(cmd_i.large_job.segment) < (32'd1 << cmd_i.large_job.split_log),
      clk_i, rst_ni)
  `MK_ASSERT(CmdSoloBuild, accept |-> !cmd_i.solo || (NumDatapaths == 1), clk_i, rst_ni)
  `MK_ASSERT(
      CmdSecondOperandB,
      accept && cmd_i.solo && !Leader && cmd_i.op == AguStage |-> cmd_i.xform == XformMulForward && cmd_i.operand_b,
      clk_i, rst_ni)
  `MK_ASSERT(StageReadsPerPass, b_finish && b_stage_q && !b_abort_q |-> reads_q == b_words_q,
             clk_i, rst_ni)
  `MK_ASSERT(ReadInRange, rd_valid_o |-> (rd_loc_q & ~ctrl_mask_q) == '0, clk_i, rst_ni)
  `MK_ASSERT(StoreInRange, st_valid_o |-> (st_loc_q & ~ctrl_mask_q) == '0, clk_i, rst_ni)
  `MK_ASSERT(ReadNotOnLoadBank, rd_valid_o |-> !ld_wr_valid_o[rd_loc_o.bank], clk_i, rst_ni)
  `MK_ASSERT(LoadsApartFromReads, |ld_wr_valid_o |-> !rd_valid_o && !st_valid_o, clk_i, rst_ni)
  `MK_ASSERT(LoadsApartFromStages, tl_valid_o |-> !(|line_busy_q[LoadTap-1:0]), clk_i, rst_ni)
  `MK_ASSERT(StoreAfterReady, st_valid_o |-> $past(st_ready_i), clk_i, rst_ni)
  `MK_ASSERT(ClaimOnlyAvailable, tw_claim_o |-> $past(tw_avail_i), clk_i, rst_ni)
  `MK_ASSERT(ChunkPopApart, chunk_pop |-> !pop_q[LoadTap-1], clk_i, rst_ni)
  `MK_ASSERT(ReadOnlyWithRoom, rd_valid_o |-> $past(wb_room_i), clk_i, rst_ni)
  `MK_ASSERT(WritesWithinPass, wr_count_q <= b_expect_q || !b_active_q || b_abort_q, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(AbortKnown, abort_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(WrDoneKnown, wr_done_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(WbRoomKnown, wb_room_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(TwAvailKnown, tw_avail_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(StReadyKnown, st_ready_i, clk_i, rst_ni)

endmodule
