// Testbench of mk_agu's chunk passes against the four-step schedule model's vectors

`include "mk_assert.svh"

// verilator lint_off DECLFILENAME
module tb_mk_agu_chunk;
  // verilator lint_on DECLFILENAME
  import mk_pkg::*;

  localparam int unsigned Agus = 2;
  localparam int unsigned Chunks = 4;
  localparam int unsigned LoadToSwr = BuStages + MulModStages;
  // A stage read's factor pops at the multipliers, one cycle after the read register
  localparam int unsigned IssueToStagePop = 1 + SpmStageReadLatency + BuStages;
  // Switcher output to write-back, as in mk_swr
  localparam int unsigned SwrDelay = 4;
  localparam int unsigned MaxWords = 1 << LocWidth;
  localparam int unsigned Timeout = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DUT
  logic      [Agus-1:0]      cmd_valid;
  logic      [Agus-1:0]      cmd_ready;
  pass_cmd_t [Agus-1:0]      cmd;
  logic      [Agus-1:0]      done;
  logic      [Agus-1:0]      abort;
  logic      [Agus-1:0]      rd_valid;
  spm_loc_t  [Agus-1:0]      rd_loc;
  bu_mode_t  [Agus-1:0]      bu_mode;
  mm_sel_e   [Agus-1:0]      mm_sel;
  swr_mode_t [Agus-1:0]      swr_mode;
  logic      [Agus-1:0]      swr_valid;
  word_tag_t [Agus-1:0]      swr_tag;
  logic      [Agus-1:0]      wr_done;
  logic      [Agus-1:0]      tw_req_valid;
  tw_req_t   [Agus-1:0]      tw_req;
  logic      [Agus-1:0]      tw_avail;
  logic      [Agus-1:0]      tw_claim;
  logic      [Agus-1:0]      tw_pop;
  logic      [Agus-1:0][1:0] ld_valid;
  logic      [Agus-1:0]      ld_ready;
  loc_t      [Agus-1:0][1:0] ld_index;
  word_t     [Agus-1:0][1:0] ld_data;
  logic      [Agus-1:0][1:0] ld_wr_valid;
  spm_addr_t [Agus-1:0][1:0] ld_wr_addr;
  word_t     [Agus-1:0][1:0] ld_wr_data;
  logic      [Agus-1:0]      tl_valid;
  word_t     [Agus-1:0]      tl_data;
  logic      [Agus-1:0]      tw_ld_req_valid;
  tw_req_t   [Agus-1:0]      tw_ld_req;
  logic      [Agus-1:0]      tw_ld_claim;
  logic      [Agus-1:0]      tw_ld_pop;
  logic      [Agus-1:0]      st_ready;
  logic      [Agus-1:0]      st_valid;
  spm_loc_t  [Agus-1:0]      st_loc;

  for (genvar d = 0; d < Agus; d++) begin : g_agu
    mk_agu #(
        .MaxLogN     (16),
        .Index       (d),
        .NumDatapaths(2),
        .MinLogN     (8)
    ) u_agu (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .cmd_valid_i      (cmd_valid[d]),
        .cmd_ready_o      (cmd_ready[d]),
        .cmd_i            (cmd[d]),
        .done_o           (done[d]),
        .abort_i          (abort[d]),
        .rd_valid_o       (rd_valid[d]),
        .rd_loc_o         (rd_loc[d]),
        .bu_mode_o        (bu_mode[d]),
        .mm_sel_o         (mm_sel[d]),
        .swr_mode_o       (swr_mode[d]),
        .swr_valid_o      (swr_valid[d]),
        .swr_tag_o        (swr_tag[d]),
        .wr_done_i        (wr_done[d]),
        .wb_room_i        (1'b1),
        .tw_req_valid_o   (tw_req_valid[d]),
        .tw_req_ready_i   (1'b1),
        .tw_req_o         (tw_req[d]),
        .tw_avail_i       (tw_avail[d]),
        .tw_claim_o       (tw_claim[d]),
        .tw_pop_o         (tw_pop[d]),
        .ld_valid_i       (ld_valid[d]),
        .ld_ready_o       (ld_ready[d]),
        .ld_index_i       (ld_index[d]),
        .ld_data_i        (ld_data[d]),
        .ld_wr_valid_o    (ld_wr_valid[d]),
        .ld_wr_addr_o     (ld_wr_addr[d]),
        .ld_wr_data_o     (ld_wr_data[d]),
        .tl_valid_o       (tl_valid[d]),
        .tl_data_o        (tl_data[d]),
        .tw_ld_req_valid_o(tw_ld_req_valid[d]),
        .tw_ld_req_ready_i(1'b1),
        .tw_ld_req_o      (tw_ld_req[d]),
        .tw_ld_avail_i    (1'b0),
        .tw_ld_claim_o    (tw_ld_claim[d]),
        .tw_ld_pop_o      (tw_ld_pop[d]),
        .st_ready_i       (st_ready[d]),
        .st_valid_o       (st_valid[d]),
        .st_loc_o         (st_loc[d])
    );
  end

  // Vectors of one pass
  // A request is compared on the fields that the model gives: op, exp, shift,
  // step, split, segment and negacyclic
  typedef logic [6:0][31:0] req_fields_t;

  int m;
  int split_log;
  int pass_code;
  int negacyclic;
  logic factor;
  req_fields_t exp_req[int][int];
  // Sub-job last pass: k2, xform and stage, reads and requests in read order
  logic final_mode;
  int final_k2;
  int final_xform;
  int final_stage;
  loc_t exp_read[$];
  req_fields_t exp_final_req[$];
  logic [63:0] hdr[8];
  int rows;
  int words;
  loc_t exp_write[$];
  loc_t exp_store[$];
  bu_mode_t exp_bu;
  swr_mode_t exp_swr;
  logic carry;

  int passed;
  int failed;
  int cycle;
  int passes_run;

  function automatic void check(input logic cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20)
        $display("FAIL @%0d m=%0d N2=%0d pass %0d: %s", cycle, m, 1 << split_log, pass_code, what);
    end
  endfunction

  function automatic loc_t loc_of(input spm_loc_t where);
    return loc_t'({where.addr, where.bank ^ (^where.addr)});
  endfunction

  function automatic word_t point_ids(input int chunk, input int row);
    word_t w;
    for (int l = 0; l < Lanes; l++) w[l] = (64'(chunk) << 32) | 64'((row << 4) | l);
    return w;
  endfunction

  task automatic read_pass(input string path);
    int fd;
    int code;
    string tok;
    logic [63:0] value;
    int chunk_id;
    req_fields_t fields;
    exp_write.delete();
    exp_store.delete();
    exp_req.delete();
    factor = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "no chunk vectors %s", path);
    code = $fscanf(fd, "%s %d %d %d %d", tok, m, split_log, pass_code, negacyclic);
    for (int i = 0; i < 8; i++) code = $fscanf(fd, "%h", hdr[i]);
    while ($fscanf(
        fd, "%s %h", tok, value
    ) == 2) begin
      if (tok == "G") exp_write.push_back(loc_t'(value));
      else if (tok == "W") exp_store.push_back(loc_t'(value));
      else if (tok == "T") begin
        chunk_id = int'(value);
        code = $fscanf(fd, "%h", value);
        for (int f = 6; f >= 0; f--) code = $fscanf(fd, "%h", fields[f]);
        exp_req[chunk_id][int'(value)] = fields;
        factor = 1'b1;
      end
    end
    $fclose(fd);
    exp_bu = '{op: bu_op_e'(hdr[0]), radix: radix_e'(hdr[1])};
    exp_swr = '{
        op: swr_op_e'(hdr[2]),
        radix: radix_e'(hdr[3]),
        field: 4'(hdr[4]),
        pack_odd: hdr[5][0]
    };
    rows = int'(hdr[6]);
    words = int'(hdr[7]);
    carry = (pass_code == int'(ChunkCarry));
  endtask

  // Per generator state: commands, the chunk in each slot, the DMA, the datapath and the
  // write-back
  typedef struct {
    logic is_store;
    int   chunk;
  } chunk_step_t;

  typedef struct {
    loc_t loc;
    int   at;
  } wb_t;

  chunk_step_t queue[Agus][$];
  chunk_step_t running[Agus][$];
  int ld_next[Agus];
  logic ld_pending[Agus];
  int tl_next[Agus];
  int tags_seen[Agus];
  int line_at[Agus][$];
  int line_row[Agus][$];
  int group_fill[Agus];
  int write_next[Agus];
  wb_t wb_q[Agus][$];
  int wr_chunk[Agus][MaxWords];
  int rd_chunk[Agus][MaxWords];
  int st_next[Agus];
  int written[Agus];
  int conflicts;
  int passes_queued;
  // An abort is held for abort_left cycles, and the aborted pass ends without its checks
  int abort_left[Agus];
  logic aborted[Agus];
  int aborted_passes;
  // Stage twiddles: requests of the newest load, factors held, claims waiting for their pop
  int req_chunk[Agus];
  int req_next[Agus];
  int tokens[Agus];
  int claim_at[Agus][$];
  int requests_checked;
  int read_next;
  // Claims leave a register, so each is checked against the avail of the cycle before
  logic avail_last[Agus];

  function automatic req_fields_t fields_of(input tw_req_t req);
    return {
      32'(req.op),
      32'(req.exp),
      32'(req.shift),
      32'(req.step),
      32'(req.large_job.split),
      32'(req.large_job.segment),
      32'(req.large_job.negacyclic)
    };
  endfunction

  function automatic int group_rows(input swr_mode_t mode);
    unique case (mode.op)
      SwrBypass: return 1;
      SwrTranspose: return 16;
      default: return 2 << int'(mode.radix);
    endcase
  endfunction

  // Stimulus at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < Agus; d++) begin
        cmd_valid[d] = queue[d].size() != 0;
        cmd[d] = '0;
        if (queue[d].size() != 0) begin
          cmd[d].op = queue[d][0].is_store ? AguStore : AguLoad;
          cmd[d].log_n = log_n_t'(m);
          cmd[d].xform = XformMulForward;
          cmd[d].chunk.pass = chunk_pass_e'(pass_code);
          cmd[d].chunk.split_log = 2'(split_log);
          cmd[d].large_job.chunk = ChunkIdxWidth'(queue[d][0].chunk);
          cmd[d].large_job.negacyclic = negacyclic[0];
          if (final_mode) begin
            cmd[d].op = AguStage;
            cmd[d].xform = xform_e'(final_xform);
            cmd[d].stage = StageIdxWidth'(final_stage);
            cmd[d].chunk = '0;
            cmd[d].large_job = '{
                sub_job: 1'b1,
                split_log: SplitLogWidth'(split_log),
                segment: SegmentWidth'(final_k2),
                negacyclic: negacyclic[0],
                chunk: '0
            };
          end
        end
        st_ready[d] = ($urandom % 4 != 0);
        // The generator's avail counts the claim of the last avail as on its way
        avail_last[d] = tw_avail[d];
        tw_avail[d] = tokens[d] - int'(tw_avail[d]) > 0 && ($urandom % 4 != 0);

        // An abort flushes the switcher and stops the DMA
        abort[d] = abort_left[d] > 0;
        if (abort[d]) begin
          abort_left[d]--;
          wb_q[d].delete();
          tokens[d] = 0;
          ld_valid[d] = 2'b00;
          ld_pending[d] = 1'b0;
        end

        // Write-back in arrival order, blind to reads, so a clash would show
        wr_done[d] = wb_q[d].size() != 0 && wb_q[d][0].at <= cycle;

        // DMA: chunk words one per cycle on slot 0, carry words in pairs by bank
        if (!ld_pending[d] && !abort[d] && !aborted[d] && !final_mode) begin
          ld_valid[d] = 2'b00;
          if (running[d].size() != 0 && !running[d][0].is_store && ld_next[d] < rows
              && ($urandom % 4 != 0)) begin
            int count;
            count = (carry && ld_next[d] % 2 == 0 && ld_next[d] + 1 < rows && ($urandom % 2 == 0))
                ? 2 : 1;
            for (int i = 0; i < count; i++) begin
              int slot;
              slot = carry ? int'(^loc_t'(ld_next[d] + i)) : 0;
              ld_valid[d][slot] = 1'b1;
              ld_index[d][slot] = loc_t'(ld_next[d] + i);
              ld_data[d][slot] = point_ids(running[d][0].chunk, ld_next[d] + i);
            end
            ld_pending[d] = 1'b1;
          end
        end
      end
    end
  end

  // Outputs at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int d = 0; d < Agus; d++) begin
        int   chunk;
        // Reads and carry writes issued before the abort still show in its first cycle
        logic was_aborted;
        chunk = running[d].size() ? running[d][0].chunk : -1;
        was_aborted = aborted[d];
        if (cmd_valid[d] && cmd_ready[d]) begin
          running[d].push_back(queue[d].pop_front());
          if (running[d].size() == 1) chunk = running[d][0].chunk;
        end
        check(!tw_ld_req_valid[d] && !tw_ld_claim[d] && !tw_ld_pop[d],
              "load-twist traffic in a chunk pass");

        // Stage twiddles, compared with the model's requests of the chunk
        if (cmd_valid[d] && cmd_ready[d] && cmd[d].op == AguLoad) begin
          req_chunk[d] = int'(cmd[d].large_job.chunk);
          req_next[d]  = 0;
        end
        if (final_mode) begin
          check(!tl_valid[d], "load word in a sub-job's last pass");
          if (rd_valid[d]) begin
            check(read_next < exp_read.size() && loc_of(rd_loc[d]) == exp_read[read_next],
                  $sformatf("last pass read %0d: loc %h", read_next, loc_of(rd_loc[d])));
            read_next++;
          end
          if (tw_req_valid[d]) begin
            check(d == 0, "request of the second generator in a stage pass");
            check(req_next[d] < exp_final_req.size() && fields_of(tw_req[d]
                  ) == exp_final_req[req_next[d]] && tw_req[d].k == '0, $sformatf(
                  "final factor request %0d: %p", req_next[d], fields_of(tw_req[d])));
            req_next[d]++;
            requests_checked++;
            tokens[d]++;
          end
          if (swr_valid[d]) wb_q[d].push_back('{loc: swr_tag[d].loc, at: cycle + int'(SwrDelay)});
        end else begin
          check(!rd_valid[d], "stage read in a chunk pass");
          if (tw_req_valid[d]) begin
            check(factor, "twiddle request of a chunk load without factors");
            check(exp_req.exists(req_chunk[d]) && exp_req[req_chunk[d]].exists(req_next[d]
                  ) && fields_of(tw_req[d]
                  ) == exp_req[req_chunk[d]][req_next[d]] && tw_req[d].k == '0 &&
                      tw_req[d].radix == Radix16,
                  $sformatf(
                  "agu %0d chunk %0d request %0d: %p",
                  d,
                  req_chunk[d],
                  req_next[d],
                  fields_of(
                      tw_req[d]
                  )
                  ));
            req_next[d]++;
            requests_checked++;
            tokens[d]++;
          end
        end
        if (tw_claim[d]) begin
          check(avail_last[d] && (tokens[d] > 0 || abort[d]), "claim without a factor");
          check(final_mode || tl_valid[d], "claim apart from its load word");
          if (tokens[d] > 0) tokens[d]--;
          claim_at[d].push_back(final_mode ? cycle - 1 : cycle);
        end
        if (tw_pop[d]) begin
          check(claim_at[d].size() != 0
                && claim_at[d][0] + int'(final_mode ? IssueToStagePop : BuStages) == cycle,
                "factor pop apart from the word at the multipliers");
          if (claim_at[d].size() != 0) void'(claim_at[d].pop_front());
        end
        // Words claimed before an abort still pop their factors as they drain
        // A stage read leaves with its registered claim
        if (final_mode) check(rd_valid[d] == tw_claim[d], "stage read without its claim");

        if (final_mode) begin
          if (wr_done[d]) begin
            void'(wb_q[d].pop_front());
            written[d]++;
          end
          if (done[d]) begin
            check(running[d].size() != 0, "done without a pass");
            if (running[d].size() != 0) void'(running[d].pop_front());
            check(
                read_next == words && req_next[d] == words && written[d] == words
                  && claim_at[d].size() == 0,
                $sformatf(
                "last pass: %0d reads, %0d requests, %0d writes of %0d words",
                read_next,
                req_next[d],
                written[d],
                words
                ));
            written[d] = 0;
            passes_run++;
          end
        end else begin

          // Load words into the datapath
          if (ld_pending[d] && ld_ready[d]) begin
            ld_next[d] += int'(ld_valid[d][0]) + int'(ld_valid[d][1]);
            ld_pending[d] = 1'b0;
          end
          if (tl_valid[d]) begin
            check(!carry, "carry word sent into the datapath");
            // A word sent just before the abort leaves its register as the abort arrives
            check(!aborted[d], "chunk word sent after an abort");
            check(tl_data[d] == point_ids(chunk, tl_next[d]), $sformatf(
                  "agu %0d chunk %0d load word %0d out of order", d, chunk, tl_next[d]));
            check(
                bu_mode[d] == exp_bu && swr_mode[d] == exp_swr
                && mm_sel[d] == (factor ? MmFactor : MmOne),
                "datapath controls of the chunk load");
            line_at[d].push_back(cycle + int'(LoadToSwr));
            line_row[d].push_back(tl_next[d]);
            tl_next[d]++;
          end

          // Tags at the switcher, and the model's writes of each finished group
          if (swr_valid[d]) begin
            int row;
            check(line_at[d].size() != 0 && line_at[d][0] == cycle, "tag latency");
            row = line_row[d].size() ? line_row[d][0] : -1;
            if (line_at[d].size() != 0) begin
              void'(line_at[d].pop_front());
              void'(line_row[d].pop_front());
            end
            check(swr_tag[d].loc == loc_t'(row), $sformatf(
                  "agu %0d tag %h for row %0d", d, swr_tag[d].loc, row));
            check(swr_tag[d].last == (row == rows - 1), "last flag of the chunk");
            group_fill[d]++;
            if (group_fill[d] == group_rows(exp_swr)) begin
              int outs;
              outs = exp_swr.pack_odd ? group_fill[d] / 2 : group_fill[d];
              for (int q = 0; q < outs; q++) begin
                check(write_next[d] < exp_write.size(), "more switcher writes than the model's");
                if (write_next[d] < exp_write.size()) begin
                  wb_q[d].push_back('{loc: exp_write[write_next[d]],
                                    at: cycle + int'(SwrDelay) + q});
                  write_next[d]++;
                end
              end
              group_fill[d] = 0;
            end
          end

          if (abort[d]) begin
            aborted[d] = 1'b1;
            line_at[d].delete();
            line_row[d].delete();
            group_fill[d] = 0;
          end

          // Scratchpad writes: switcher write-back and carry load ports
          if (wr_done[d]) begin
            wb_t e;
            e = wb_q[d].pop_front();
            check(wr_chunk[d][e.loc] != chunk, $sformatf("loc %h written twice", e.loc));
            wr_chunk[d][e.loc] = chunk;
            written[d]++;
            if (st_valid[d] && st_loc[d].bank == ^e.loc) conflicts++;
          end
          for (int b = 0; b < 2; b++) begin
            if (ld_wr_valid[d][b]) begin
              loc_t loc;
              check(!was_aborted, "carry write after an abort");
              loc = loc_of('{bank: 1'(b), addr: ld_wr_addr[d][b]});
              check(carry, "scratchpad load port outside the carry pass");
              check(int'(loc) < words && ld_wr_data[d][b] == point_ids(chunk, int'(loc)),
                    "carry word placement");
              check(wr_chunk[d][loc] != chunk, $sformatf("loc %h written twice", loc));
              wr_chunk[d][loc] = chunk;
              written[d]++;
              if (st_valid[d] && st_loc[d].bank == 1'(b)) conflicts++;
            end
          end

          // Store reads
          if (st_valid[d]) begin
            loc_t loc;
            loc = loc_of(st_loc[d]);
            check(running[d].size() != 0 && running[d][0].is_store, "store read outside a store");
            check(!was_aborted, "store read after an abort");
            check(st_next[d] < exp_store.size() && loc == exp_store[st_next[d]], $sformatf(
                  "agu %0d chunk %0d store read %0d: loc %h", d, chunk, st_next[d], loc));
            check(wr_chunk[d][loc] == chunk, $sformatf("loc %h read before it was written", loc));
            check(rd_chunk[d][loc] != chunk, $sformatf("loc %h read twice", loc));
            rd_chunk[d][loc] = chunk;
            st_next[d]++;
          end

          // Pass ends
          if (done[d]) begin
            check(running[d].size() != 0, "done without a pass");
            if (running[d].size() != 0) begin
              chunk_step_t j;
              j = running[d].pop_front();
              if (aborted[d]) begin
                check(running[d].size() == 0 && wb_q[d].size() == 0, "passes left after an abort");
                aborted[d] = 1'b0;
                aborted_passes++;
                st_next[d] = 0;
                ld_next[d] = 0;
                tl_next[d] = 0;
                write_next[d] = 0;
                written[d] = 0;
                group_fill[d] = 0;
              end else if (j.is_store) begin
                check(st_next[d] == words, $sformatf(
                      "store of chunk %0d read %0d of %0d words", j.chunk, st_next[d], words));
                st_next[d] = 0;
              end else begin
                check(written[d] == words && ld_next[d] == rows && wb_q[d].size() == 0, $sformatf(
                      "load of chunk %0d wrote %0d of %0d words", j.chunk, written[d], words));
                check(carry || (tl_next[d] == rows && write_next[d] == exp_write.size()),
                      "chunk load words");
                ld_next[d] = 0;
                tl_next[d] = 0;
                write_next[d] = 0;
                written[d] = 0;
                group_fill[d] = 0;
              end
              passes_run++;
            end
          end
        end
      end
    end
  end

  // The last inverse pass of a sub-job on the first generator, with the
  // final factor of segment k2 in place of N1^-1
  task automatic run_final(input string path);
    int fd;
    int code;
    int start;
    string tok;
    logic [63:0] value;
    req_fields_t fields;
    exp_read.delete();
    exp_final_req.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "no final factor vectors %s", path);
    code = $fscanf(
        fd,
        "%s %d %d %d %d %d %d",
        tok,
        m,
        split_log,
        final_k2,
        negacyclic,
        final_xform,
        final_stage
    );
    while ($fscanf(
        fd, "%s %h", tok, value
    ) == 2) begin
      if (tok == "R") exp_read.push_back(loc_t'(value));
      else if (tok == "T") begin
        code = $fscanf(fd, "%h", value);
        for (int f = 6; f >= 0; f--) code = $fscanf(fd, "%h", fields[f]);
        exp_final_req.push_back(fields);
      end
    end
    $fclose(fd);
    words = 1 << (m - 4);
    read_next = 0;
    req_next[0] = 0;
    final_mode = 1'b1;
    queue[0].push_back('{is_store: 1'b0, chunk: 0});
    passes_queued++;
    start = cycle;
    while ((queue[0].size() || running[0].size()) && cycle - start < Timeout) begin
      @(posedge clk);
    end
    check(cycle - start < Timeout, $sformatf("%s did not finish", path));
    repeat (4) @(posedge clk);
    final_mode = 1'b0;
  endtask

  task automatic run_file(input string path);
    int start;
    read_pass(path);
    for (int d = 0; d < Agus; d++) begin
      for (int a = 0; a < MaxWords; a++) begin
        wr_chunk[d][a] = -1;
        rd_chunk[d][a] = -1;
      end
    end
    // Chunk c loads into and stores from scratchpad c mod 2, and each
    // generator takes its next load while its store drains
    for (int c = 0; c < int'(Chunks); c++) begin
      queue[c%2].push_back('{is_store: 1'b0, chunk: c});
      queue[c%2].push_back('{is_store: 1'b1, chunk: c});
      passes_queued += 2;
    end
    start = cycle;
    while ((queue[0].size() || queue[1].size() || running[0].size() || running[1].size())
           && cycle - start < Timeout) begin
      @(posedge clk);
    end
    check(cycle - start < Timeout, $sformatf("%s did not finish", path));
    repeat (4) @(posedge clk);
  endtask

  // A chunk aborted halfway through its load or its store, then a whole chunk on the same
  // scratchpad. No command waits at the abort, as in the sequencer.
  task automatic run_abort(input string path, input logic in_store);
    int start;
    read_pass(path);
    for (int a = 0; a < MaxWords; a++) begin
      wr_chunk[0][a] = -1;
      rd_chunk[0][a] = -1;
    end
    queue[0].push_back('{is_store: 1'b0, chunk: Chunks});
    if (in_store) queue[0].push_back('{is_store: 1'b1, chunk: Chunks});
    start = cycle;
    while (!(in_store ? st_next[0] >= words / 2 : ld_next[0] >= rows / 2)
           && cycle - start < Timeout) begin
      @(posedge clk);
    end
    check(queue[0].size() == 0, "command waiting at the abort");
    abort_left[0] = $urandom_range(1, 4);
    passes_queued += in_store ? 2 : 1;
    while ((queue[0].size() || running[0].size() || aborted[0]) && cycle - start < Timeout) begin
      @(posedge clk);
    end
    queue[0].push_back('{is_store: 1'b0, chunk: Chunks + 1});
    queue[0].push_back('{is_store: 1'b1, chunk: Chunks + 1});
    passes_queued += 2;
    while ((queue[0].size() || running[0].size()) && cycle - start < Timeout) begin
      @(posedge clk);
    end
    check(cycle - start < Timeout, $sformatf("aborted %s did not finish", path));
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string dir;
    string name;
    int    fd;
    passed = 0;
    failed = 0;
    cycle = 0;
    conflicts = 0;
    passes_run = 0;
    passes_queued = 0;
    aborted_passes = 0;
    rst_n = 1'b0;
    cmd_valid = '0;
    abort = '0;
    ld_valid = '0;
    ld_index = '0;
    ld_data = '0;
    wr_done = '0;
    st_ready = '0;
    for (int d = 0; d < Agus; d++) begin
      ld_pending[d] = 1'b0;
      ld_next[d] = 0;
      tl_next[d] = 0;
      group_fill[d] = 0;
      write_next[d] = 0;
      st_next[d] = 0;
      written[d] = 0;
      abort_left[d] = 0;
      aborted[d] = 1'b0;
      req_chunk[d] = -1;
      req_next[d] = 0;
      tokens[d] = 0;
      avail_last[d] = 1'b0;
    end
    final_mode = 1'b0;
    requests_checked = 0;
    tw_avail = '0;
    if (!$value$plusargs("chunk_vectors=%s", dir)) $fatal(1, "+chunk_vectors=DIR is required");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    fd = $fopen({dir, "/list.txt"}, "r");
    if (fd == 0) $fatal(1, "no chunk vector list in %s", dir);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      run_file({dir, "/", name});
    end
    $fclose(fd);
    run_abort({dir, "/agu_cross_neg_12_2.txt"}, 1'b0);
    run_abort({dir, "/agu_interleave_16_1.txt"}, 1'b0);
    run_abort({dir, "/agu_carry_12_1.txt"}, 1'b0);
    run_abort({dir, "/agu_cross_16_2.txt"}, 1'b1);
    fd = $fopen({dir, "/final_list.txt"}, "r");
    if (fd == 0) $fatal(1, "no final factor list in %s", dir);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      run_final({dir, "/", name});
    end
    $fclose(fd);
    check(aborted_passes == 4, $sformatf("%0d of 4 chunk passes aborted", aborted_passes));
    check(conflicts == 0, $sformatf("%0d cycles read and wrote one bank", conflicts));
    check(passes_run == passes_queued, $sformatf(
          "%0d of %0d chunk passes ran", passes_run, passes_queued));
    $display("agu chunks: %0d passes, %0d of them aborted, %0d bank clashes, %0d requests",
             passes_run, aborted_passes, conflicts, requests_checked);
    $display("agu chunks: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "agu chunks: failures");
    $finish;
  end

endmodule
