// Testbench of mk_agu: both address generators against the schedule model's vectors

`include "mk_assert.svh"

module tb_mk_agu;
  import mk_pkg::*;

  localparam int unsigned Agus = 2;
  localparam int unsigned MaxWords = 4096;
  localparam int unsigned TwLatency = 37;
  localparam int unsigned TwDepth = 64;
  localparam int unsigned ReadToSwr = SpmStageReadLatency + BuStages + MulModStages;
  localparam int unsigned LoadToSwr = BuStages + MulModStages;
  localparam int unsigned ReadToPop = SpmStageReadLatency + BuStages;
  localparam logic [63:0] Prime = 64'hFFFF_FFFF_0000_0001;
  // psi' of the requests, a fourth root of the psi of 2^16 points
  localparam logic [63:0] Psi = 64'hFBD4_1C6B_8CAA_3302;
  localparam int unsigned Timeout = 200000;

  // Field arithmetic
  function automatic logic [63:0] mul_mod(input logic [63:0] a, input logic [63:0] b);
    logic [127:0] product;
    product = 128'(a) * 128'(b);
    return 64'(product % 128'(Prime));
  endfunction

  function automatic logic [63:0] add_mod(input logic [63:0] a, input logic [63:0] b);
    logic [64:0] sum;
    sum = 65'(a) + 65'(b);
    if (sum >= 65'(Prime)) sum -= 65'(Prime);
    return 64'(sum);
  endfunction

  function automatic logic [63:0] pow_mod(input logic [63:0] base, input logic [63:0] exponent);
    logic [63:0] result;
    logic [63:0] square;
    result = 64'd1;
    square = base;
    for (int i = 0; i < 64 && (exponent >> i) != 0; i++) begin
      if (exponent[i]) result = mul_mod(result, square);
      square = mul_mod(square, square);
    end
    return result;
  endfunction

  // Root of order 2^k (k <= 19) as a power of psi'
  function automatic logic [63:0] psi_pow(input int unsigned exponent);
    return pow_mod(Psi, 64'(exponent % (1 << PsiExpWidth)));
  endfunction

  // psi'^(2048 i), the 256th roots, and the powers of two
  logic [63:0] root256[256];
  logic [63:0] pow2[192];

  initial begin
    for (int i = 0; i < 256; i++) root256[i] = psi_pow(i << (PsiExpWidth - 8));
    for (int i = 0; i < 192; i++) pow2[i] = pow_mod(64'd2, 64'(i));
  end

  function automatic word_t butterfly(input word_t in, input bu_mode_t mode);
    word_t              out;
    int unsigned        radix;
    int unsigned        step;
    logic        [63:0] acc;
    radix = 2 << int'(mode.radix);
    // omega_r = psi^(2^17 / r), the inverse uses its negated exponent
    step  = (1 << 17) / radix;
    if (mode.op == BuBypass) return in;
    for (int g = 0; g < 16 / radix; g++) begin
      for (int k = 0; k < radix; k++) begin
        acc = 64'd0;
        for (int t = 0; t < radix; t++) begin
          int unsigned e;
          e = (step * ((t * k) % radix)) % (1 << 17);
          if (mode.op == BuInverse) e = ((1 << 17) - e) % (1 << 17);
          acc = add_mod(acc, mul_mod(in[g*radix+t], root256[e/512]));
        end
        out[g*radix+k] = acc;
      end
    end
    return out;
  endfunction

  function automatic word_t factors(input tw_req_t req);
    word_t              out;
    int unsigned        radix;
    int unsigned        q;
    logic        [63:0] base;
    base = psi_pow(int'(req.exp));
    radix = 2 << int'(req.radix);
    q = 16 / radix;
    for (int l = 0; l < 16; l++) begin
      unique case (req.op)
        TwPower: out[l] = (l == 0) ? 64'd1 : mul_mod(out[l-1], base);
        TwRho: begin
          int g, t, e;
          g = l / radix;
          t = l % radix;
          e = (256 * 16 - (int'(q) * (int'(req.k) * int'(q) + g) * t) % 256) % 256;
          out[l] = mul_mod(base, root256[e]);
        end
        default: out[l] = mul_mod(base, pow2[(int'(req.shift)+int'(req.step)*l)%192]);
      endcase
    end
    return out;
  endfunction

  function automatic word_t lane_mul(input word_t a, input word_t b);
    word_t out;
    for (int l = 0; l < 16; l++) out[l] = mul_mod(a[l], b[l]);
    return out;
  endfunction

  function automatic loc_t loc_of(input spm_loc_t where);
    return loc_t'({where.addr, where.bank ^ (^where.addr)});
  endfunction

  // DUT
  logic clk;
  logic rst_n;

  logic [Agus-1:0] cmd_valid, cmd_ready, done, abort;
  pass_cmd_t [Agus-1:0] cmd;
  logic [Agus-1:0] rd_valid;
  spm_loc_t [Agus-1:0] rd_loc;
  bu_mode_t [Agus-1:0] bu_mode;
  mm_sel_e [Agus-1:0] mm_sel;
  swr_mode_t [Agus-1:0] swr_mode;
  logic [Agus-1:0] swr_valid, wr_done;
  logic wb_room;
  word_tag_t [Agus-1:0] swr_tag;
  logic [Agus-1:0] tw_req_valid, tw_claim, tw_pop;
  tw_req_t [Agus-1:0] tw_req;
  logic tw_req_ready, tw_avail;
  logic [Agus-1:0][1:0] ld_valid, ld_wr_valid;
  logic [Agus-1:0] ld_ready;
  loc_t [Agus-1:0][1:0] ld_index;
  word_t [Agus-1:0][1:0] ld_data, ld_wr_data;
  spm_addr_t [Agus-1:0][1:0] ld_wr_addr;
  logic [Agus-1:0] tl_valid, tw_ld_req_valid, tw_ld_req_ready, tw_ld_avail, tw_ld_claim, tw_ld_pop;
  word_t   [Agus-1:0] tl_data;
  tw_req_t [Agus-1:0] tw_ld_req;
  logic [Agus-1:0] st_ready, st_valid;
  spm_loc_t [Agus-1:0] st_loc;

  // Both builds' generator pairs, one_dp selects the one that runs
  typedef struct packed {
    logic            cmd_ready;
    logic            done;
    logic            rd_valid;
    spm_loc_t        rd_loc;
    bu_mode_t        bu_mode;
    mm_sel_e         mm_sel;
    swr_mode_t       swr_mode;
    logic            swr_valid;
    word_tag_t       swr_tag;
    logic            tw_req_valid;
    tw_req_t         tw_req;
    logic            tw_claim;
    logic            tw_pop;
    logic            ld_ready;
    logic [1:0]      ld_wr_valid;
    spm_addr_t [1:0] ld_wr_addr;
    word_t [1:0]     ld_wr_data;
    logic            tl_valid;
    word_t           tl_data;
    logic            tw_ld_req_valid;
    tw_req_t         tw_ld_req;
    logic            tw_ld_claim;
    logic            tw_ld_pop;
    logic            st_valid;
    spm_loc_t        st_loc;
  } agu_out_t;

  logic one_dp;
  agu_out_t [1:0][Agus-1:0] build_out;

  for (genvar b = 0; b < 2; b++) begin : g_build
    for (genvar d = 0; d < Agus; d++) begin : g_agu
      logic on;
      assign on = (one_dp == 1'(b));

      mk_agu #(
          .MaxLogN     (16),
          .Index       (d),
          .NumDatapaths(2 - b),
          .MinLogN     (4)
      ) u_agu (
          .clk_i            (clk),
          .rst_ni           (rst_n),
          .cmd_valid_i      (cmd_valid[d] && on),
          .cmd_ready_o      (build_out[b][d].cmd_ready),
          .cmd_i            (cmd[d]),
          .done_o           (build_out[b][d].done),
          .abort_i          (abort[d] && on),
          .rd_valid_o       (build_out[b][d].rd_valid),
          .rd_loc_o         (build_out[b][d].rd_loc),
          .bu_mode_o        (build_out[b][d].bu_mode),
          .mm_sel_o         (build_out[b][d].mm_sel),
          .swr_mode_o       (build_out[b][d].swr_mode),
          .swr_valid_o      (build_out[b][d].swr_valid),
          .swr_tag_o        (build_out[b][d].swr_tag),
          .wr_done_i        (wr_done[d] && on),
          .wb_room_i        (wb_room),
          .tw_req_valid_o   (build_out[b][d].tw_req_valid),
          .tw_req_ready_i   (tw_req_ready && on),
          .tw_req_o         (build_out[b][d].tw_req),
          .tw_avail_i       (tw_avail && on),
          .tw_claim_o       (build_out[b][d].tw_claim),
          .tw_pop_o         (build_out[b][d].tw_pop),
          .ld_valid_i       (on ? ld_valid[d] : 2'b00),
          .ld_ready_o       (build_out[b][d].ld_ready),
          .ld_index_i       (ld_index[d]),
          .ld_data_i        (ld_data[d]),
          .ld_wr_valid_o    (build_out[b][d].ld_wr_valid),
          .ld_wr_addr_o     (build_out[b][d].ld_wr_addr),
          .ld_wr_data_o     (build_out[b][d].ld_wr_data),
          .tl_valid_o       (build_out[b][d].tl_valid),
          .tl_data_o        (build_out[b][d].tl_data),
          .tw_ld_req_valid_o(build_out[b][d].tw_ld_req_valid),
          .tw_ld_req_ready_i(tw_ld_req_ready[d] && on),
          .tw_ld_req_o      (build_out[b][d].tw_ld_req),
          .tw_ld_avail_i    (tw_ld_avail[d] && on),
          .tw_ld_claim_o    (build_out[b][d].tw_ld_claim),
          .tw_ld_pop_o      (build_out[b][d].tw_ld_pop),
          .st_ready_i       (st_ready[d] && on),
          .st_valid_o       (build_out[b][d].st_valid),
          .st_loc_o         (build_out[b][d].st_loc)
      );
    end
  end

  for (genvar d = 0; d < Agus; d++) begin : g_out
    agu_out_t out;
    assign out                = build_out[one_dp][d];
    assign cmd_ready[d]       = out.cmd_ready;
    assign done[d]            = out.done;
    assign rd_valid[d]        = out.rd_valid;
    assign rd_loc[d]          = out.rd_loc;
    assign bu_mode[d]         = out.bu_mode;
    assign mm_sel[d]          = out.mm_sel;
    assign swr_mode[d]        = out.swr_mode;
    assign swr_valid[d]       = out.swr_valid;
    assign swr_tag[d]         = out.swr_tag;
    assign tw_req_valid[d]    = out.tw_req_valid;
    assign tw_req[d]          = out.tw_req;
    assign tw_claim[d]        = out.tw_claim;
    assign tw_pop[d]          = out.tw_pop;
    assign ld_ready[d]        = out.ld_ready;
    assign ld_wr_valid[d]     = out.ld_wr_valid;
    assign ld_wr_addr[d]      = out.ld_wr_addr;
    assign ld_wr_data[d]      = out.ld_wr_data;
    assign tl_valid[d]        = out.tl_valid;
    assign tl_data[d]         = out.tl_data;
    assign tw_ld_req_valid[d] = out.tw_ld_req_valid;
    assign tw_ld_req[d]       = out.tw_ld_req;
    assign tw_ld_claim[d]     = out.tw_ld_claim;
    assign tw_ld_pop[d]       = out.tw_ld_pop;
    assign st_valid[d]        = out.st_valid;
    assign st_loc[d]          = out.st_loc;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Expected sequences of the current job
  typedef struct {
    logic      factor;
    bu_mode_t  bu_mode;
    mm_sel_e   mm_sel;
    swr_mode_t swr_mode;
  } pass_hdr_t;

  localparam int PassLoad = -1;
  localparam int PassStore = 99;

  int        job_m;
  string     job_kind;
  int        job_words;
  int        job_stages;
  logic      job_data;
  pass_hdr_t hdr        [ $];
  loc_t      exp_loc    [16] [$];
  tw_req_t   exp_req    [16] [$];
  tw_req_t   exp_twist  [ $];
  loc_t      exp_store  [ $];
  logic [63:0] in_a[$], in_b[$], expect_c[$];

  int passed;
  int failed;
  int cycle;

  function automatic void check(input logic cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // Cycle watchdog: every wait of the stimulus is bounded, and one that runs out ends the test
  task automatic watchdog(input int start, input string what);
    if (cycle - start >= Timeout) begin
      $error("agu: watchdog, %s not within %0d cycles (m=%0d %s)", what, Timeout, job_m, job_kind);
      $display("agu: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  endtask

  task automatic read_job(input string dir, input int m, input string kind);
    int    fd;
    int    code;
    int    pass;
    string tok;
    logic [63:0] value;
    logic [63:0] second;
    hdr.delete();
    for (int p = 0; p < 16; p++) begin
      exp_loc[p].delete();
      exp_req[p].delete();
    end
    exp_twist.delete();
    exp_store.delete();
    fd = $fopen($sformatf("%s/seq_%0d_%s.txt", dir, m, kind), "r");
    if (fd == 0) $fatal(1, "no vector file for m=%0d %s", m, kind);
    pass = -1;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tok);
      if (code != 1) break;
      if (tok == "L" || tok == "S") begin
        code = $fscanf(fd, "%h", value);
      end else if (tok == "T") begin
        code = $fscanf(fd, "%h", value);
        exp_twist.push_back(tw_req_t'(value));
      end else if (tok == "P") begin
        pass_hdr_t h;
        logic [63:0] f[7];
        for (int i = 0; i < 7; i++) code = $fscanf(fd, "%h", f[i]);
        h.factor = f[0][0];
        h.bu_mode = '{op: bu_op_e'(f[1]), radix: radix_e'(f[2])};
        h.mm_sel = mm_sel_e'(f[3]);
        h.swr_mode = '{
            op: swr_op_e'(f[4]),
            radix: radix_e'(f[5]),
            field: 4'(f[6]),
            pack_odd: 1'b0
        };
        hdr.push_back(h);
        pass++;
      end else if (tok == "R") begin
        code = $fscanf(fd, "%h %h", value, second);
        exp_loc[pass].push_back(loc_t'(value));
        if (hdr[pass].factor) exp_req[pass].push_back(tw_req_t'(second));
      end else if (tok == "W") begin
        code = $fscanf(fd, "%h", value);
        exp_store.push_back(loc_t'(value));
      end
    end
    $fclose(fd);
    in_a.delete();
    in_b.delete();
    expect_c.delete();
    if (job_data) begin
      fd = $fopen($sformatf("%s/data_%0d_%s.txt", dir, m, kind), "r");
      if (fd == 0) $fatal(1, "no data file for m=%0d %s", m, kind);
      for (int i = 0; i < 3 * (1 << m); i++) begin
        code = $fscanf(fd, "%h", value);
        if (i < (1 << m)) in_a.push_back(value);
        else if (i < 2 * (1 << m)) in_b.push_back(value);
        else expect_c.push_back(value);
      end
      $fclose(fd);
    end
  endtask

  // Model state
  typedef struct {
    loc_t  loc;
    word_t data;
    int    cycle;
    logic  load;
  } flight_t;

  typedef struct {
    loc_t  loc;
    word_t data;
  } entry_t;

  typedef struct {
    tw_req_t req;
    int      ready_at;
  } twe_t;

  word_t   mem         [Agus] [MaxWords];
  int      rd_count    [Agus] [MaxWords];
  int      wr_count    [Agus] [MaxWords];
  flight_t inflight    [Agus] [       $];
  word_t   factor_q    [Agus] [       $];
  word_t   ld_factor_q [Agus] [       $];
  int      pop_due     [   $];
  int      ld_pop_due  [Agus] [       $];
  entry_t  group       [Agus] [       $];
  entry_t  reorder     [Agus] [       $];
  int      wr_pick     [Agus];
  // The switcher's write leaves a register, so wr_done_i follows the pick by a cycle
  logic    wr_late     [Agus];
  twe_t    tw_q        [   $];
  int      tw_claimed;
  twe_t    twl_q       [Agus] [       $];
  int      twl_claimed [Agus];
  int      pass_q      [Agus] [       $];
  int      req_pass;
  int      req_idx;
  int      twist_idx   [Agus];
  int      tl_next     [Agus];
  int      rd_idx      [Agus];
  int      st_idx;
  int      done_count  [Agus];
  int      ld_next     [Agus];
  logic    ld_pending  [Agus];
  // Withdrawal of an offered word, as the DMA does when a load stops on an error
  logic    ld_armed    [Agus];
  logic    ld_drop     [Agus];
  logic    ld_gone     [Agus];
  logic    lockstep;
  int      tw_leader;
  int      max_reorder;
  logic    aborting;
  int      abort_cycle;
  int      tw_hold;
  logic    req_stall;
  int      room_hold;
  int      room_low;

  function automatic int available(ref twe_t q[$], input int claimed, input int now);
    int ready;
    ready = 0;
    foreach (q[i]) begin
      if (q[i].ready_at > now) break;
      ready++;
    end
    return ready - claimed;
  endfunction

  function automatic int group_size(input swr_mode_t mode);
    unique case (mode.op)
      SwrBypass: return 1;
      SwrTranspose: return 16;
      default: return 2 << int'(mode.radix);
    endcase
  endfunction

  // Switcher rules, written from the mode definitions
  task automatic switch_group(input int d, input swr_mode_t mode);
    int   size;
    int   width;
    int   radix;
    loc_t fmask;
    loc_t base;
    int   by_value[16];
    size = group_size(mode);
    if (mode.op == SwrBypass) begin
      reorder[d].push_back(group[d][0]);
      group[d].delete();
      return;
    end
    width = $clog2(size);
    radix = size;
    fmask = loc_t'(size - 1) << mode.field;
    base  = group[d][0].loc & ~fmask;
    for (int y = 0; y < 16; y++) by_value[y] = -1;
    foreach (group[d][i]) begin
      int value;
      check((group[d][i].loc & ~fmask) == base, "group locs differ outside the field");
      value = int'((group[d][i].loc & fmask) >> mode.field);
      check(by_value[value] == -1, "field value twice in a group");
      by_value[value] = i;
    end
    for (int q = 0; q < size; q++) begin
      entry_t e;
      e.loc = base | (loc_t'(q) << mode.field);
      for (int l = 0; l < 16; l++) e.data[l] = 64'd0;
      if (job_data) begin
        if (mode.op == SwrTranspose) begin
          for (int y = 0; y < 16; y++) e.data[y] = group[d][by_value[y]].data[q];
        end else if (mode.op == SwrExchangeForward) begin
          for (int g = 0; g < 16 / radix; g++)
          for (int t = 0; t < radix; t++)
          e.data[g*radix+t] = group[d][by_value[t]].data[q*(16/radix)+g];
        end else begin
          for (int g = 0; g < 16 / radix; g++)
          for (int t = 0; t < radix; t++)
          e.data[t*(16/radix)+g] = group[d][by_value[t]].data[g*radix+q];
        end
      end
      reorder[d].push_back(e);
    end
    group[d].delete();
  endtask

  // Inputs change at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      int ready;
      ready = available(tw_q, tw_claimed, cycle);

      // Long random twiddle stalls and write-back holds, shared by both generators
      if (tw_hold > 0) tw_hold--;
      else if ($urandom % 128 == 0) tw_hold = $urandom_range(1, 80);
      if (room_hold > 0) room_hold--;
      else if ($urandom % 128 == 0) room_hold = $urandom_range(1, 60);
      // As in the generator, the claim allowed by the last avail may still be on its way
      tw_avail = (ready - int'(tw_avail) > 0) && (tw_hold == 0);
      wb_room  = (room_hold == 0) && (reorder[0].size() <= 29) && (reorder[1].size() <= 29);
      if (!wb_room) room_low++;
      tw_req_ready = (tw_q.size() < TwDepth) && ($urandom % 8 != 0) && !req_stall;
      for (int d = 0; d < Agus; d++) begin
        int read_bank;
        tw_ld_avail[d] = available(twl_q[d], twl_claimed[d], cycle) - int'(tw_ld_avail[d]) > 0;
        tw_ld_req_ready[d] = (twl_q[d].size() < TwDepth) && ($urandom % 8 != 0);
        st_ready[d] = ($urandom % 4 != 0);

        // Write-back: oldest word whose bank is not being read
        wr_done[d] = wr_late[d];
        read_bank = rd_valid[d] ? int'(rd_loc[d].bank) : 2;
        wr_pick[d] = -1;
        foreach (reorder[d][i]) begin
          if (int'(^reorder[d][i].loc) != read_bank) begin
            wr_pick[d] = i;
            break;
          end
        end
        wr_late[d] = (wr_pick[d] >= 0);

        // Unpacker: words in location order, in pairs or alone
        if (ld_drop[d]) begin
          ld_valid[d] = 2'b00;
          ld_pending[d] = 1'b0;
          ld_drop[d] = 1'b0;
          ld_gone[d] = 1'b1;
        end
        if (!ld_pending[d] && !ld_gone[d]) begin
          ld_valid[d] = 2'b00;
          if (pass_q[d].size() != 0 && pass_q[d][0] == PassLoad && ld_next[d] < job_words
              && ($urandom % 5 != 0)) begin
            int count;
            count = (ld_next[d] % 2 == 0 && ld_next[d] + 1 < job_words && ($urandom % 3 != 0))
                ? 2 : 1;
            for (int i = 0; i < count; i++) begin
              loc_t  j;
              word_t w;
              int    slot;
              j = loc_t'(ld_next[d] + i);
              for (int l = 0; l < 16; l++) begin
                int n;
                n = l * job_words + int'(j);
                w[l] = !job_data ? 64'(n) : (d == 0 ? in_a[n] : in_b[n]);
              end
              slot = int'(^j);
              ld_valid[d][slot] = 1'b1;
              ld_index[d][slot] = j;
              ld_data[d][slot] = w;
            end
            ld_pending[d] = 1'b1;
          end
        end
      end
    end
  end

  // Outputs are sampled at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Stage twiddles
      if (tw_req_valid[tw_leader] && tw_req_ready) begin
        check(req_idx < exp_req[req_pass].size(), "twiddle request beyond the pass");
        if (req_idx < exp_req[req_pass].size()) begin
          check(tw_req[tw_leader] == exp_req[req_pass][req_idx], $sformatf(
                "m=%0d %s pass %0d request %0d: %h expected %h",
                job_m,
                job_kind,
                req_pass,
                req_idx,
                tw_req[tw_leader],
                exp_req[req_pass][req_idx]
                ));
        end
        tw_q.push_back('{req: tw_req[tw_leader], ready_at: cycle + TwLatency});
        req_idx++;
      end
      check(!tw_req_valid[1-tw_leader] && !tw_claim[1-tw_leader] && !tw_pop[1-tw_leader],
            "twiddles from the generator that does not lead");
      if (tw_claim[tw_leader]) tw_claimed++;
      if (tw_pop[tw_leader]) begin
        word_t f;
        check(tw_claimed > 0 && tw_q.size() > 0, "pop without a claimed factor");
        check(pop_due.size() > 0 && pop_due[0] == cycle, "pop not aligned with the butterfly");
        if (pop_due.size() > 0) void'(pop_due.pop_front());
        f = job_data ? factors(tw_q[0].req) : '0;
        void'(tw_q.pop_front());
        tw_claimed--;
        factor_q[tw_leader].push_back(f);
        if (lockstep) factor_q[1].push_back(f);
      end

      for (int d = 0; d < Agus; d++) begin
        // Load-twist channel
        if (tw_ld_req_valid[d] && tw_ld_req_ready[d]) begin
          check(twist_idx[d] < exp_twist.size() && tw_ld_req[d] == exp_twist[twist_idx[d]],
                $sformatf("twist request %0d", twist_idx[d]));
          twl_q[d].push_back('{req: tw_ld_req[d], ready_at: cycle + TwLatency});
          twist_idx[d]++;
        end
        if (tw_ld_claim[d]) twl_claimed[d]++;
        if (tw_ld_pop[d]) begin
          check(twl_claimed[d] > 0, "load pop without a claim");
          check(ld_pop_due[d].size() > 0 && ld_pop_due[d][0] == cycle, "load pop misaligned");
          if (ld_pop_due[d].size() > 0) void'(ld_pop_due[d].pop_front());
          ld_factor_q[d].push_back(job_data ? factors(twl_q[d][0].req) : '0);
          void'(twl_q[d].pop_front());
          twl_claimed[d]--;
        end

        // Stage reads
        if (rd_valid[d]) begin
          loc_t loc;
          int   pass;
          loc  = loc_of(rd_loc[d]);
          pass = pass_q[d].size() ? pass_q[d][0] : -2;
          check(pass >= 0 && pass < 16, "read outside a stage pass");
          if (pass >= 0 && pass < 16) begin
            check(rd_idx[d] < exp_loc[pass].size() && loc == exp_loc[pass][rd_idx[d]], $sformatf(
                  "m=%0d %s agu %0d pass %0d read %0d: loc %h",
                  job_m,
                  job_kind,
                  d,
                  pass,
                  rd_idx[d],
                  loc
                  ));
            check(
                bu_mode[d] == hdr[pass].bu_mode && mm_sel[d] == hdr[pass].mm_sel
                  && swr_mode[d] == hdr[pass].swr_mode,
                "datapath controls");
            if (d == tw_leader && hdr[pass].factor) pop_due.push_back(cycle + ReadToPop);
          end
          check(!aborting || cycle <= abort_cycle + 1, "read after an abort");
          rd_idx[d]++;
          rd_count[d][loc]++;
          check(ld_wr_valid[d] == 2'b00, "read during a load write");
          inflight[d].push_back('{loc: loc, data: mem[d][loc], cycle: cycle, load: 1'b0});
        end

        // Twisted load words
        if (tl_valid[d]) begin
          check(!rd_valid[d], "twisted load during a stage read");
          inflight[d].push_back('{loc: loc_t'(tl_next[d]), data: tl_data[d], cycle: cycle,
                                load: 1'b1});
          ld_pop_due[d].push_back(cycle + BuStages);
          tl_next[d]++;
        end

        // Plain load writes
        for (int b = 0; b < 2; b++) begin
          if (ld_wr_valid[d][b]) begin
            loc_t loc;
            loc = loc_of('{bank: 1'(b), addr: ld_wr_addr[d][b]});
            check(int'(loc) < job_words, "load location in range");
            mem[d][loc] = ld_wr_data[d][b];
            wr_count[d][loc]++;
            for (int l = 0; l < 16; l++) begin
              logic [63:0] want;
              int          n;
              n = l * job_words + int'(loc);
              want = 64'(n);
              if (job_data) want = (d == 0) ? in_a[n] : in_b[n];
              check(ld_wr_data[d][b][l] == want, "load placement");
            end
          end
        end
        if (ld_pending[d] && ld_ready[d]) begin
          ld_next[d] += int'(ld_valid[d][0]) + int'(ld_valid[d][1]);
          ld_pending[d] = 1'b0;
        end else if (ld_pending[d] && ld_armed[d] && ld_next[d] >= 2) begin
          ld_drop[d]  = 1'b1;
          ld_armed[d] = 1'b0;
        end

        // Words at the multiplier outputs
        if (swr_valid[d]) begin
          flight_t f;
          entry_t  e;
          check(inflight[d].size() > 0, "tag without a word");
          f = inflight[d].pop_front();
          check(swr_tag[d].loc == f.loc, $sformatf("tag loc %h expected %h", swr_tag[d].loc, f.loc
                ));
          check(cycle == f.cycle + (f.load ? LoadToSwr : ReadToSwr), "tag latency");
          e.loc  = f.loc;
          e.data = '0;
          if (f.load) begin
            word_t fac;
            fac = ld_factor_q[d].size() ? ld_factor_q[d].pop_front() : '0;
            if (job_data) e.data = lane_mul(f.data, fac);
          end else begin
            if (job_data) e.data = butterfly(f.data, bu_mode[d]);
            unique case (mm_sel[d])
              MmFactor: begin
                word_t fac;
                check(factor_q[d].size() > 0, "factor for the word");
                fac = factor_q[d].size() ? factor_q[d].pop_front() : '0;
                if (job_data) e.data = lane_mul(e.data, fac);
              end
              MmPartner: begin
                flight_t partner;
                check(d == 0 && inflight[1].size() > 0, "partner word");
                partner = inflight[1].pop_front();
                check(partner.loc == f.loc && partner.cycle == f.cycle, "partner in lockstep");
                if (job_data) e.data = lane_mul(e.data, butterfly(partner.data, bu_mode[1]));
              end
              // One datapath: B's word through the butterfly, A's word on the side path
              MmDelayed: begin
                flight_t partner;
                check(d == 0 && inflight[1].size() > 0, "operand B word");
                partner = inflight[1].pop_front();
                check(partner.loc == f.loc && partner.cycle == f.cycle, "operand B in lockstep");
                if (job_data) e.data = lane_mul(butterfly(partner.data, bu_mode[0]), f.data);
              end
              default: begin
              end
            endcase
          end
          group[d].push_back(e);
          if (group[d].size() == group_size(swr_mode[d])) switch_group(d, swr_mode[d]);
        end

        // Write-back chosen at the falling edge
        if (wr_pick[d] >= 0) begin
          entry_t e;
          e = reorder[d][wr_pick[d]];
          reorder[d].delete(wr_pick[d]);
          check(!(rd_valid[d] && rd_loc[d].bank == ^e.loc), "bank read and written in one cycle");
          mem[d][e.loc] = e.data;
          wr_count[d][e.loc]++;
          wr_pick[d] = -1;
        end
        if (reorder[d].size() > max_reorder) max_reorder = reorder[d].size();

        // Store reads
        if (st_valid[d]) begin
          loc_t loc;
          loc = loc_of(st_loc[d]);
          check(d == 0 && pass_q[d].size() && pass_q[d][0] == PassStore,
                "store read outside a store");
          check(st_idx < exp_store.size() && loc == exp_store[st_idx], $sformatf(
                "m=%0d %s store %0d loc %h", job_m, job_kind, st_idx, loc));
          if (job_data) begin
            for (int l = 0; l < 16; l++) begin
              check(mem[d][loc][l] == expect_c[16*st_idx+l], $sformatf(
                    "m=%0d %s point %0d: %h expected %h",
                    job_m,
                    job_kind,
                    16 * st_idx + l,
                    mem[d][loc][l],
                    expect_c[16*st_idx+l]
                    ));
            end
          end
          st_idx++;
        end

        // Pass completion
        if (done[d]) begin
          int pass;
          pass = pass_q[d].size() ? pass_q[d].pop_front() : -2;
          done_count[d]++;
          if (aborting) begin
            check(cycle - abort_cycle < 200, "aborted pass drains");
          end else if (pass == PassLoad) begin
            for (int w = 0; w < job_words; w++) begin
              check(wr_count[d][w] == 1, $sformatf(
                    "m=%0d %s load loc %0d written %0d times", job_m, job_kind, w, wr_count[d][w]));
            end
          end else if (pass >= 0 && pass < 16) begin
            logic writes;
            writes = !(d == 1 && hdr[pass].mm_sel inside {MmPartner, MmDelayed});
            check(rd_idx[d] == job_words, "reads per pass");
            for (int w = 0; w < job_words; w++) begin
              check(rd_count[d][w] == 1 && wr_count[d][w] == int'(writes), $sformatf(
                    "m=%0d %s agu %0d pass %0d loc %0d read %0d written %0d",
                    job_m,
                    job_kind,
                    d,
                    pass,
                    w,
                    rd_count[d][w],
                    wr_count[d][w]
                    ));
            end
            check(reorder[d].size() == 0 && group[d].size() == 0, "switcher empty at pass end");
            if (d == tw_leader && hdr[pass].factor) begin
              check(factor_q[d].size() == 0, "factors all used");
            end
          end else if (pass == PassStore) begin
            check(st_idx == job_words, "store reads");
          end
          for (int w = 0; w < MaxWords; w++) begin
            rd_count[d][w] = 0;
            wr_count[d][w] = 0;
          end
          rd_idx[d] = 0;
        end
      end
    end
  end

  // Pass commands, each sent as soon as the generator takes it
  task automatic send(input logic [Agus-1:0] agus, input pass_cmd_t c, input int pass);
    int start;
    start = cycle;
    @(negedge clk);
    for (int d = 0; d < Agus; d++) begin
      if (agus[d]) begin
        cmd[d] = c;
        cmd_valid[d] = 1'b1;
      end
    end
    forever begin
      #1;
      if ((agus & cmd_ready) == agus) break;
      check((agus & cmd_ready) == '0, "lockstep command acceptance");
      watchdog(start, "command acceptance");
      @(negedge clk);
    end
    @(posedge clk);
    for (int d = 0; d < Agus; d++) begin
      if (agus[d]) pass_q[d].push_back(pass);
    end
    if (c.op == AguStage && agus[tw_leader]) begin
      req_pass = pass;
      req_idx  = 0;
    end
    @(negedge clk);
    cmd_valid = '0;
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    while (pass_q[0].size() != 0 || pass_q[1].size() != 0) begin
      watchdog(start, "end of the passes");
      @(posedge clk);
    end
  endtask

  task automatic run_job(input string dir, input int m, input string kind, input logic data);
    pass_cmd_t            c;
    logic                 mul;
    logic      [Agus-1:0] both;
    job_m = m;
    job_kind = kind;
    job_words = 1 << (m - 4);
    job_stages = (m + 3) / 4;
    job_data = data;
    read_job(dir, m, kind);
    mul  = (kind == "mul" || kind == "mulneg");
    both = mul ? 2'b11 : 2'b01;
    for (int d = 0; d < Agus; d++) begin
      twist_idx[d] = 0;
      tl_next[d]   = 0;
      ld_next[d]   = 0;
    end
    st_idx = 0;

    c = '0;
    c.log_n = log_n_t'(m);
    c.negacyclic = (kind == "mulneg");
    c.xform = mul ? XformMulForward : (kind == "nttf" ? XformNttForward : XformNttInverse);
    c.op = AguLoad;
    c.twist = (kind == "mulneg");
    send(both, c, PassLoad);
    wait_idle();
    c.twist = 1'b0;
    for (int p = 0; p < hdr.size(); p++) begin
      c.op = AguStage;
      if (mul && p >= job_stages) begin
        c.xform = XformMulInverse;
        c.stage = 3'(p - job_stages);
        send(2'b01, c, p);
        lockstep = 1'b0;
      end else begin
        c.stage  = 3'(p);
        lockstep = mul;
        send(both, c, p);
      end
    end
    c.op = AguStore;
    c.stage = '0;
    send(2'b01, c, PassStore);
    wait_idle();
    lockstep = 1'b0;
  endtask


  // One-datapath build: A's stages on generator 0 (its last one multiplies by
  // one), B's stages on generator 1, which then leads the twiddle requests,
  // the fused stage on both, and the inverse and store on generator 0
  task automatic run_solo_job(input string dir, input int m, input string kind, input logic data);
    pass_cmd_t c;
    logic      neg;
    int        p;
    job_m = m;
    job_kind = kind;
    job_words = 1 << (m - 4);
    job_stages = (m + 3) / 4;
    job_data = data;
    read_job(dir, m, kind);
    neg = (kind == "mulnegsolo");
    for (int d = 0; d < Agus; d++) begin
      twist_idx[d] = 0;
      tl_next[d]   = 0;
      ld_next[d]   = 0;
    end
    st_idx = 0;
    tw_leader = 0;

    c = '0;
    c.log_n = log_n_t'(m);
    c.negacyclic = neg;
    c.solo = 1'b1;
    c.xform = XformMulForward;
    c.op = AguLoad;
    c.twist = neg;
    send(2'b01, c, PassLoad);
    wait_idle();
    send(2'b10, c, PassLoad);
    wait_idle();
    c.twist = 1'b0;
    c.op = AguStage;
    p = 0;
    for (int v = 0; v < job_stages; v++) begin
      c.stage = 3'(v);
      send(2'b01, c, p);
      p++;
    end
    wait_idle();
    tw_leader   = 1;
    c.operand_b = 1'b1;
    for (int v = 0; v + 1 < job_stages; v++) begin
      c.stage = 3'(v);
      send(2'b10, c, p);
      p++;
    end
    wait_idle();
    tw_leader = 0;
    c.stage   = 3'(job_stages - 1);
    send(2'b11, c, p);
    p++;
    wait_idle();
    c.operand_b = 1'b0;
    c.xform = XformMulInverse;
    for (int v = 0; p < hdr.size(); v++) begin
      c.stage = 3'(v);
      send(2'b01, c, p);
      p++;
    end
    c.op = AguStore;
    c.stage = '0;
    send(2'b01, c, PassStore);
    wait_idle();
  endtask

  // Abort in the middle of a load or of a stage pass, then flush the models.
  // With hold_request, a twiddle request waits for the generator at the abort.
  task automatic abort_test(input string dir, input logic in_stage, input logic hold_request);
    pass_cmd_t c;
    int start;
    job_m = 12;
    job_kind = "nttf";
    job_words = 1 << 8;
    job_stages = 3;
    job_data = 1'b0;
    read_job(dir, 12, "nttf");
    for (int d = 0; d < Agus; d++) ld_next[d] = 0;
    c = '0;
    c.log_n = log_n_t'(12);
    c.xform = XformNttForward;
    c.op = AguLoad;
    send(2'b01, c, PassLoad);
    if (in_stage) begin
      wait_idle();
      c.op = AguStage;
      send(2'b01, c, 0);
      c.stage = 3'd1;
      send(2'b01, c, 1);
      start = cycle;
      while (rd_idx[0] < 77) begin
        watchdog(start, "stage reads before the abort");
        @(posedge clk);
      end
      if (hold_request) begin
        req_stall = 1'b1;
        repeat (2) @(posedge clk);
        while (!tw_req_valid[0]) begin
          watchdog(start, "twiddle request waiting at the abort");
          @(posedge clk);
        end
      end
    end else begin
      start = cycle;
      while (ld_next[0] < 40) begin
        watchdog(start, "load words before the abort");
        @(posedge clk);
      end
    end
    @(negedge clk);
    abort[0] = 1'b1;
    aborting = 1'b1;
    abort_cycle = cycle + 1;
    @(negedge clk);
    abort[0]  = 1'b0;
    req_stall = 1'b0;
    wait_idle();
    @(negedge clk);
    tw_q.delete();
    tw_claimed = 0;
    pop_due.delete();
    for (int d = 0; d < Agus; d++) begin
      inflight[d].delete();
      factor_q[d].delete();
      group[d].delete();
      reorder[d].delete();
      wr_pick[d] = -1;
      wr_done[d] = 1'b0;
      wr_late[d] = 1'b0;
      ld_pending[d] = 1'b0;
      ld_valid[d] = '0;
    end
    aborting = 1'b0;
  endtask

  // A twisted load whose unpacker withdraws a word it has offered, then sends
  // nothing more until the pass is aborted, as after a read error
  task automatic withdraw_test(input string dir);
    pass_cmd_t c;
    int start;
    job_m = 8;
    job_kind = "mulneg";
    job_words = 1 << 4;
    job_stages = 2;
    job_data = 1'b0;
    read_job(dir, 8, "mulneg");
    for (int d = 0; d < Agus; d++) begin
      twist_idx[d] = 0;
      tl_next[d]   = 0;
      ld_next[d]   = 0;
    end
    c = '0;
    c.log_n = log_n_t'(8);
    c.negacyclic = 1'b1;
    c.xform = XformMulForward;
    c.op = AguLoad;
    c.twist = 1'b1;
    ld_armed[0] = 1'b1;
    send(2'b01, c, PassLoad);
    start = cycle;
    while (!ld_gone[0]) begin
      watchdog(start, "withdrawal of a load word");
      @(posedge clk);
    end
    repeat (24) @(posedge clk);
    check(pass_q[0].size() == 1, "load pass waits after the withdrawal");
    @(negedge clk);
    abort[0] = 1'b1;
    aborting = 1'b1;
    abort_cycle = cycle + 1;
    @(negedge clk);
    abort[0] = 1'b0;
    wait_idle();
    @(negedge clk);
    for (int d = 0; d < Agus; d++) begin
      inflight[d].delete();
      group[d].delete();
      reorder[d].delete();
      twl_q[d].delete();
      twl_claimed[d] = 0;
      ld_pop_due[d].delete();
      ld_factor_q[d].delete();
      wr_pick[d] = -1;
      wr_done[d] = 1'b0;
      wr_late[d] = 1'b0;
      ld_pending[d] = 1'b0;
      ld_valid[d] = '0;
      ld_gone[d] = 1'b0;
      ld_armed[d] = 1'b0;
    end
    aborting = 1'b0;
  endtask

  initial begin
    string dir;
    static int sizes[7] = '{4, 6, 8, 9, 11, 12, 16};
    static string kinds[4] = '{"mul", "mulneg", "nttf", "ntti"};
    static string solo_kinds[2] = '{"mulsolo", "mulnegsolo"};
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is required");
    passed = 0;
    failed = 0;
    cycle = 0;
    max_reorder = 0;
    aborting = 1'b0;
    abort_cycle = 0;
    rst_n = 1'b0;
    cmd_valid = '0;
    cmd = '0;
    abort = '0;
    tw_req_ready = 1'b0;
    tw_avail = 1'b0;
    wb_room = 1'b0;
    tw_hold = 0;
    req_stall = 1'b0;
    room_hold = 0;
    room_low = 0;
    tw_claimed = 0;
    lockstep = 1'b0;
    tw_leader = 0;
    one_dp = 1'b0;
    req_pass = 0;
    req_idx = 0;
    for (int d = 0; d < Agus; d++) begin
      ld_valid[d] = '0;
      ld_index[d] = '0;
      ld_data[d] = '0;
      ld_pending[d] = 1'b0;
      ld_armed[d] = 1'b0;
      ld_drop[d] = 1'b0;
      ld_gone[d] = 1'b0;
      wr_done[d] = 1'b0;
      wr_late[d] = 1'b0;
      wr_pick[d] = -1;
      twl_claimed[d] = 0;
      rd_idx[d] = 0;
      done_count[d] = 0;
      for (int w = 0; w < MaxWords; w++) begin
        rd_count[d][w] = 0;
        wr_count[d][w] = 0;
      end
    end
    tw_ld_req_ready = '0;
    tw_ld_avail = '0;
    st_ready = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    foreach (sizes[i]) begin
      foreach (kinds[k]) begin
        run_job(dir, sizes[i], kinds[k], sizes[i] <= 11);
        $display("m=%0d %s done at cycle %0d", sizes[i], kinds[k], cycle);
      end
    end
    abort_test(dir, 1'b0, 1'b0);
    abort_test(dir, 1'b1, 1'b0);
    abort_test(dir, 1'b1, 1'b1);
    withdraw_test(dir);
    run_job(dir, 8, "mul", 1'b1);
    $display("abort tests done at cycle %0d", cycle);
    one_dp = 1'b1;
    foreach (sizes[i]) begin
      foreach (solo_kinds[k]) begin
        run_solo_job(dir, sizes[i], solo_kinds[k], sizes[i] <= 11);
        $display("m=%0d %s on one datapath done at cycle %0d", sizes[i], solo_kinds[k], cycle);
      end
    end
    $display("largest write-back backlog in the testbench model: %0d words", max_reorder);
    $display("write-back room withheld in %0d cycles", room_low);
    $display("agu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "agu: failures");
    $finish;
  end

endmodule
