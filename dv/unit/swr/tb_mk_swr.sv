// Unit testbench of mk_swr against a model of the switcher modes

// verilator lint_off DECLFILENAME
// The simulator run lines name the top module tb
module tb_mk_swr;
  // verilator lint_on DECLFILENAME
  import mk_pkg::*;

  localparam int unsigned MaxLatency = 4;
  localparam int unsigned PassTimeout = 20000;

  typedef struct {
    loc_t  loc;
    word_t data;
    logic  last;
    int    group;
  } item_t;

  typedef enum int {
    GapsNone,
    GapsLight,
    GapsHeavy,
    GapsQuiet
  } gaps_e;

  logic clk;
  logic rst_n;
  swr_mode_t mode;
  logic in_valid;
  word_t in_data;
  word_tag_t in_tag;
  logic rd_valid;
  logic rd_bank;
  logic wr_valid;
  spm_loc_t wr_loc;
  word_t wr_data;
  logic empty;
  logic room;
  logic flush;

  // The shallow copy serves the closed-loop test, where an adversary can
  // fill it; shallow selects the copy in use
  localparam int unsigned ShallowDepth = 8;

  logic shallow;
  logic [1:0] part_wr_valid;
  logic [1:0] part_empty;
  logic [1:0] part_room;
  spm_loc_t part_wr_loc[2];
  word_t part_wr_data[2];

  mk_swr dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .mode_i    (mode),
      .in_valid_i(in_valid && !shallow),
      .in_data_i (in_data),
      .in_tag_i  (in_tag),
      .rd_valid_i(rd_valid && !shallow),
      .rd_bank_i (rd_bank),
      .wr_valid_o(part_wr_valid[0]),
      .wr_loc_o  (part_wr_loc[0]),
      .wr_data_o (part_wr_data[0]),
      .empty_o   (part_empty[0]),
      .room_o    (part_room[0]),
      .flush_i   (flush)
  );

  mk_swr #(
      .FifoDepth(ShallowDepth)
  ) dut_shallow (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .mode_i    (mode),
      .in_valid_i(in_valid && shallow),
      .in_data_i (in_data),
      .in_tag_i  (in_tag),
      .rd_valid_i(rd_valid && shallow),
      .rd_bank_i (rd_bank),
      .wr_valid_o(part_wr_valid[1]),
      .wr_loc_o  (part_wr_loc[1]),
      .wr_data_o (part_wr_data[1]),
      .empty_o   (part_empty[1]),
      .room_o    (part_room[1]),
      .flush_i   (flush)
  );

  assign wr_valid = part_wr_valid[shallow];
  assign wr_loc   = part_wr_loc[shallow];
  assign wr_data  = part_wr_data[shallow];
  assign empty    = part_empty[shallow];
  assign room     = part_room[shallow];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Scoreboard state of the running pass
  word_t expected[int];
  int group_of[int];
  longint group_last_in[int];
  longint group_first_out[int];
  longint cycle;
  int pass_errors;
  int passes_ok;
  int passes_failed;
  int words_checked;
  int max_latency;
  int max_backlog;
  int room_low_cycles;
  int chunk_passes;

  function automatic void fail(input string what);
    pass_errors++;
    if (pass_errors <= 5) begin
      $display("[%0d] swr error: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned field_width(input swr_op_e op, input radix_e radix);
    case (op)
      SwrBypass: return 0;
      SwrTranspose: return 4;
      default: return int'(radix) + 1;
    endcase
  endfunction

  function automatic loc_t loc_of(input spm_loc_t where);
    loc_t loc;
    loc = loc_t'({where.addr, 1'b0});
    loc[0] = where.bank ^ (^where.addr);
    return loc;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int l = 0; l < Lanes; l++) begin
      word[l] = {$urandom(), $urandom()};
    end
    return word;
  endfunction

  // Output words of one group, written from the mode definitions
  function automatic void model_group(input swr_mode_t m, input loc_t base, input word_t x[Lanes],
                                      input int group);
    int unsigned size;
    int unsigned span;
    word_t out[Lanes];
    loc_t loc;

    size = 1 << field_width(m.op, m.radix);
    span = Lanes / size;
    for (int q = 0; q < Lanes; q++) begin
      out[q] = '0;
    end
    case (m.op)
      SwrBypass: out[0] = x[0];
      SwrTranspose: begin
        for (int q = 0; q < 16; q++) begin
          for (int y = 0; y < 16; y++) begin
            out[q][y] = x[y][q];
          end
        end
      end
      SwrExchangeForward: begin
        for (int q = 0; q < int'(size); q++) begin
          for (int g = 0; g < int'(span); g++) begin
            for (int t = 0; t < int'(size); t++) begin
              out[q][g*size+t] = x[t][q*span+g];
            end
          end
        end
      end
      default: begin
        for (int t = 0; t < int'(size); t++) begin
          for (int q = 0; q < int'(size); q++) begin
            for (int g = 0; g < int'(span); g++) begin
              out[t][q*span+g] = x[q][g*size+t];
            end
          end
        end
      end
    endcase
    for (int q = 0; q < int'(size); q++) begin
      loc = base | loc_t'(q << m.field);
      if (expected.exists(int'(loc))) begin
        $fatal(1, "testbench built location %0d twice", loc);
      end
      expected[int'(loc)] = out[q];
      group_of[int'(loc)] = group;
    end
  endfunction

  // Write monitor
  // A write leaves one cycle after its pick, so it must keep off the bank
  // read in the cycle before. A flush stops the picks but not the word
  // already picked, which may still leave in the flush cycle.
  initial begin
    int backlog;
    logic last_rd_valid;
    logic last_rd_bank;
    last_rd_valid = 1'b0;
    last_rd_bank  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        last_rd_valid = 1'b0;
        continue;
      end
      if (in_valid) begin
        group_last_in[group_of[int'(in_tag.loc)]] = cycle;
      end
      backlog = shallow ? int'(dut_shallow.fifo_level[0]) + int'(dut_shallow.fifo_level[1])
                      : int'(dut.fifo_level[0]) + int'(dut.fifo_level[1]);
      if (backlog > max_backlog) begin
        max_backlog = backlog;
      end
      if (!room) begin
        room_low_cycles++;
      end
      if (wr_valid) begin
        int loc;
        loc = int'(loc_of(wr_loc));
        if (last_rd_valid && (last_rd_bank == wr_loc.bank)) begin
          fail($sformatf("write to bank %0d one cycle after a read of it", wr_loc.bank));
        end
        if (flush) begin
          // The aborted pass's last pick
        end else if (!expected.exists(loc)) begin
          fail($sformatf("unexpected or repeated write to location %0d", loc));
        end else begin
          if (expected[loc] != wr_data) begin
            fail($sformatf("data mismatch at location %0d", loc));
          end
          if (!group_first_out.exists(group_of[loc])) begin
            group_first_out[group_of[loc]] = cycle;
          end
          expected.delete(loc);
          words_checked++;
        end
      end
      last_rd_valid = rd_valid;
      last_rd_bank  = rd_bank;
      cycle++;
    end
  end

  // Stimulus of one pass
  item_t items[$];
  int in_at[];
  logic read_at[];
  logic bank_at[];

  task automatic build_pass(input swr_mode_t m, input int unsigned loc_bits);
    int unsigned s;
    int unsigned size;
    loc_t bases[$];
    int order[$];
    word_t x[Lanes];
    item_t item;

    items.delete();
    expected.delete();
    group_of.delete();
    group_last_in.delete();
    group_first_out.delete();
    s = field_width(m.op, m.radix);
    size = 1 << s;
    for (int v = 0; v < (1 << loc_bits); v++) begin
      if ((v & (((1 << s) - 1) << m.field)) == 0) begin
        bases.push_back(loc_t'(v));
      end
    end
    bases.shuffle();
    foreach (bases[g]) begin
      order.delete();
      for (int f = 0; f < int'(size); f++) begin
        order.push_back(f);
        x[f] = random_word();
      end
      for (int f = int'(size); f < Lanes; f++) begin
        x[f] = '0;
      end
      order.shuffle();
      foreach (order[k]) begin
        item.loc   = bases[g] | loc_t'(order[k] << m.field);
        item.data  = x[order[k]];
        item.last  = 1'b0;
        item.group = g;
        items.push_back(item);
      end
      model_group(m, bases[g], x, g);
    end
    items[items.size()-1].last = 1'b1;
  endtask

  // Reads come from the same words one pipeline latency earlier, and extra
  // reads fill some of the idle read cycles
  task automatic plan_cycles(input int unsigned latency, input gaps_e gaps, input int extra_pct,
                             input int unsigned size);
    int unsigned t;
    int unsigned total;
    int unsigned gap_before[];
    logic last_bank;

    t = 0;
    total = 0;
    gap_before = new[items.size()];
    foreach (items[k]) begin
      case (gaps)
        GapsLight: gap_before[k] = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0;
        GapsHeavy: gap_before[k] = $urandom_range(0, 4);
        GapsQuiet: gap_before[k] = (k % size == 0) ? 24 : $urandom_range(0, 1);
        default:   gap_before[k] = 0;
      endcase
      total += gap_before[k] + 1;
    end
    in_at   = new[total + latency + 1];
    read_at = new[total + latency + 1];
    bank_at = new[total + latency + 1];
    foreach (in_at[c]) begin
      in_at[c]   = -1;
      read_at[c] = 1'b0;
      bank_at[c] = 1'b0;
    end
    foreach (items[k]) begin
      t += gap_before[k];
      if (t + latency >= in_at.size()) begin
        $fatal(1, "testbench plan overrun");
      end
      in_at[t+latency] = k;
      if (gaps != GapsQuiet) begin
        read_at[t] = 1'b1;
        bank_at[t] = ^items[k].loc;
      end
      t++;
    end
    last_bank = 1'b0;
    foreach (read_at[c]) begin
      if (!read_at[c] && ($urandom_range(0, 99) < extra_pct)) begin
        read_at[c] = 1'b1;
        last_bank  = ($urandom_range(0, 1) == 0) ? last_bank : !last_bank;
        bank_at[c] = last_bank;
      end
    end
  endtask

  task automatic idle_inputs();
    in_valid = 1'b0;
    in_data  = '0;
    in_tag   = '0;
  endtask

  task automatic run_pass(input swr_mode_t m, input int unsigned loc_bits, input gaps_e gaps,
                          input int extra_pct, input int abort_at);
    int unsigned latency;
    int unsigned waited;
    logic last_bank;

    pass_errors = 0;
    build_pass(m, loc_bits);
    latency = (gaps == GapsQuiet) ? 0 : $urandom_range(2, 30);
    plan_cycles(latency, gaps, extra_pct, 1 << field_width(m.op, m.radix));
    mode = m;

    foreach (in_at[c]) begin
      @(negedge clk);
      if (c == abort_at) begin
        flush = 1'b1;
        idle_inputs();
        rd_valid = 1'b0;
        expected.delete();
        @(negedge clk);
        flush = 1'b0;
        if (!empty) begin
          fail("not empty after flush");
        end
        break;
      end
      rd_valid = read_at[c];
      rd_bank  = bank_at[c];
      if (in_at[c] >= 0) begin
        in_valid = 1'b1;
        in_data  = items[in_at[c]].data;
        in_tag   = '{loc: items[in_at[c]].loc, last: items[in_at[c]].last};
      end else begin
        idle_inputs();
      end
    end

    // Drain, with extra reads still competing
    waited = 0;
    last_bank = 1'b0;
    while ((expected.size() != 0 || !empty) && waited < PassTimeout) begin
      @(negedge clk);
      idle_inputs();
      rd_valid  = ($urandom_range(0, 99) < extra_pct);
      last_bank = ($urandom_range(0, 1) == 0) ? last_bank : !last_bank;
      rd_bank   = last_bank;
      waited++;
    end
    @(negedge clk);
    rd_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d words never written", expected.size()));
    end
    if (!empty) begin
      fail("not empty at the end of the pass");
    end
    if (gaps == GapsQuiet) begin
      foreach (group_last_in[g]) begin
        int gap;
        gap = int'(group_first_out[g] - group_last_in[g]);
        if (gap > max_latency) begin
          max_latency = gap;
        end
        if (gap > int'(MaxLatency) || gap < 1) begin
          fail($sformatf("group %0d took %0d cycles to its first write", g, gap));
        end
      end
    end
    if (pass_errors == 0) begin
      passes_ok++;
    end else begin
      passes_failed++;
      $display("swr: pass failed, op %s radix %0d field %0d bits %0d gaps %s extra %0d%%",
               m.op.name(), m.radix, m.field, loc_bits, gaps.name(), extra_pct);
    end
  endtask

  // Closed loop as the address generator runs it: a read is issued only in a
  // cycle with room, is seen by the switcher a cycle later and its word
  // arrives after the pipeline latency. Reads stall in long random runs as
  // when the twiddle factors run dry. The adversary also holds half of the
  // word reads of the emptier bank and reads the bank with more waiting
  // words in every cycle without a word read, room permitting, so the
  // backlog climbs until room_o holds the reads.
  task automatic run_closed(input swr_mode_t m, input int unsigned loc_bits, input logic adversary);
    int unsigned latency;
    int next;
    int arrived;
    int stall_left;
    int arrive_at[int];
    logic read_next;
    logic bank_next;
    int waited;
    int t;

    pass_errors = 0;
    build_pass(m, loc_bits);
    latency = adversary ? 30 : $urandom_range(2, 30);
    mode = m;
    next = 0;
    arrived = 0;
    stall_left = 0;
    read_next = 1'b0;
    bank_next = 1'b0;
    t = 0;

    while (arrived < items.size()) begin
      logic issue;
      logic extra;
      logic bank;
      int   level0;
      int   level1;
      @(negedge clk);
      rd_valid = read_next;
      rd_bank  = bank_next;
      if (arrive_at.exists(t)) begin
        in_valid = 1'b1;
        in_data  = items[arrive_at[t]].data;
        in_tag   = '{loc: items[arrive_at[t]].loc, last: items[arrive_at[t]].last};
        arrived++;
      end else begin
        idle_inputs();
      end

      // Issue decision at the end of the cycle, with the room of this cycle
      // and the FIFO levels of the next
      @(posedge clk);
      issue = 1'b0;
      bank  = 1'b0;
      if (shallow) begin
        level0 = int'(dut_shallow.fifo_level[0]) + int'(dut_shallow.fifo_push[0])
               - int'(dut_shallow.fifo_pop[0]);
        level1 = int'(dut_shallow.fifo_level[1]) + int'(dut_shallow.fifo_push[1])
               - int'(dut_shallow.fifo_pop[1]);
      end else begin
        level0 = int'(dut.fifo_level[0]) + int'(dut.fifo_push[0]) - int'(dut.fifo_pop[0]);
        level1 = int'(dut.fifo_level[1]) + int'(dut.fifo_push[1]) - int'(dut.fifo_pop[1]);
      end
      if (next < items.size()) begin
        bank = ^items[next].loc;
        if (stall_left > 0) begin
          stall_left--;
        end else if ($urandom_range(0, 99) < 4) begin
          stall_left = $urandom_range(8, 80);
        end else if (adversary && (bank != (level1 > level0)) && ($urandom_range(0, 1) == 0)) begin
          // Held so the fuller bank can be read instead
        end else begin
          issue = room;
        end
      end
      extra = adversary && !issue && room;
      if (extra) begin
        bank = (level1 > level0);
      end
      if (issue) begin
        arrive_at[t+1+int'(latency)] = next;
        next++;
      end
      read_next = issue || extra;
      bank_next = bank;
      t++;
      if (t > 200 * items.size() + 1000) begin
        fail("closed loop did not finish");
        break;
      end
    end
    @(negedge clk);
    rd_valid = 1'b0;
    idle_inputs();

    waited = 0;
    while ((expected.size() != 0 || !empty) && waited < PassTimeout) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d words never written", expected.size()));
    end
    if (pass_errors == 0) begin
      passes_ok++;
    end else begin
      passes_failed++;
      $display("swr: closed-loop pass failed, op %s radix %0d field %0d bits %0d adversary %0d",
               m.op.name(), m.radix, m.field, loc_bits, adversary);
    end
  endtask

  // Chunk loads of large jobs from the schedule model's vectors: the words of
  // a chunk arrive in row order tagged loc = row, and every expected write
  // must come exactly once with the model's points
  task automatic run_chunk_file(input string path, input int extra_pct);
    int fd;
    int code;
    int chunk;
    int rows;
    int gap;
    string tok;
    logic [63:0] f[8];
    logic [63:0] loc;
    logic [63:0] point;
    word_t word;
    swr_mode_t m;
    int waited;
    logic last_bank;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "no chunk vectors %s", path);
    code = $fscanf(fd, "%s", tok);
    for (int i = 0; i < 8; i++) code = $fscanf(fd, "%h", f[i]);
    m = '{op: swr_op_e'(f[2]), radix: radix_e'(f[3]), field: 4'(f[4]), pack_odd: f[5][0]};
    rows = int'(f[6]);
    code = $fscanf(fd, "%s %h", tok, loc);
    while (code == 2 && tok == "C") begin
      chunk = int'(loc);
      pass_errors = 0;
      expected.delete();
      group_of.delete();
      group_last_in.delete();
      group_first_out.delete();
      forever begin
        code = $fscanf(fd, "%s %h", tok, loc);
        if (code != 2 || tok != "X") break;
        for (int l = 0; l < Lanes; l++) begin
          code = $fscanf(fd, "%h", point);
          word[l] = point;
        end
        if (expected.exists(int'(loc))) $fatal(1, "chunk vectors write location %0d twice", loc);
        expected[int'(loc)] = word;
        group_of[int'(loc)] = 0;
      end
      for (int j = 0; j < rows; j++) group_of[j] = 0;
      mode = m;
      last_bank = 1'b0;
      for (int j = 0; j < rows; j++) begin
        gap = (extra_pct == 0) ? 0 : (($urandom_range(0, 7) == 0) ? $urandom_range(1, 3) : 0);
        for (int g = 0; g <= gap; g++) begin
          @(negedge clk);
          rd_valid  = ($urandom_range(0, 99) < extra_pct);
          last_bank = ($urandom_range(0, 1) == 0) ? last_bank : !last_bank;
          rd_bank   = last_bank;
          idle_inputs();
        end
        in_valid = 1'b1;
        for (int l = 0; l < Lanes; l++) in_data[l] = (64'(chunk) << 32) | 64'((j << 4) | l);
        in_tag = '{loc: loc_t'(j), last: (j == rows - 1)};
      end
      waited = 0;
      while ((expected.size() != 0 || !empty) && waited < PassTimeout) begin
        @(negedge clk);
        idle_inputs();
        rd_valid  = ($urandom_range(0, 99) < extra_pct);
        last_bank = ($urandom_range(0, 1) == 0) ? last_bank : !last_bank;
        rd_bank   = last_bank;
        waited++;
      end
      @(negedge clk);
      rd_valid = 1'b0;
      repeat (4) @(negedge clk);
      if (expected.size() != 0) begin
        fail($sformatf("%0d chunk words never written", expected.size()));
      end
      if (!empty) begin
        fail("not empty after a chunk");
      end
      if (pass_errors == 0) begin
        passes_ok++;
        chunk_passes++;
      end else begin
        passes_failed++;
        $display("swr: chunk %0d of %s failed, extra reads %0d%%", chunk, path, extra_pct);
      end
    end
    $fclose(fd);
  endtask

  // Every mode, radix and field position
  initial begin
    swr_mode_t m;
    int unsigned s;
    int unsigned loc_bits;
    gaps_e gaps;
    int extra_pct;
    int depth;

    cycle = 0;
    passes_ok = 0;
    passes_failed = 0;
    words_checked = 0;
    max_latency = 0;
    max_backlog = 0;
    room_low_cycles = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    shallow = 1'b0;
    rd_valid = 1'b0;
    rd_bank = 1'b0;
    mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int rep = 0; rep < 3; rep++) begin
      for (int op = 0; op < 4; op++) begin
        for (int radix = 0; radix < 4; radix++) begin
          if ((op < 2) ? (radix != 3) : (radix == 3)) begin
            continue;
          end
          for (int field = 0; field <= 8; field++) begin
            if ((op == 0) && (field != 0)) begin
              continue;
            end
            m = '{op: swr_op_e'(op), radix: radix_e'(radix), field: 4'(field), pack_odd: 1'b0};
            s = field_width(m.op, m.radix);
            loc_bits = field + s + $urandom_range(0, 3);
            if (loc_bits > LocWidth) begin
              loc_bits = LocWidth;
            end
            if (loc_bits < 4) begin
              loc_bits = 4;
            end
            gaps = gaps_e'((rep + field) % 3);
            extra_pct = (rep == 0) ? 0 : ((rep == 1) ? 40 : 90);
            run_pass(m, loc_bits, gaps, extra_pct, -1);
            run_pass(m, loc_bits, GapsQuiet, 0, -1);
          end
        end
      end
    end

    // Aborted passes
    for (int k = 0; k < 6; k++) begin
      m = '{
          op: swr_op_e'(k % 4),
          radix: (k % 4 == 1) ? Radix16 : Radix4,
          field: 4'(k),
          pack_odd: 1'b0
      };
      run_pass(m, 8, GapsLight, 50, int'($urandom_range(20, 200)));
    end

    $display("swr: largest backlog %0d words with open-loop reads", max_backlog);

    // Closed loop with long stalls, every mode at the largest location
    // field, on the full depth and then on the shallow copy
    for (int depth_sel = 0; depth_sel < 2; depth_sel++) begin
      shallow = 1'(depth_sel);
      max_backlog = 0;
      room_low_cycles = 0;
      for (int rep = 0; rep < 2; rep++) begin
        for (int op = 0; op < 4; op++) begin
          for (int radix = 0; radix < 4; radix++) begin
            if ((op < 2) ? (radix != 3) : (radix == 3)) begin
              continue;
            end
            for (int field = 0; field <= 8; field += 4) begin
              if ((op == 0) && (field != 0)) begin
                continue;
              end
              m = '{
                  op: swr_op_e'(op),
                  radix: radix_e'(radix),
                  field: 4'(field),
                  pack_odd: 1'b0
              };
              s = field_width(m.op, m.radix);
              loc_bits = (field + s > 10) ? field + s : 10;
              if (loc_bits > LocWidth) begin
                loc_bits = LocWidth;
              end
              run_closed(m, loc_bits, rep == 1);
            end
          end
        end
      end
      depth = shallow ? int'(ShallowDepth) : int'(dut.FifoDepth);
      $display("swr: closed loop, largest backlog %0d of %0d words, room withheld %0d cycles",
               max_backlog, depth, room_low_cycles);
      if (max_backlog > depth) begin
        passes_failed++;
        $display("swr: backlog above the FIFO depth");
      end
      if (shallow && room_low_cycles == 0) begin
        passes_failed++;
        $display("swr: the adversary never used up the write-back room");
      end
    end
    shallow = 1'b0;

    // Chunk loads, back to back and then with gaps and competing reads
    begin
      string dir;
      string name;
      int    fd;
      int    code;
      chunk_passes = 0;
      if (!$value$plusargs("chunk_vectors=%s", dir)) begin
        $fatal(1, "swr: no +chunk_vectors folder");
      end
      fd = $fopen({dir, "/list.txt"}, "r");
      if (fd == 0) $fatal(1, "swr: no chunk vector list in %s", dir);
      while ($fscanf(
          fd, "%s", name
      ) == 1) begin
        run_chunk_file({dir, "/", name}, 0);
        run_chunk_file({dir, "/", name}, 40);
      end
      $fclose(fd);
      $display("swr: %0d chunks of large-job passes", chunk_passes);
      if (chunk_passes == 0) begin
        passes_failed++;
      end
    end

    $display("swr: %0d words checked, first write %0d cycles after a group's last word",
             words_checked, max_latency);
    $display("swr: %0d passed, %0d failed", passes_ok, passes_failed);
    if (passes_failed != 0) begin
      $fatal(1, "swr: failures");
    end
    $finish;
  end

endmodule
