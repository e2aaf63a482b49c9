// Proof harness of the chunk passes of mk_agu at log_n = 12

`include "mk_assert.svh"

// The pending command is a chunk load or a chunk store of any pass and
// split, with a free chunk index and negacyclic flag. A chunk load takes its words on
// slot 0 one at a time, a carry load on both slots as a plain load. The
// write-back model stands in for the switcher: a transpose or exchange of a
// group writes the locations the group's tags name, and the packed
// transpose of the negacyclic cross writes loc = j >> 1 for the odd rows j
// only. It holds words for as long as the solver likes.
module fv_mk_agu_chunk
  import mk_pkg::*;
#(
    // Address generator, both request the factors of their own chunk loads
    parameter int unsigned Index = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Commands
    input  logic                     cmd_valid_i,
    input  logic                     cmd_store_i,
    input  logic [              2:0] cmd_pass_i,
    input  logic                     cmd_split_i,
    input  logic [ChunkIdxWidth-1:0] cmd_chunk_i,
    input  logic                     cmd_negacyclic_i,
    output logic                     cmd_ready_o,
    input  logic                     abort_i,
    output logic                     done_o,
    // Environment
    input  logic                     tw_avail_i,
    input  logic                     tw_req_ready_i,
    input  logic                     st_ready_i,
    input  logic [              1:0] ld_offer_i,
    input  logic                     wr_go_i,
    input  logic                     wr_pick_i,
    input  logic                     wr_probe_i,
    input  loc_t                     probe_i,
    // Passes that ended without an abort
    output logic                     checked_o
);

  localparam int unsigned MaxLogN = 12;
  localparam int unsigned LogN = 12;
  localparam int unsigned Width = LogN - 4;
  localparam int unsigned Words = 1 << Width;
  // Load words of the negacyclic cross, the most of any pass
  localparam int unsigned MaxLoadWords = 2 * Words;
  localparam int unsigned CountWidth = Width + 3;
  localparam int unsigned TagStages = SpmStageReadLatency + BuStages + MulModStages;
  localparam int unsigned LoadTap = SpmStageReadLatency;

  typedef logic [CountWidth-1:0] count_t;

  // Counter bit that loc bit b takes in the store of a chunk, from the
  // table "Store of a chunk" with W loc bits and s = log2 N2
  function automatic int store_bit(input int b, input chunk_pass_e pass, input int split);
    int lanes;
    lanes = (pass == ChunkCrossNegacyclic) ? 3 : 4;
    unique case (pass)
      ChunkCross, ChunkCrossInverse, ChunkCrossNegacyclic: begin
        if (b < split) begin
          return int'(Width) - split + b;
        end else if (b < lanes) begin
          return int'(Width) - lanes + b - split;
        end else begin
          return b - lanes;
        end
      end
      // Rotated left by 4 - s
      ChunkInterleave: return (b + int'(Width) - (4 - split)) % int'(Width);
      // Rotated left by s
      ChunkDeinterleave: return (b + int'(Width) - split) % int'(Width);
      default: return b;
    endcase
  endfunction

  function automatic loc_t store_loc(input count_t word, input chunk_pass_e pass, input int split);
    loc_t loc;
    loc = '0;
    for (int b = 0; b < int'(Width); b++) begin
      loc[b] = word[store_bit(b, pass, split)];
    end
    return loc;
  endfunction

  // Store counter value that reads loc
  function automatic count_t store_word(input loc_t loc, input chunk_pass_e pass, input int split);
    count_t word;
    word = '0;
    for (int b = 0; b < int'(Width); b++) begin
      word[store_bit(b, pass, split)] = loc[b];
    end
    return word;
  endfunction

  function automatic spm_loc_t place(input loc_t loc);
    return '{bank: ^loc, addr: spm_addr_t'(loc >> 1)};
  endfunction

  function automatic logic packed_pass(input pass_cmd_t cmd);
    return cmd.op == AguLoad && cmd.chunk.pass == ChunkCrossNegacyclic;
  endfunction

  function automatic count_t load_words(input pass_cmd_t cmd);
    return count_t'(packed_pass(cmd) ? MaxLoadWords : Words);
  endfunction

  // Pending command
  logic      pend_q;
  pass_cmd_t pend_cmd_q;
  pass_cmd_t cmd;
  logic      dut_ready;
  logic      accept;

  always_comb begin
    cmd = '0;
    cmd.op = cmd_store_i ? AguStore : AguLoad;
    cmd.log_n = log_n_t'(LogN);
    if (cmd_pass_i == 3'(ChunkOff) || cmd_pass_i == 3'd7) begin
      cmd.chunk.pass = ChunkCarry;
    end else begin
      cmd.chunk.pass = chunk_pass_e'(cmd_pass_i);
    end
    cmd.chunk.split_log = cmd_split_i ? SplitLogWidth'(2) : SplitLogWidth'(1);
    cmd.large_job.chunk = cmd_chunk_i;
    cmd.large_job.negacyclic = cmd_negacyclic_i;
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

  // Load source
  // Words come in load order: one per cycle on slot 0 for a chunk load, and
  // one or two (on different banks) for a carry load.
  count_t       ld_next_q;
  count_t       ld_words_q;
  logic         ld_single_q;
  logic   [1:0] ld_hold_q;
  logic   [1:0] ld_valid;
  logic         ld_ready;
  loc_t   [1:0] ld_index;
  count_t       ld_left;

  assign ld_left = ld_words_q - ld_next_q;
  assign ld_index[0] = loc_t'(ld_next_q);
  assign ld_index[1] = loc_t'(ld_next_q) + 1'b1;
  assign ld_valid[0] = (ld_left != '0) && (ld_offer_i[0] || ld_hold_q[0]);
  assign ld_valid[1] = ld_valid[0] && !ld_single_q && (ld_left > count_t'(1))
                    && (^ld_index[0] != ^ld_index[1]) && (ld_offer_i[1] || ld_hold_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_next_q   <= '0;
      ld_words_q  <= '0;
      ld_single_q <= 1'b0;
      ld_hold_q   <= '0;
    end else begin
      ld_hold_q <= ld_valid & ~{2{ld_ready}};
      if (accept && pend_cmd_q.op == AguLoad) begin
        ld_next_q   <= '0;
        ld_words_q  <= load_words(pend_cmd_q);
        ld_single_q <= pend_cmd_q.chunk.pass != ChunkCarry;
      end else if (ld_ready) begin
        ld_next_q <= ld_next_q + count_t'(ld_valid[0]) + count_t'(ld_valid[1]);
      end
    end
  end

  // Twiddle factors, available only once requested. The generator registers
  // its claims, so the claim on its way is taken off the tokens.
  logic   tw_req_valid;
  logic   tw_claim;
  count_t tw_tokens_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_tokens_q <= '0;
    end else if (abort_i) begin
      tw_tokens_q <= '0;
    end else begin
      tw_tokens_q <= tw_tokens_q + count_t'(tw_req_valid && tw_req_ready_i) - count_t'(tw_claim);
    end
  end

  // Device under test
  logic            dut_done;
  logic            rd_valid;
  logic            swr_valid;
  word_tag_t       swr_tag;
  logic            wr_valid;
  logic      [1:0] ld_wr_valid;
  spm_addr_t [1:0] ld_wr_addr;
  logic            st_valid;
  spm_loc_t        st_loc;

  // Outputs the checks never look at stay open, so the proofs drop their logic
  /* verilator lint_off PINCONNECTEMPTY */
  mk_agu #(
      .MaxLogN(MaxLogN),
      .Index  (Index)
  ) u_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (pend_q && !abort_i),
      .cmd_ready_o      (dut_ready),
      .cmd_i            (pend_cmd_q),
      .done_o           (dut_done),
      .abort_i          (abort_i),
      .rd_valid_o       (rd_valid),
      .rd_loc_o         (),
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
      .tw_avail_i       (tw_avail_i && tw_tokens_q > count_t'(tw_claim)),
      .tw_claim_o       (tw_claim),
      .tw_pop_o         (),
      .ld_valid_i       (ld_valid),
      .ld_ready_o       (ld_ready),
      .ld_index_i       (ld_index),
      .ld_data_i        ('0),
      .ld_wr_valid_o    (ld_wr_valid),
      .ld_wr_addr_o     (ld_wr_addr),
      .ld_wr_data_o     (),
      .tl_valid_o       (),
      .tl_data_o        (),
      .tw_ld_req_valid_o(),
      .tw_ld_req_ready_i(1'b1),
      .tw_ld_req_o      (),
      .tw_ld_avail_i    (1'b0),
      .tw_ld_claim_o    (),
      .tw_ld_pop_o      (),
      .st_ready_i       (st_ready_i),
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
  logic      [1:0] queue_abort_q;
  pass_cmd_t       head_cmd;
  logic            head_valid;
  logic            head_abort;
  logic            head_clean;
  logic            head_chunk_load;
  logic            head_carry_load;
  logic            head_store;
  logic            head_packed;

  assign head_cmd = queue_cmd_q[0];
  assign head_valid = queue_count_q != '0;
  assign head_abort = queue_abort_q[0] || abort_i;
  assign head_clean = head_valid && !head_abort;
  assign head_chunk_load = head_valid && head_cmd.op == AguLoad && head_cmd.chunk.pass != ChunkCarry;
  assign head_carry_load = head_valid && head_cmd.op == AguLoad && head_cmd.chunk.pass == ChunkCarry;
  assign head_store = head_valid && head_cmd.op == AguStore;
  assign head_packed = head_valid && packed_pass(head_cmd);

  logic      [1:0] queue_count;
  pass_cmd_t [1:0] queue_cmd;
  logic      [1:0] queue_abort;

  always_comb begin
    queue_count = queue_count_q;
    queue_cmd   = queue_cmd_q;
    queue_abort = queue_abort_q | {2{abort_i}};
    if (dut_done && queue_count != '0) begin
      queue_cmd[0]   = queue_cmd[1];
      queue_abort[0] = queue_abort[1];
      queue_count    = queue_count - 1'b1;
    end
    if (accept && queue_count != 2'd3) begin
      queue_cmd[queue_count[0]]   = pend_cmd_q;
      queue_abort[queue_count[0]] = 1'b0;
      queue_count                 = queue_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      queue_cmd_q   <= '0;
      queue_abort_q <= '0;
    end else begin
      queue_count_q <= queue_count;
      queue_cmd_q   <= queue_cmd;
      queue_abort_q <= queue_abort;
    end
  end

  // Probe
  // The solver picks one (bank, address) of the chunk and holds it. Its loc
  // is the address above the bit that makes the parity the bank.
  spm_loc_t probe;
  loc_t     probe_loc;

  assign probe = '{bank: probe_i[0], addr: spm_addr_t'(probe_i[Width-1:1])};
  assign probe_loc = (loc_t'(probe.addr) << 1) | loc_t'(probe.bank ^ (^probe.addr));

  // Tags that reached the switcher in this pass
  count_t tag_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_count_q <= '0;
    end else if (dut_done) begin
      tag_count_q <= '0;
    end else if (swr_valid) begin
      tag_count_q <= tag_count_q + 1'b1;
    end
  end

  // Write-back model
  // Words wait per bank and one is written in any cycle the solver chooses.
  // Of the waiting words on the probe's bank, the solver also picks which
  // one goes, so the probe's word can be held behind later ones. An abort
  // empties the model, as the engine flushes the switcher with the abort.
  logic       arrive_write;
  loc_t       arrive_loc;
  logic       arrive_probe;
  logic       wr_bank;
  logic       wr_is_probe;
  logic [1:0] probe_wait_q;
  logic [1:0] probe_written_q;
  logic       ld_probe;

  assign arrive_write = swr_valid && (!head_packed || swr_tag.loc[0]);
  assign arrive_loc = head_packed ? swr_tag.loc >> 1 : swr_tag.loc;
  assign arrive_probe = arrive_write && arrive_loc == probe_loc;
  assign ld_probe = ld_wr_valid[probe.bank] && ld_wr_addr[probe.bank] == probe.addr;

  count_t [1:0] wait_q;
  logic   [1:0] free;

  assign free[0] = (wait_q[0] != '0) && wr_go_i;
  assign free[1] = (wait_q[1] != '0) && wr_go_i;
  assign wr_valid = |free;
  assign wr_bank = (free == 2'b11) ? wr_pick_i : free[1];
  assign wr_is_probe = wr_valid && wr_bank == probe.bank && probe_wait_q != '0
                    && (wr_probe_i || wait_q[wr_bank] == count_t'(probe_wait_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      probe_wait_q <= '0;
    end else if (abort_i) begin
      wait_q       <= '0;
      probe_wait_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        wait_q[b] <= wait_q[b] + count_t'(arrive_write && ^arrive_loc == 1'(b))
                   - count_t'(wr_valid && wr_bank == 1'(b));
      end
      if (arrive_probe && !wr_is_probe && probe_wait_q != 2'd3) begin
        probe_wait_q <= probe_wait_q + 1'b1;
      end else if (wr_is_probe && !arrive_probe) begin
        probe_wait_q <= probe_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_written_q <= '0;
    end else if (dut_done) begin
      probe_written_q <= '0;
    end else if ((wr_is_probe || ld_probe) && probe_written_q != 2'd3) begin
      probe_written_q <= probe_written_q + 1'b1;
    end
  end

  // Store reads of the current pass
  count_t         st_word_q;
  logic     [1:0] st_hits_q;
  spm_loc_t       st_expect;
  logic           st_probe;

  assign st_expect = place(
      store_loc(st_word_q, head_cmd.chunk.pass, int'(head_cmd.chunk.split_log))
  );
  assign st_probe = st_valid && st_loc == probe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_word_q <= '0;
      st_hits_q <= '0;
    end else if (dut_done) begin
      st_word_q <= '0;
      st_hits_q <= '0;
    end else begin
      if (st_valid) begin
        st_word_q <= st_word_q + 1'b1;
      end
      if (st_probe && st_hits_q != 2'd3) begin
        st_hits_q <= st_hits_q + 1'b1;
      end
    end
  end

  assign checked_o = dut_done && head_clean;

  // Checks as plain expressions
  logic tag_order;
  logic tag_all;
  logic write_in_chunk;
  logic write_once;
  logic write_all;
  logic store_order;
  logic store_all;
  logic store_once;
  logic store_every;
  logic write_apart;
  logic store_apart_load;
  logic no_stage_read;
  logic queue_bound;

  assign tag_order = !swr_valid || head_chunk_load && (head_abort || tag_count_q < load_words(
      head_cmd
  ) && 32'(swr_tag.loc) == 32'(tag_count_q));
  assign tag_all = !(dut_done && head_clean && head_chunk_load) || tag_count_q == load_words(
      head_cmd
  );
  assign write_in_chunk = !arrive_write || 32'(arrive_loc) < Words;
  assign write_once = !(arrive_probe || ld_probe) || (probe_wait_q == '0 && probe_written_q == '0);
  assign write_all = !(dut_done && head_clean && head_cmd.op == AguLoad) || (probe_written_q == 2'd1
      && probe_wait_q == '0);
  assign store_order = !st_valid || head_store && st_word_q < count_t'(Words) && st_loc == st_expect;
  assign store_all = !(dut_done && head_clean && head_store) || st_word_q == count_t'(Words);
  assign store_once = !st_probe || st_hits_q == '0;
  assign store_every = !(dut_done && head_clean && head_store) || st_hits_q == 2'd1;
  assign write_apart = !wr_valid || !((st_valid && st_loc.bank == wr_bank) || ld_wr_valid[wr_bank]);
  assign store_apart_load = !(st_valid && ld_wr_valid[st_loc.bank]);
  assign no_stage_read = !rd_valid;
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

  TagOrder :
  assert property (@(posedge clk_i) !rst_ni || tag_order);
  TagAll :
  assert property (@(posedge clk_i) !rst_ni || tag_all);
  WriteInChunk :
  assert property (@(posedge clk_i) !rst_ni || write_in_chunk);
  WriteOnce :
  assert property (@(posedge clk_i) !rst_ni || write_once);
  WriteAll :
  assert property (@(posedge clk_i) !rst_ni || write_all);
  StoreOrder :
  assert property (@(posedge clk_i) !rst_ni || store_order);
  StoreAll :
  assert property (@(posedge clk_i) !rst_ni || store_all);
  StoreOnce :
  assert property (@(posedge clk_i) !rst_ni || store_once);
  StoreEvery :
  assert property (@(posedge clk_i) !rst_ni || store_every);
  WriteApart :
  assert property (@(posedge clk_i) !rst_ni || write_apart);
  StoreApartLoad :
  assert property (@(posedge clk_i) !rst_ni || store_apart_load);
  NoStageRead :
  assert property (@(posedge clk_i) !rst_ni || no_stage_read);
  QueueBound :
  assert property (@(posedge clk_i) !rst_ni || queue_bound);

  function automatic logic legal_cmd(input pass_cmd_t cmd);
    return cmd.op inside {AguLoad, AguStore} && 32'(cmd.log_n) == LogN
        && cmd.chunk.pass inside {ChunkCross, ChunkCrossNegacyclic, ChunkCrossInverse,
                                  ChunkInterleave, ChunkDeinterleave, ChunkCarry}
        && cmd.chunk.split_log inside {SplitLogWidth'(1), SplitLogWidth'(2)}
        && cmd.xform == XformMulForward && cmd.stage == '0 && !cmd.negacyclic && !cmd.twist
        && !cmd.solo && !cmd.operand_b && !cmd.large_job.sub_job && cmd.large_job.split_log == '0
        && cmd.large_job.segment == '0;
  endfunction

  // Strengthening invariants for the induction proofs. They tie the list of
  // outstanding passes to the two slots of the address generator, its
  // settings to the command, the tags in the line to the tags seen, and the
  // words written and waiting to the words sent or loaded.
  logic                         slot_a;
  logic                         slot_b;
  logic                         slot_done;
  logic                         head_in_a;
  pass_cmd_t                    a_cmd;
  logic                         a_marked;
  mk_agu_pkg::agu_pass_t        a_expect;
  logic                  [31:0] issued;
  logic                  [31:0] words;
  logic                  [31:0] waiting;
  logic                  [31:0] in_line;
  logic                  [31:0] written;
  logic                  [31:0] loaded;
  logic                  [31:0] sent;
  logic                  [31:0] head_words;
  logic                  [31:0] load_done;
  logic                  [31:0] accepted;
  logic                  [31:0] tags;
  logic                  [31:0] probe_row;
  logic                         head_marked;
  logic                         line_tags_ok;

  assign slot_a = u_agu.a_active_q;
  assign slot_b = u_agu.b_active_q;
  assign slot_done = u_agu.done_o;
  assign head_in_a = !slot_b && !slot_done;
  assign a_cmd = head_in_a ? queue_cmd_q[0] : queue_cmd_q[1];
  assign a_marked = head_in_a ? queue_abort_q[0] : queue_abort_q[1];
  assign a_expect = mk_agu_pkg::decode_command(a_cmd, Index == 0);
  assign issued = 32'(u_agu.count_q);
  assign words = Words;
  assign waiting = 32'(wait_q[0]) + 32'(wait_q[1]);
  assign in_line = 32'($countones(u_agu.line_valid_q));
  assign written = 32'(u_agu.wr_count_q);
  assign loaded = 32'(ld_wr_valid[0]) + 32'(ld_wr_valid[1]);
  assign load_done = u_agu.a_start_q ? 0 : 32'(u_agu.u_load.done_q);
  assign sent = slot_b ? 32'(load_words(head_cmd)) : load_done;
  assign accepted = slot_b ? words : load_done;
  assign head_words = 32'(load_words(head_cmd));
  assign tags = 32'(tag_count_q);
  // Row of the chunk load whose write lands on the probe
  assign probe_row = head_packed ? 2 * 32'(probe_loc) + 1 : 32'(probe_loc);
  assign head_marked = queue_abort_q[0];

  always_comb begin
    int ahead;
    line_tags_ok = 1'b1;
    ahead = 0;
    for (int s = TagStages - 1; s >= int'(LoadTap); s--) begin
      if (u_agu.line_valid_q[s] && 32'(u_agu.line_tag_q[s].loc) != tags + 32'(ahead)) begin
        line_tags_ok = 1'b0;
      end
      ahead += int'(u_agu.line_valid_q[s]);
    end
  end

  // A chunk word's entry holds its arrival count, the oldest one first
  logic chunk_order_ok;

  always_comb begin
    int first;
    first = (u_agu.u_load.staged_q == 2'b10 || u_agu.u_load.staged_q == 2'b11
        && u_agu.u_load.entry_loc_q[1] < u_agu.u_load.entry_loc_q[0]) ? 1 : 0;
    chunk_order_ok = 32'(u_agu.u_load.arrived_q) ==
        load_done + 32'($countones(u_agu.u_load.staged_q));
    for (int e = 0; e < 2; e++) begin
      if (u_agu.u_load.staged_q[e]
          && 32'(u_agu.u_load.entry_loc_q[e]) != load_done + ((e == first) ? 0 : 1)) begin
        chunk_order_ok = 1'b0;
      end
    end
  end

  InvPasses :
  assert property (@(posedge clk_i) !rst_ni || (32'(queue_count_q) == 32'(slot_a) + 32'(slot_b)
      + 32'(slot_done) && !(slot_b && slot_done)));
  InvCommands :
  assert property (@(posedge clk_i) !rst_ni || ((!pend_q || legal_cmd(
      pend_cmd_q
  )) && (queue_count_q == '0 || legal_cmd(
      queue_cmd_q[0]
  )) && (queue_count_q < 2'd2 || legal_cmd(
      queue_cmd_q[1]
  ))));
  InvConfig :
  assert property (@(posedge clk_i) !rst_ni || !slot_a || (u_agu.a_cfg_q == a_expect
      && u_agu.a_lead_q == (Index == 0) && (!u_agu.a_start_q || issued == 0) && issued < words));
  InvCountB :
  assert property (@(posedge clk_i) !rst_ni || (slot_a ? head_in_a || issued == 0 : issued <= words));
  InvRegistered :
  assert property (@(posedge clk_i) !rst_ni || (u_agu.cmd_ready_q == !slot_a
      && u_agu.st_bank_q == ^u_agu.st_loc_q
      && u_agu.u_load.ready_q == (u_agu.u_load.go_i && (!u_agu.u_load.twist_i
      && !u_agu.u_load.chunk_i || (u_agu.u_load.twist_i ? u_agu.u_load.staged_q == '0
      : !(&u_agu.u_load.staged_q))))));
  InvAbort :
  assert property (@(posedge clk_i) !rst_ni || ((!slot_a || u_agu.a_abort_q == a_marked)
      && (!slot_b || u_agu.b_abort_q == queue_abort_q[0])));
  InvDrainB :
  assert property (@(posedge clk_i) !rst_ni || !slot_b || (u_agu.b_drain_q == head_chunk_load
      && 32'(u_agu.b_expect_q) == (head_store ? 0 : words)));
  InvQuiet :
  assert property (@(posedge clk_i) !rst_ni || !st_valid || u_agu.quiet_q != '0);
  InvStore :
  assert property (@(posedge clk_i) !rst_ni || !st_valid || (issued != 0
      && u_agu.st_loc_q == mk_agu_pkg::apply_map(
      loc_t'(issued - 1), u_agu.a_cfg_q.bit_map, u_agu.a_cfg_q.last_word
  ) && u_agu.a_cfg_q.op == AguStore && head_store && !slot_done && (head_in_a ? slot_a : !slot_a)));
  InvStoreWords :
  assert property (@(posedge clk_i) !rst_ni || ((head_store || st_word_q == '0 && st_hits_q == '0)
      && !(head_in_a && slot_a && head_store && 32'(st_word_q) != issued - 32'(st_valid))
      && !(slot_b && head_store && !slot_a && (32'(st_word_q) != issued - 32'(st_valid)
           || !head_marked && issued != words))
      && !(slot_b && head_store && slot_a && (st_valid || 32'(st_word_q) > words
           || !head_marked && 32'(st_word_q) != words))
      && !(slot_done && head_store && (st_valid || !head_marked && 32'(st_word_q) != words))
      && !(head_store && 32'(st_hits_q) != 32'(store_word(
      probe_loc, head_cmd.chunk.pass, int'(head_cmd.chunk.split_log)
  ) < st_word_q))));
  InvLine :
  assert property (@(posedge clk_i) !rst_ni || ((u_agu.line_valid_q & ~u_agu.line_busy_q) == '0
      && u_agu.line_busy_q[LoadTap-1:0] == '0 && !u_agu.rd_valid_q
      && (u_agu.quiet_q == 6'(32) || u_agu.line_busy_q == '0 && !st_valid)
      && (head_chunk_load && !slot_done || u_agu.line_busy_q == '0)
      && (!u_agu.u_load.tl_valid_q || u_agu.quiet_q == 6'(32) && head_chunk_load
          && !slot_done)));
  InvStaged :
  assert property (@(posedge clk_i) !rst_ni || u_agu.u_load.staged_q == '0 || (slot_a && head_in_a
      && !a_marked && head_chunk_load && !u_agu.a_start_q));
  InvChunkArrivals :
  assert property (@(posedge clk_i) !rst_ni || !(slot_a && !u_agu.a_start_q
      && u_agu.a_cfg_q.op == AguLoad && u_agu.u_load.chunk_i) || chunk_order_ok);
  InvLoadSource :
  assert property (@(posedge clk_i) !rst_ni || (ld_next_q <= ld_words_q && (!(slot_a
      && a_cmd.op == AguLoad) || ld_words_q == load_words(
      a_cmd
  ) && ld_single_q == (a_cmd.chunk.pass != ChunkCarry) &&
      32'(ld_next_q) == load_done + 32'($countones(
      u_agu.u_load.staged_q
  )) && (head_in_a || load_done == 0) && load_done < 32'(load_words(
      a_cmd
  )) && (a_cmd.chunk.pass == ChunkCarry || u_agu.a_start_q ||
         load_done == 32'(u_agu.u_load.order_q)))));
  InvIdle :
  assert property (@(posedge clk_i) !rst_ni || ((head_chunk_load || tags == 0 && waiting == 0
      && probe_wait_q == '0) && (head_carry_load && !slot_done || loaded == 0)
      && (head_valid && head_cmd.op == AguLoad || written == 0 && probe_written_q == '0)));
  InvTags :
  assert property (@(posedge clk_i) !rst_ni || !(head_chunk_load && !head_marked && !slot_done)
      || (u_agu.line_valid_q == u_agu.line_busy_q
      && sent == tags + in_line + 32'(u_agu.u_load.tl_valid_q) && line_tags_ok
      && (!u_agu.u_load.tl_valid_q || 32'(u_agu.u_load.tl_loc_q) == tags + in_line)
      && written + waiting == (head_packed ? tags >> 1 : tags)
      && 32'(probe_wait_q) + 32'(probe_written_q) == 32'(probe_row < tags)
      && 32'(probe_wait_q) <= 32'(wait_q[probe.bank])));
  InvCarry :
  assert property (@(posedge clk_i) !rst_ni || !(head_carry_load && !head_marked && !slot_done)
      || (written + loaded == accepted
      && (!u_agu.u_load.wr_valid_q[0] || !(^u_agu.u_load.entry_loc_q[0])
          && 32'(u_agu.u_load.entry_loc_q[0]) < accepted
          && 32'(u_agu.u_load.entry_loc_q[0]) + loaded >= accepted)
      && (!u_agu.u_load.wr_valid_q[1] || (^u_agu.u_load.entry_loc_q[1])
          && 32'(u_agu.u_load.entry_loc_q[1]) < accepted
          && 32'(u_agu.u_load.entry_loc_q[1]) + loaded >= accepted)
      && 32'(probe_written_q) == 32'(32'(probe_loc) + loaded < accepted)));
  InvMarked :
  assert property (@(posedge clk_i) !rst_ni || !(head_valid && head_marked && !slot_done)
      || (u_agu.line_valid_q == '0 && !u_agu.u_load.tl_valid_q && waiting == 0
      && probe_wait_q == '0 && loaded == 0
      && !st_valid && probe_written_q <= 2'd1));
  InvDone :
  assert property (@(posedge clk_i) !rst_ni || !slot_done || (written == 0 && waiting == 0
      && loaded == 0 && u_agu.line_busy_q == '0 && !st_valid && probe_wait_q == '0
      && (head_marked || (head_cmd.op != AguLoad || probe_written_q == 2'd1)
          && (!head_chunk_load || tags == head_words)
          && (!head_store || st_hits_q == 2'd1))));

  // The second tag of a chunk load and the second read of a chunk store of
  // every pass and split, a write-back, a carry load writing both banks at
  // once and the probe written
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int pass = 1; pass <= 6; pass++) begin
        for (int split = 1; split <= 2; split++) begin
          if (pass != 32'(ChunkCarry)) begin
            cover (swr_valid && tag_count_q == count_t'(1) && 32'(head_cmd.chunk.pass) == pass
                   && 32'(head_cmd.chunk.split_log) == split);
          end
          cover (st_valid && st_word_q == count_t'(1) && 32'(head_cmd.chunk.pass) == pass
                 && 32'(head_cmd.chunk.split_log) == split);
        end
      end
      cover (wr_valid);
      cover (ld_wr_valid == 2'b11);
      cover (wr_is_probe);
      cover (ld_probe);
    end
  end
`else
  int unsigned failures = 0;

  TagOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_order)
  else begin
    failures++;
    $error("%m: chunk load tag %0d arrived as word %0d", swr_tag.loc, tag_count_q);
  end

  TagAllSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_all)
  else begin
    failures++;
    $error("%m: chunk load ended after %0d tags", tag_count_q);
  end

  WriteInChunkSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_in_chunk)
  else begin
    failures++;
    $error("%m: write-back of loc %0d outside the chunk", arrive_loc);
  end

  WriteOnceSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_once)
  else begin
    failures++;
    $error("%m: probed loc %0d written twice", probe_loc);
  end

  WriteAllSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_all)
  else begin
    failures++;
    $error("%m: load ended with the probed loc %0d written %0d times", probe_loc, probe_written_q);
  end

  StoreOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_order)
  else begin
    failures++;
    $error("%m: store word %0d read from bank %0d address %0d", st_word_q, st_loc.bank,
           st_loc.addr);
  end

  StoreAllSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_all)
  else begin
    failures++;
    $error("%m: chunk store ended after %0d words", st_word_q);
  end

  StoreOnceSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_once)
  else begin
    failures++;
    $error("%m: probed loc %0d read twice", probe_loc);
  end

  StoreEverySva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_every)
  else begin
    failures++;
    $error("%m: chunk store ended with the probed loc %0d read %0d times", probe_loc, st_hits_q);
  end

  WriteApartSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_apart)
  else begin
    failures++;
    $error("%m: write-back on bank %0d collides with a store read or load", wr_bank);
  end

  StoreApartLoadSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_apart_load)
  else begin
    failures++;
    $error("%m: store read on the bank being loaded");
  end

  NoStageReadSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) no_stage_read)
  else begin
    failures++;
    $error("%m: stage read in a chunk pass");
  end

  QueueBoundSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_bound)
  else begin
    failures++;
    $error("%m: more than two passes outstanding");
  end
`endif

endmodule
