// Proof harness of mk_agu at one transform size

`include "mk_assert.svh"

// Every free choice of the environment is an input, and the harness makes
// it legal by construction: one pending command register, a load source
// that offers words in location order and holds them until taken, and a
// write-back model with one counter per bank that writes a bank that is not
// being read (either one when both are free). The checks are the same under
// the formal tool (single-expression assertions) and in simulation
// (concurrent SVA).
module fv_mk_agu
  import mk_pkg::*;
#(
    parameter int unsigned LogN = 6,
    // verilator lint_off VARHIDDEN
    // Named as on mk_agu, which it is passed to
    parameter int unsigned MinLogN = 6,
    // verilator lint_on VARHIDDEN
    // Words the write-back model may hold at once, zero for no bound
    parameter int unsigned Backlog = 4,
    // Zero ties the stall and abort inputs off, for the deep bounded proofs
    parameter bit Stalls = 1'b1,
    // One probed location in place of the read bitmap
    parameter bit Probe = 1'b0,
    // Zero leaves out the write-back check WriteApart
    parameter bit WriteChecks = 1'b1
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
    input  logic                        wr_pick_i,
    input  loc_t                        probe_i,
    // Passes that ended without an abort
    output logic                        checked_o
);

  localparam int unsigned MaxLogN = 12;
  localparam int unsigned Width = LogN - 4;
  localparam int unsigned Words = 1 << Width;
  localparam int unsigned Stages = (LogN + 3) / 4;
  localparam int unsigned CountWidth = Width + 2;
  localparam int unsigned IndexWidth = (Width > 0) ? Width : 1;
  // Wide enough for a whole pass, so the count never wraps
  localparam int unsigned LevelWidth = CountWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Where the final pass leaves word w (16 consecutive points). A multiply
  // leaves w rotated left by 4 bits inside the location. A forward-
  // structured job at m >= 9 holds, from the bottom: the top b' bits of
  // k_{S-2}, the digits k_{S-3} down to k_1, k_{S-1}, then the low 4 - b'
  // bits of k_{S-2}, where w = k_1 + 16 k_2 + ... and k_{S-1} has b' bits.
  // At m = 8 and 12 that is w itself, and at m = 6 the two radix-4
  // exchanges also leave loc = w.
  function automatic loc_t store_loc(input count_t word, input logic forward_structure);
    int          last_bits;
    int          low_digit;
    int          pos;
    logic [15:0] w;
    loc_t        loc;
    loc = '0;
    w = 16'(word);
    last_bits = (LogN % 4 == 0) ? 4 : int'(LogN % 4);
    low_digit = (Stages >= 3) ? 4 * (int'(Stages) - 3) : 0;
    if (Width == 0) begin
      loc = '0;
    end else if (!forward_structure) begin
      for (int b = 0; b < int'(Width); b++) begin
        loc[(b+4)%Width] = w[b];
      end
    end else if (LogN <= 8) begin
      loc = loc_t'(w);
    end else begin
      pos = 0;
      // Top b' bits of k_{S-2}
      for (int b = 4 - last_bits; b < 4; b++) begin
        loc[pos] = w[low_digit+b];
        pos++;
      end
      // k_{S-3} down to k_1
      for (int d = int'(Stages) - 3; d >= 1; d--) begin
        for (int b = 0; b < 4; b++) begin
          loc[pos] = w[4*(d-1)+b];
          pos++;
        end
      end
      // k_{S-1}
      for (int b = 0; b < last_bits; b++) begin
        loc[pos] = w[low_digit+4+b];
        pos++;
      end
      // Low 4 - b' bits of k_{S-2}
      for (int b = 0; b < 4 - last_bits; b++) begin
        loc[pos] = w[low_digit+b];
        pos++;
      end
    end
    return loc;
  endfunction

  function automatic spm_loc_t place(input loc_t loc);
    return '{bank: ^loc, addr: spm_addr_t'(loc >> 1)};
  endfunction

  function automatic count_t spm_index(input spm_loc_t spm_loc);
    return count_t'({spm_loc.addr, spm_loc.bank});
  endfunction

  // Counter value whose stage read lands on loc: undo the bit map, then the
  // Gray code
  function automatic count_t read_count(input loc_t loc, input mk_agu_pkg::bit_map_t bit_map);
    loc_t gray_value;
    loc_t value;
    gray_value = '0;
    value = '0;
    for (int b = 0; b < int'(Width); b++) begin
      gray_value[bit_map[b]] = loc[b];
    end
    for (int b = int'(Width) - 1; b >= 0; b--) begin
      value[b] = gray_value[b] ^ ((b + 1 < int'(Width)) ? value[b+1] : 1'b0);
    end
    return count_t'(value);
  endfunction

  // Environment, or a stall-free one
  logic       abort;
  logic       tw_avail;
  logic       tw_ld_avail;
  logic       st_ready;
  logic [1:0] ld_offer;

  assign abort       = Stalls && abort_i;
  assign tw_avail    = !Stalls || tw_avail_i;
  assign tw_ld_avail = !Stalls || tw_ld_avail_i;
  assign st_ready    = !Stalls || st_ready_i;
  assign ld_offer    = Stalls ? ld_offer_i : 2'b11;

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
  assign accept = pend_q && !abort && dut_ready;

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

  // Load source
  count_t       ld_next_q;
  logic   [1:0] ld_hold_q;
  logic   [1:0] ld_valid;
  logic         ld_ready;
  loc_t   [1:0] ld_index;
  count_t       ld_left;

  assign ld_left = count_t'(Words) - ld_next_q;
  assign ld_index[0] = loc_t'(ld_next_q);
  assign ld_index[1] = loc_t'(ld_next_q) + 1'b1;
  assign ld_valid[0] = (ld_left != '0) && (ld_offer[0] || ld_hold_q[0]);
  assign ld_valid[1] = ld_valid[0] && (ld_left > count_t'(1)) && (^ld_index[0] != ^ld_index[1])
                    && (ld_offer[1] || ld_hold_q[1]);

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
    end else if (abort) begin
      tw_tokens_q    <= '0;
      tw_ld_tokens_q <= '0;
    end else begin
      tw_tokens_q <= tw_tokens_q + count_t'(tw_req_valid && tw_req_ready_i) - count_t'(tw_claim);
      tw_ld_tokens_q <= tw_ld_tokens_q + count_t'(tw_ld_req_valid && tw_ld_req_ready_i)
                      - count_t'(tw_ld_claim);
    end
  end

  // Device under test
  logic            dut_done;
  logic            rd_valid;
  spm_loc_t        rd_loc;
  logic            swr_valid;
  word_tag_t       swr_tag;
  logic            wr_valid;
  logic      [1:0] ld_wr_valid;
  logic            st_valid;
  spm_loc_t        st_loc;

  // Outputs the checks never look at stay open, so the proofs drop their logic
  /* verilator lint_off PINCONNECTEMPTY */
  mk_agu #(
      .MaxLogN(MaxLogN),
      .Index  (0),
      .MinLogN(MinLogN)
  ) u_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (pend_q && !abort),
      .cmd_ready_o      (dut_ready),
      .cmd_i            (pend_cmd_q),
      .done_o           (dut_done),
      .abort_i          (abort),
      .rd_valid_o       (rd_valid),
      .rd_loc_o         (rd_loc),
      .bu_mode_o        (),
      .mm_sel_o         (),
      .swr_mode_o       (),
      .swr_valid_o      (swr_valid),
      .swr_tag_o        (swr_tag),
      .wr_done_i        (wr_valid),
      .wb_room_i        (1'b1),
      .tw_req_valid_o   (tw_req_valid),
      .tw_req_ready_i   (tw_req_ready_i),
      .tw_req_o         (),
      .tw_avail_i       (tw_avail && tw_tokens_q > count_t'(tw_claim)),
      .tw_claim_o       (tw_claim),
      .tw_pop_o         (),
      .ld_valid_i       (ld_valid),
      .ld_ready_o       (ld_ready),
      .ld_index_i       (ld_index),
      .ld_data_i        ('0),
      .ld_wr_valid_o    (ld_wr_valid),
      .ld_wr_addr_o     (),
      .ld_wr_data_o     (),
      .tl_valid_o       (),
      .tl_data_o        (),
      .tw_ld_req_valid_o(tw_ld_req_valid),
      .tw_ld_req_ready_i(tw_ld_req_ready_i),
      .tw_ld_req_o      (),
      .tw_ld_avail_i    (tw_ld_avail && tw_ld_tokens_q > count_t'(tw_ld_claim)),
      .tw_ld_claim_o    (tw_ld_claim),
      .tw_ld_pop_o      (),
      .st_ready_i       (st_ready),
      .st_valid_o       (st_valid),
      .st_loc_o         (st_loc)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign done_o = dut_done;

  // Outstanding passes, oldest first
  // A pass is marked aborted if abort is seen at any time between its
  // acceptance and its done, which is wider than the set the design aborts.
  logic      [1:0] queue_count_q;
  pass_cmd_t [1:0] queue_cmd_q;
  agu_op_e   [1:0] queue_op_q;
  logic      [1:0] queue_forward_q;
  logic      [1:0] queue_abort_q;
  agu_op_e         head_op;
  logic            head_forward;
  logic            head_abort;
  logic            head_clean;

  assign head_op = queue_op_q[0];
  assign head_forward = queue_forward_q[0];
  assign head_abort = queue_abort_q[0] || abort;
  assign head_clean = (queue_count_q != '0) && !head_abort;

  logic      [1:0] queue_count;
  pass_cmd_t [1:0] queue_cmd;
  agu_op_e   [1:0] queue_op;
  logic      [1:0] queue_forward;
  logic      [1:0] queue_abort;

  always_comb begin
    queue_count   = queue_count_q;
    queue_cmd     = queue_cmd_q;
    queue_op      = queue_op_q;
    queue_forward = queue_forward_q;
    queue_abort   = queue_abort_q | {2{abort}};
    if (dut_done && queue_count != '0) begin
      queue_cmd[0]     = queue_cmd[1];
      queue_op[0]      = queue_op[1];
      queue_forward[0] = queue_forward[1];
      queue_abort[0]   = queue_abort[1];
      queue_count      = queue_count - 1'b1;
    end
    if (accept && queue_count != 2'd3) begin
      queue_cmd[queue_count[0]]     = pend_cmd_q;
      queue_op[queue_count[0]]      = pend_cmd_q.op;
      queue_forward[queue_count[0]] = pend_cmd_q.xform inside {XformNttForward, XformNttInverse};
      queue_abort[queue_count[0]]   = 1'b0;
      queue_count                   = queue_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q   <= '0;
      queue_cmd_q     <= '0;
      queue_op_q      <= {AguIdle, AguIdle};
      queue_forward_q <= '0;
      queue_abort_q   <= '0;
    end else begin
      queue_count_q   <= queue_count;
      queue_cmd_q     <= queue_cmd;
      queue_op_q      <= queue_op;
      queue_forward_q <= queue_forward;
      queue_abort_q   <= queue_abort;
    end
  end

  // Stage reads of the current pass, by (address, bank). The bitmap covers
  // every location; the probe form follows one location that the solver
  // picks and holds, which is the same check over all picks and far cheaper
  // for the deep bounded proofs.
  count_t rd_index;
  logic   rd_repeat;
  logic   rd_complete;

  logic   unused_probe;

  assign rd_index = spm_index(rd_loc);
  assign unused_probe = ^probe_i;

  if (Probe) begin : g_probe
    count_t       probe;
    logic   [1:0] hits_q;

    assign probe = count_t'(probe_i) & count_t'(Words - 1);
    assign rd_repeat = (rd_index == probe) && (hits_q != '0);
    assign rd_complete = (hits_q == 2'd1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hits_q <= '0;
      end else if (dut_done) begin
        hits_q <= '0;
      end else if (rd_valid && rd_index == probe && hits_q != 2'd2) begin
        hits_q <= hits_q + 1'b1;
      end
    end
  end else begin : g_bitmap
    logic [Words-1:0] seen_q;

    assign rd_repeat   = seen_q[index_t'(rd_index)];
    assign rd_complete = &seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q <= '0;
      end else if (dut_done) begin
        seen_q <= '0;
      end else if (rd_valid && rd_index < count_t'(Words)) begin
        seen_q[index_t'(rd_index)] <= 1'b1;
      end
    end
  end

  // Store reads of the current pass
  count_t   st_word_q;
  spm_loc_t st_expect;

  assign st_expect = place(store_loc(st_word_q, head_forward));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_word_q <= '0;
    end else if (dut_done) begin
      st_word_q <= '0;
    end else if (st_valid) begin
      st_word_q <= st_word_q + 1'b1;
    end
  end

  // Write-back model: words wait per bank, and one word per cycle is written
  // to a bank that is not being read. An abort empties it, as the engine
  // flushes the switcher with the abort.
  level_t [1:0] level_q;
  logic   [1:0] free;
  logic         wr_bank;
  logic         arrive_bank;

  logic         unused_last;

  assign arrive_bank = ^swr_tag.loc;
  assign unused_last = swr_tag.last;
  assign free[0] = (level_q[0] != '0) && !(rd_valid && rd_loc.bank == 1'b0);
  assign free[1] = (level_q[1] != '0) && !(rd_valid && rd_loc.bank == 1'b1);
  assign wr_valid = |free;
  assign wr_bank = (free == 2'b11) ? wr_pick_i : free[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (abort) begin
      level_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        level_q[b] <= level_q[b] + level_t'(swr_valid && arrive_bank == 1'(b))
                    - level_t'(wr_valid && wr_bank == 1'(b));
      end
    end
  end

  assign checked_o = dut_done && head_clean;

  // Checks as plain expressions
  logic read_once;
  logic read_all;
  logic read_apart_load;
  logic read_in_pass;
  logic store_order;
  logic store_all;
  logic store_in_pass;
  logic write_apart;
  logic backlog_bound;
  logic queue_bound;

  assign read_once = !rd_valid || (rd_index < count_t'(Words) && !rd_repeat);
  assign read_all = !(dut_done && head_clean && head_op == AguStage) || rd_complete;
  assign read_apart_load = !(rd_valid && ld_wr_valid[rd_loc.bank]);
  assign read_in_pass = !rd_valid || (queue_count_q != '0 && head_op == AguStage);
  assign store_order = !st_valid || (st_word_q < count_t'(Words) && st_loc == st_expect);
  assign store_all = !(dut_done && head_clean && head_op == AguStore)
                  || (st_word_q == count_t'(Words));
  assign store_in_pass = !st_valid || (queue_count_q != '0 && head_op == AguStore);
  assign write_apart = !wr_valid || !((rd_valid && rd_loc.bank == wr_bank)
                    || (st_valid && st_loc.bank == wr_bank) || ld_wr_valid[wr_bank]);
  assign backlog_bound = Backlog == 0 || 32'(level_q[0]) + 32'(level_q[1]) <= Backlog;
  assign queue_bound = queue_count_q <= 2'd2;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  loc_t probe_q;

  always @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (probe_i == probe_q);
    end
  end

  ReadOnce :
  assert property (@(posedge clk_i) !rst_ni || read_once);
  ReadAll :
  assert property (@(posedge clk_i) !rst_ni || read_all);
  ReadApartLoad :
  assert property (@(posedge clk_i) !rst_ni || read_apart_load);
  ReadInPass :
  assert property (@(posedge clk_i) !rst_ni || read_in_pass);
  StoreOrder :
  assert property (@(posedge clk_i) !rst_ni || store_order);
  StoreAll :
  assert property (@(posedge clk_i) !rst_ni || store_all);
  StoreInPass :
  assert property (@(posedge clk_i) !rst_ni || store_in_pass);
  QueueBound :
  assert property (@(posedge clk_i) !rst_ni || queue_bound);

  if (WriteChecks) begin : g_write_checks
    WriteApart :
    assert property (@(posedge clk_i) !rst_ni || write_apart);
  end

  if (Backlog != 0) begin : g_backlog_check
    BacklogBound :
    assert property (@(posedge clk_i) !rst_ni || backlog_bound);
  end

  function automatic logic legal_cmd(input pass_cmd_t cmd);
    return cmd.op != AguIdle && 32'(cmd.log_n) == LogN && 32'(cmd.stage) < Stages && !cmd.solo
        && !cmd.operand_b;
  endfunction

  // Strengthening invariants for the induction proofs. They tie the list of
  // outstanding passes to the two slots of the address generator, its
  // settings to the command, and the reads seen so far to its counter.
  logic                         slot_b;
  logic                         slot_done;
  logic                         slot_a;
  logic                         head_in_a;
  pass_cmd_t                    a_cmd;
  logic                         a_marked;
  mk_agu_pkg::agu_pass_t        a_expect;
  logic                  [31:0] issued;
  logic                  [31:0] words;
  logic                         rd_probe;
  count_t                       probe_count;
  count_t                       hits;

  assign slot_b = u_agu.b_active_q;
  assign slot_done = u_agu.done_o;
  assign slot_a = u_agu.a_active_q;
  assign head_in_a = !slot_b && !slot_done;
  assign a_cmd = head_in_a ? queue_cmd_q[0] : queue_cmd_q[1];
  assign a_marked = head_in_a ? queue_abort_q[0] : queue_abort_q[1];
  assign a_expect = mk_agu_pkg::decode_pass(
      a_cmd.op,
      a_cmd.xform,
      a_cmd.log_n,
      a_cmd.stage,
      a_cmd.negacyclic,
      a_cmd.twist,
      a_cmd.solo,
      a_cmd.operand_b,
      1'b1
  );
  assign issued = 32'(u_agu.count_q);
  assign words = Words;

  if (Probe) begin : g_probe_hits
    assign hits = count_t'(g_probe.hits_q);
    // The probe is a (bank, address) pair and the bank is the parity of the location
    loc_t probe_loc;
    assign probe_loc = {loc_t'(g_probe.probe) >> 1, g_probe.probe[0] ^ (^(g_probe.probe >> 1))};
    assign probe_count = read_count(probe_loc, u_agu.a_cfg_q.bit_map);
    assign rd_probe = rd_valid && (rd_index == g_probe.probe);
  end else begin : g_no_probe_hits
    assign hits = '0;
    assign probe_count = '0;
    assign rd_probe = 1'b0;
  end

  InvPasses :
  assert property (@(posedge clk_i) !rst_ni || (32'(queue_count_q) == 32'(slot_a) + 32'(slot_b)
      + 32'(slot_done) && !(slot_b && slot_done)));
  InvConfig :
  assert property (@(posedge clk_i) !rst_ni || !slot_a || (u_agu.a_cfg_q == a_expect
      && u_agu.a_lead_q && (!u_agu.a_start_q || issued == 0)) && issued < words);
  InvCommands :
  assert property (@(posedge clk_i) !rst_ni || ((!pend_q || legal_cmd(
      pend_cmd_q
  )) && (queue_count_q == '0 || legal_cmd(
      queue_cmd_q[0]
  )) && (queue_count_q < 2'd2 || legal_cmd(
      queue_cmd_q[1]
  )) && queue_op_q[0] == queue_cmd_q[0].op && queue_op_q[1] == queue_cmd_q[1].op &&
      queue_forward_q[0] == (queue_cmd_q[0].xform inside {XformNttForward, XformNttInverse}) &&
      queue_forward_q[1] == (queue_cmd_q[1].xform inside {XformNttForward, XformNttInverse})));
  InvCountB :
  assert property (@(posedge clk_i) !rst_ni || (slot_a ? head_in_a || issued == 0 : issued <= words));
  InvRegistered :
  assert property (@(posedge clk_i) !rst_ni || (u_agu.cmd_ready_q == !slot_a
      && u_agu.rd_bank_q == ^u_agu.rd_loc_q && u_agu.st_bank_q == ^u_agu.st_loc_q
      && u_agu.u_load.ready_q == (u_agu.u_load.go_i && (!u_agu.u_load.twist_i
      && !u_agu.u_load.chunk_i || (u_agu.u_load.twist_i ? u_agu.u_load.staged_q == '0
      : !(&u_agu.u_load.staged_q))))));
  InvAbortA :
  assert property (@(posedge clk_i) !rst_ni || !(slot_a && !a_marked && u_agu.a_abort_q));
  InvAbortB :
  assert property (@(posedge clk_i) !rst_ni || !(slot_b && !queue_abort_q[0] && u_agu.b_abort_q));
  InvDrainB :
  assert property (@(posedge clk_i) !rst_ni || !slot_b || (u_agu.b_drain_q == (head_op == AguStage
      || head_op == AguLoad && queue_cmd_q[0].twist)
      && 32'(u_agu.b_expect_q) == ((head_op == AguStore) ? 0 : words)));
  InvQuiet :
  assert property (@(posedge clk_i) !rst_ni || !(rd_valid || st_valid) || u_agu.quiet_q != '0);
  InvRead :
  assert property (@(posedge clk_i) !rst_ni || !rd_valid || (issued != 0
      && u_agu.rd_loc_q == mk_agu_pkg::apply_map(
      mk_agu_pkg::gray(loc_t'(issued - 1)), u_agu.a_cfg_q.bit_map, u_agu.a_cfg_q.last_word
  ) && u_agu.a_cfg_q.op == AguStage && queue_count_q != '0 && head_op == AguStage && !slot_done &&
      (head_in_a ? slot_a : !slot_a)));
  InvStore :
  assert property (@(posedge clk_i) !rst_ni || !st_valid || (issued != 0
      && u_agu.st_loc_q == mk_agu_pkg::apply_map(
      loc_t'(issued - 1), u_agu.a_cfg_q.bit_map, u_agu.a_cfg_q.last_word
  ) && u_agu.a_cfg_q.op == AguStore && queue_count_q != '0 && head_op == AguStore && !slot_done &&
      (head_in_a ? slot_a : !slot_a)));

  if (Probe) begin : g_probe_invariants
    InvHits :
    assert property (@(posedge clk_i) !rst_ni || (hits <= count_t'(1)
        && (queue_count_q != '0 && head_op == AguStage || hits == '0)
        && !(head_in_a && slot_a && head_op == AguStage
             && hits != count_t'(32'(probe_count) + 32'(rd_valid) < issued))
        && !(slot_b && head_op == AguStage && (hits + count_t'(rd_probe) > count_t'(1)
             || !queue_abort_q[0] && hits + count_t'(rd_probe) != count_t'(1)))
        && !(slot_done && head_op == AguStage && (rd_valid || !queue_abort_q[0] && hits != count_t'(1)))));
  end

  // Words of the head pass: written, waiting in the model, in the tag line,
  // and read in the last cycle
  logic [31:0] waiting;
  logic [31:0] in_line;
  logic [31:0] written;
  logic [31:0] loaded;
  logic [31:0] sent;
  logic        head_plain_load;
  logic        head_twisted_load;
  logic        head_unmarked;

  assign waiting = 32'(level_q[0]) + 32'(level_q[1]);
  assign in_line = 32'($countones(u_agu.line_valid_q));
  assign written = 32'(u_agu.wr_count_q);
  assign loaded = 32'(ld_wr_valid[0]) + 32'(ld_wr_valid[1]);
  assign sent = u_agu.a_start_q ? 0 : 32'(u_agu.u_load.done_q);
  assign head_plain_load = queue_count_q != '0 && head_op == AguLoad && !queue_cmd_q[0].twist;
  assign head_twisted_load = queue_count_q != '0 && head_op == AguLoad && queue_cmd_q[0].twist;
  assign head_unmarked = (slot_b || slot_done) ? !u_agu.b_abort_q : !u_agu.a_abort_q;

  InvLine :
  assert property (@(posedge clk_i) !rst_ni || ((u_agu.line_valid_q & ~u_agu.line_busy_q) == '0
      && (u_agu.quiet_q == 6'(32) || u_agu.line_busy_q == '0 && !rd_valid && !st_valid)
      && (!rd_valid || u_agu.ctrl_writes_q)
      && (queue_count_q != '0 && head_op == AguStage
          || u_agu.line_busy_q[SpmStageReadLatency-1:0] == '0)
      && (!(queue_count_q == '0 || head_op == AguStore || head_plain_load)
          || u_agu.line_busy_q == '0)
      && (!u_agu.u_load.tl_valid_q || u_agu.quiet_q == 6'(32) && head_twisted_load
          && !slot_done)));
  InvWritesIdle :
  assert property (@(posedge clk_i) !rst_ni || !(queue_count_q == '0 || head_op == AguStore
      || head_plain_load) || (waiting == 0 && in_line == 0
      && (head_plain_load || written == 0)));
  InvWritesLoad :
  assert property (@(posedge clk_i) !rst_ni || !head_plain_load || !head_unmarked
      || slot_done || (written + loaded == (slot_b ? words : u_agu.a_start_q ? 0
      : 32'(u_agu.u_load.done_q))));
  InvWritesTwisted :
  assert property (@(posedge clk_i) !rst_ni || !head_twisted_load || (loaded == 0
      && (!head_unmarked || (slot_done ? waiting == 0 && in_line == 0
      : written + waiting + in_line + 32'(u_agu.u_load.tl_valid_q)
      == (slot_b ? words : sent)))));
  InvWritesStage :
  assert property (@(posedge clk_i) !rst_ni || !(queue_count_q != '0 && head_op == AguStage)
      || (loaded == 0 && (!head_unmarked || (slot_done ? waiting == 0 && in_line == 0
      : written + waiting + in_line + 32'(rd_valid) == (slot_b ? words : issued)))));
  InvDone :
  assert property (@(posedge clk_i) !rst_ni || !slot_done || (written == 0 && waiting == 0
      && in_line == 0 && loaded == 0 && u_agu.line_busy_q == '0 && !rd_valid && !st_valid
      && !u_agu.u_load.tl_valid_q));
  InvAbortDrain :
  assert property (@(posedge clk_i) !rst_ni || !(slot_b ? u_agu.b_abort_q : slot_done
      ? u_agu.b_abort_q : slot_a && u_agu.a_abort_q) || (!rd_valid && !st_valid && waiting <= 1
      && (u_agu.quiet_q >= 6'(31) || waiting == 0) && (!slot_done || in_line == 0 && waiting == 0
      && written == 0)));
  InvStaged :
  assert property (@(posedge clk_i) !rst_ni || ((head_twisted_load && head_in_a && slot_a)
      ? sent + 32'($countones(
      u_agu.u_load.staged_q
  )) <= words : u_agu.u_load.staged_q == '0));
  InvLoadSource :
  assert property (@(posedge clk_i) !rst_ni || (32'(ld_next_q) <= words
      && (!(slot_a && a_cmd.op == AguLoad)
      || 32'(ld_next_q) == sent + 32'($countones(
      u_agu.u_load.staged_q
  )) && (head_in_a || sent == 0))));
  InvLoadWrites :
  assert property (@(posedge clk_i) !rst_ni || loaded == 0 || head_plain_load && !slot_done);

  InvStoreWords :
  assert property (@(posedge clk_i) !rst_ni || ((queue_count_q != '0 && head_op == AguStore
      || st_word_q == '0)
      && !(head_in_a && slot_a && head_op == AguStore && 32'(st_word_q) != issued - 32'(st_valid))
      && !(slot_b && head_op == AguStore && !slot_a && (32'(st_word_q) != issued - 32'(st_valid)
           || !queue_abort_q[0] && issued != words))
      && !(slot_b && head_op == AguStore && slot_a && (st_valid || 32'(st_word_q) > words
           || !queue_abort_q[0] && 32'(st_word_q) != words))
      && !(slot_done && head_op == AguStore && (st_valid || !queue_abort_q[0] && 32'(st_word_q) != words))));

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (checked_o && head_op == AguStage);
      cover (checked_o && head_op == AguStore);
    end
  end
`else
  int unsigned failures = 0;

  ReadOnceSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid |-> rd_index < count_t'(Words) && !rd_repeat)
  else begin
    failures++;
    $error("%m: stage read of bank %0d address %0d repeated", rd_loc.bank, rd_loc.addr);
  end

  ReadAllSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dut_done && head_clean && head_op == AguStage |-> rd_complete)
  else begin
    failures++;
    $error("%m: stage pass ended with locations unread");
  end

  ReadApartLoadSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> !ld_wr_valid[rd_loc.bank])
  else begin
    failures++;
    $error("%m: stage read on the bank being loaded");
  end

  ReadInPassSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid |-> queue_count_q != '0 && head_op == AguStage)
  else begin
    failures++;
    $error("%m: stage read outside a stage pass");
  end

  StoreOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_valid |-> st_word_q < count_t'(Words) && st_loc == st_expect)
  else begin
    failures++;
    $error("%m: store word %0d read from bank %0d address %0d", st_word_q, st_loc.bank,
           st_loc.addr);
  end

  StoreAllSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dut_done && head_clean && head_op == AguStore |-> st_word_q == count_t'(Words))
  else begin
    failures++;
    $error("%m: store pass ended after %0d words", st_word_q);
  end

  StoreInPassSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_valid |-> queue_count_q != '0 && head_op == AguStore)
  else begin
    failures++;
    $error("%m: store read outside a store pass");
  end

  WriteApartSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> !(rd_valid && rd_loc.bank == wr_bank) && !(st_valid && st_loc.bank == wr_bank)
      && !ld_wr_valid[wr_bank])
  else begin
    failures++;
    $error("%m: write-back on bank %0d collides with a read or load", wr_bank);
  end

  BacklogBoundSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) backlog_bound)
  else begin
    failures++;
    $error("%m: %0d words waiting for write-back", level_q[0] + level_q[1]);
  end

  QueueBoundSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= 2'd2)
  else begin
    failures++;
    $error("%m: more than two passes outstanding");
  end

  logic unused_checks;
  assign unused_checks = ^{read_once, read_all, read_apart_load, read_in_pass, store_order,
                           store_all, store_in_pass, write_apart, backlog_bound, queue_bound};
`endif

endmodule
