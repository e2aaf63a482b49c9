// Unit testbench of the twiddle generator

`include "mk_assert.svh"

// Stimulus and checks run between edges with blocking assignments
/* verilator lint_off BLKSEQ */
// The reference model keeps only the low bits of its wide intermediates
/* verilator lint_off UNUSEDSIGNAL */

module tb_mk_twg;

  import mk_pkg::*;

  localparam int unsigned Seed = 32'h4d54_0002;
  localparam int unsigned FifoDepth = 64;
  localparam int unsigned LoadFifoDepth = 8;
  localparam int unsigned Channels = 3;
  localparam int unsigned MinPopDelay = 3;
  localparam int unsigned RandomRequests = 4000;
  localparam int unsigned RandomLoadRequests = 1500;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned PsiOrder = 1 << PsiExpWidth;
  localparam point_t PsiExpected = 64'hFBD4_1C6B_8CAA_3302;
  // psi of 2^16 points, the root of the ordinary transforms' exponent rules
  localparam point_t RulePsi = 64'hABD0_A6E8_AA3D_8A0E;
  localparam int unsigned ShiftPeriod = 192;
  localparam int unsigned RandomShifts = 20000;

  logic clk;
  logic rst_n;

  // Channel 0 is the stage channel, channels 1 and 2 are the load channels
  logic req_valid[Channels];
  logic req_ready[Channels];
  tw_req_t req[Channels];
  logic avail[Channels];
  logic claim[Channels];
  logic pop[Channels];
  word_t factor[Channels];
  logic flush[Channels];

  logic stage_ready;
  logic stage_avail;
  word_t stage_factor;

  logic ld_req_valid[2];
  logic ld_req_ready[2];
  tw_req_t ld_req[2];
  logic ld_avail[2];
  logic ld_claim[2];
  logic ld_pop[2];
  word_t ld_factor[2];
  logic ld_flush[2];

  tw_req_t request_list[Channels][$];
  // Words of the large-job forms from the vector generator, by request
  bit preset_list[Channels][$];
  word_t preset_word_list[Channels][$];
  word_t expected_q[Channels][$];
  tw_req_t expected_req_q[Channels][$];
  longint unsigned claim_q[Channels][$];
  int unsigned claim_rate[Channels];
  int unsigned pop_rate[Channels];
  int unsigned flushes[Channels];
  bit taken[Channels];
  bit flushed_once[Channels];
  bit withdrawn[Channels];
  int unsigned withdraw_delay[Channels];
  int unsigned withdrawals[Channels];
  int unsigned directed[Channels];
  int unsigned checked[Channels];
  int unsigned stalls[Channels];

  longint unsigned cycle;
  int unsigned passed;
  int unsigned seed;
  int unsigned failed;
  int unsigned large_forms;
  point_t psi;

  mk_twg #(
      .FifoDepth(FifoDepth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid[0]),
      .req_ready_o   (stage_ready),
      .req_i         (req[0]),
      .avail_o       (stage_avail),
      .claim_i       (claim[0]),
      .pop_i         (pop[0]),
      .factor_o      (stage_factor),
      .flush_i       (flush[0]),
      .ld_req_valid_i(ld_req_valid),
      .ld_req_ready_o(ld_req_ready),
      .ld_req_i      (ld_req),
      .ld_avail_o    (ld_avail),
      .ld_claim_i    (ld_claim),
      .ld_pop_i      (ld_pop),
      .ld_factor_o   (ld_factor),
      .ld_flush_i    (ld_flush)
  );

  always_comb begin
    req_ready[0] = stage_ready;
    avail[0] = stage_avail;
    factor[0] = stage_factor;
    for (int channel = 0; channel < 2; channel++) begin
      ld_req_valid[channel] = req_valid[channel+1];
      ld_req[channel]       = req[channel+1];
      ld_claim[channel]     = claim[channel+1];
      ld_pop[channel]       = pop[channel+1];
      ld_flush[channel]     = flush[channel+1];
      req_ready[channel+1]  = ld_req_ready[channel];
      avail[channel+1]      = ld_avail[channel];
      factor[channel+1]     = ld_factor[channel];
    end
  end

  // One shifter on its own, for operands that psi powers seldom give
  logic shift_valid;
  point_t shift_value;
  logic [ShiftWidth-1:0] shift_amount;
  logic shift_valid_out;
  point_t shift_result;
  point_t shift_operands[$];
  int unsigned shift_amounts[$];
  point_t shift_expected_q[$];

  mk_twg_shift shifter (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (shift_valid),
      .value_i (shift_value),
      .amount_i(shift_amount),
      .valid_o (shift_valid_out),
      .value_o (shift_result)
  );

  // Reference arithmetic
  function automatic point_t ref_mul(input point_t x, input point_t y);
    /* verilator no_inline_task */
    logic [127:0] wide;
    wide = (128'(x) * 128'(y)) % 128'(Modulus);
    return point_t'(wide);
  endfunction

  function automatic point_t ref_pow(input point_t x, input longint unsigned e);
    /* verilator no_inline_task */
    point_t result = 64'd1;
    point_t base = x;
    longint unsigned rest = e;
    while (rest != 0) begin
      if (rest[0]) result = ref_mul(result, base);
      base = ref_mul(base, base);
      rest = rest >> 1;
    end
    return result;
  endfunction

  // Expected word of one request, straight from the definitions
  function automatic word_t ref_word(input tw_req_t r);
    /* verilator no_inline_task */
    word_t word;
    point_t base;
    int radix;
    int spread;
    int group;
    int digit;
    int offset;
    int amount;
    longint unsigned x;
    base = ref_pow(psi, longint'(r.exp));
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (r.op)
        TwPower: word[lane] = ref_pow(base, longint'(lane));
        TwRho: begin
          radix = 2 << int'(r.radix);
          spread = 16 / radix;
          group = lane / radix;
          digit = lane % radix;
          offset = (256 - (spread * (int'(r.k) * spread + group) * digit) % 256) % 256;
          x = (longint'(r.exp) + longint'(PsiOrder / 256 * offset)) % longint'(PsiOrder);
          word[lane] = ref_pow(psi, x);
        end
        TwShift: begin
          amount = (int'(r.shift) + int'(r.step) * lane) % 192;
          word[lane] = ref_mul(base, ref_pow(64'd2, longint'(amount)));
        end
        default: $fatal(1, "op %0d has no reference here", r.op);
      endcase
    end
    return word;
  endfunction

  function automatic tw_req_t make_req(input tw_op_e op, input int unsigned e, input int unsigned k,
                                       input int unsigned radix, input int unsigned shift,
                                       input int unsigned step);
    tw_req_t r;
    r.op = op;
    r.exp = PsiExpWidth'(e);
    r.k = 4'(k);
    r.radix = radix_e'(radix);
    r.shift = ShiftWidth'(shift);
    r.step = ShiftWidth'(step);
    r.large_job = '0;
    return r;
  endfunction

  // Takes the next request of a channel and gives its expected word
  function automatic word_t take_request(input int channel, output tw_req_t r);
    word_t preset_word;
    bit preset;
    r = request_list[channel].pop_front();
    preset = preset_list[channel].pop_front();
    preset_word = preset_word_list[channel].pop_front();
    return preset ? preset_word : ref_word(r);
  endfunction

  // Large-job forms, on the stage channel after its other directed requests
  task automatic read_vectors();
    string path;
    int fd;
    int code;
    string tag;
    logic [63:0] packed_req;
    point_t lane_factor;
    word_t word;
    int unsigned count;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file of large-job forms");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag != "V") $fatal(1, "%s: unknown line %s", path, tag);
      code = $fscanf(fd, "%h", packed_req);
      for (int lane = 0; lane < Lanes; lane++) begin
        code = $fscanf(fd, "%h", lane_factor);
        word[lane] = lane_factor;
      end
      if (code != 1) $fatal(1, "%s: short line", path);
      request_list[0].push_back(tw_req_t'(packed_req));
      preset_list[0].push_back(1'b1);
      preset_word_list[0].push_back(word);
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "%s holds no vectors", path);
    large_forms = count;
  endtask

  // Request lists
  task automatic build_lists();
    int unsigned sizes [5] = '{8, 9, 11, 12, 16};
    int unsigned n;
    int unsigned m;
    int unsigned j_list[6];

    // Stage twiddles of N-point transforms, cyclic and negacyclic roots
    foreach (sizes[s]) begin
      n = 1 << sizes[s];
      j_list = '{0, 1, 2, n / 16 - 1, n / 2 + 3, $urandom_range(n - 1)};
      foreach (j_list[i]) begin
        request_list[0].push_back(make_req(
                                  TwPower, (j_list[i] * (PsiOrder / n)) % PsiOrder, 0, 0, 0, 0));
        request_list[0].push_back(
            make_req(TwPower, (j_list[i] * (PsiOrder / (2 * n))) % PsiOrder, 0, 0, 0, 0));
      end
    end

    // Inverse-phase twiddles, every radix and k
    for (int radix = 0; radix < 4; radix++) begin
      for (int k = 0; k < 16; k++) begin
        request_list[0].push_back(make_req(TwRho, 0, k, radix, 0, 0));
        request_list[0].push_back(make_req(TwRho, $urandom_range(PsiOrder - 1), k, radix, 0, 0));
        request_list[0].push_back(make_req(TwRho, PsiOrder - 512 + k, k, radix, 0, 0));
      end
    end

    // Twist and scale
    for (int channel = 0; channel < Channels; channel++) begin
      for (int log_n = MinLogN; log_n <= MaxLogNLimit; log_n++) begin
        m = 192 - log_n;
        request_list[channel].push_back(make_req(TwShift, 0, 0, 0, m, 0));
        request_list[channel].push_back(make_req(TwShift, 0, 0, 0, m, 114));
        request_list[channel].push_back(make_req(TwShift, PsiOrder / (2 << log_n), 0, 0, 0, 78));
        request_list[channel].push_back(make_req(TwShift, $urandom_range(PsiOrder - 1), 0, 0, m, 114
                                        ));
        request_list[channel].push_back(make_req(TwShift, $urandom_range(PsiOrder - 1), 0, 0, 0, 78
                                        ));
      end
      request_list[channel].push_back(make_req(TwShift, PsiOrder - 1, 0, 0, 191, 255));
    end

    // Every ordinary request so far is checked against ref_word
    for (int channel = 0; channel < Channels; channel++) begin
      while (preset_list[channel].size() < request_list[channel].size()) begin
        preset_list[channel].push_back(1'b0);
        preset_word_list[channel].push_back('0);
      end
    end
    read_vectors();

    for (int channel = 0; channel < Channels; channel++) begin
      directed[channel] = request_list[channel].size();
    end

    // Random requests
    for (int i = 0; i < RandomRequests; i++) begin
      request_list[0].push_back(make_req(
                                tw_op_e'($urandom_range(
                                    2
                                )),
                                $urandom_range(
                                    PsiOrder - 1
                                ),
                                $urandom_range(
                                    15
                                ),
                                $urandom_range(
                                    3
                                ),
                                $urandom_range(
                                    191
                                ),
                                $urandom_range(
                                    255)
                                ));
    end
    for (int channel = 1; channel < Channels; channel++) begin
      for (int i = 0; i < RandomLoadRequests; i++) begin
        request_list[channel].push_back(
            make_req(
            TwShift, $urandom_range(PsiOrder - 1), 0, 0, $urandom_range(191), $urandom_range(255)));
      end
    end
    for (int channel = 0; channel < Channels; channel++) begin
      while (preset_list[channel].size() < request_list[channel].size()) begin
        preset_list[channel].push_back(1'b0);
        preset_word_list[channel].push_back('0);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Shifter operands: limb patterns at the carry and fold limits with every amount, then random
  task automatic build_shifts();
    point_t edges[$];
    edges = '{
        64'd0,
        64'd1,
        64'd2,
        Modulus - 64'd1,
        Modulus - 64'd2,
        64'h0000_0000_FFFF_FFFF,
        64'h0000_0001_0000_0000,
        64'h0000_0001_FFFF_FFFE,
        64'hFFFF_FFFE_FFFF_FFFF,
        64'hFFFF_FFFE_0000_0000,
        64'h8000_0000_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFE_0000_0001,
        64'h0000_0000_8000_0000,
        64'h5555_5555_5555_5555,
        64'hAAAA_AAAA_AAAA_AAAA
    };
    foreach (edges[index]) begin
      for (int unsigned amount = 0; amount < ShiftPeriod; amount++) begin
        shift_operands.push_back(edges[index]);
        shift_amounts.push_back(amount);
      end
    end
    for (int unsigned index = 0; index < RandomShifts; index++) begin
      point_t operand;
      operand = {$urandom(), $urandom()};
      // Limbs of all ones or zeros half of the time
      if ($urandom_range(1) == 0) begin
        for (int limb = 0; limb < 4; limb++) begin
          int unsigned pattern;
          pattern = $urandom_range(2);
          unique case (pattern)
            0: operand[limb*16+:16] = '0;
            1: operand[limb*16+:16] = '1;
            default: ;
          endcase
        end
      end
      if (operand >= Modulus) operand = operand - Modulus;
      shift_operands.push_back(operand);
      shift_amounts.push_back($urandom_range(ShiftPeriod - 1));
    end
  endtask

  always @(negedge clk) begin
    shift_valid = 1'b0;
    if (rst_n) begin
      if (shift_valid_out) begin
        if (shift_expected_q.size() == 0) begin
          $error("shifter: word without an operand");
          failed++;
        end else begin
          point_t expected;
          expected = shift_expected_q.pop_front();
          if (shift_result !== expected) begin
            $error("shifter: %h, expected %h", shift_result, expected);
            failed++;
          end else begin
            passed++;
          end
        end
      end
      if (shift_operands.size() != 0 && $urandom_range(7) != 0) begin
        shift_valid  = 1'b1;
        shift_value  = shift_operands.pop_front();
        shift_amount = ShiftWidth'(shift_amounts.pop_front());
        shift_expected_q.push_back(ref_mul(shift_value, ref_pow(64'd2, 64'(shift_amount))));
      end
    end
  end

  // Stimulus and checks, evaluated between edges
  always @(negedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < Channels; channel++) begin
        int unsigned depth;
        depth = (channel == 0) ? FifoDepth : LoadFifoDepth;

        // Change the consumer's pace now and then
        if ($urandom_range(299) == 0) begin
          claim_rate[channel] = $urandom_range(1, 8);
          pop_rate[channel]   = $urandom_range(1, 8);
        end

        // Credits must cover exactly the unpopped requests
        if (req_ready[channel] !== (expected_q[channel].size() < depth)) begin
          $error("channel %0d: ready %b with %0d outstanding", channel, req_ready[channel],
                 expected_q[channel].size());
          failed++;
        end
        if (avail[channel] && expected_q[channel].size() <= claim_q[channel].size()) begin
          $error("channel %0d: avail without a word", channel);
          failed++;
        end

        // A withdrawn request is followed by a flush, as after an aborted pass
        flush[channel] = (withdrawn[channel] && withdraw_delay[channel] == 0) ||
            (checked[channel] >= directed[channel] &&
             (($urandom_range(999) == 0) || !flushed_once[channel]));
        if (withdraw_delay[channel] != 0) withdraw_delay[channel]--;
        flushed_once[channel] |= flush[channel];
        if (flush[channel]) begin
          flushes[channel]++;
          withdrawn[channel] = 1'b0;
          expected_q[channel].delete();
          expected_req_q[channel].delete();
          claim_q[channel].delete();
          claim[channel] = 1'b0;
          pop[channel]   = 1'b0;
          // A request taken in the flush cycle is dropped with the rest
          if (taken[channel]) req_valid[channel] = 1'b0;
          taken[channel] = 1'b0;
          if (!req_valid[channel] && request_list[channel].size() != 0) begin
            req_valid[channel] = 1'b1;
            req[channel] = request_list[channel][0];
          end
          if (req_valid[channel] && req_ready[channel]) begin
            tw_req_t r;
            void'(take_request(channel, r));
            taken[channel] = 1'b1;
          end
          continue;
        end

        // Pop of the oldest claim
        pop[channel] = claim_q[channel].size() != 0 &&
            cycle - claim_q[channel][0] >= longint'(MinPopDelay) &&
            $urandom_range(pop_rate[channel] - 1) == 0;
        if (pop[channel]) begin
          word_t   expected;
          tw_req_t r;
          void'(claim_q[channel].pop_front());
          expected = expected_q[channel].pop_front();
          r = expected_req_q[channel].pop_front();
          if (factor[channel] !== expected) begin
            $error(
                "channel %0d: op %s exp %0d k %0d radix %0d shift %0d step %0d split %0d segment %0d negacyclic %0d",
                channel, r.op.name(), r.exp, r.k, r.radix, r.shift, r.step, r.large_job.split,
                r.large_job.segment, r.large_job.negacyclic);
            for (int lane = 0; lane < Lanes; lane++) begin
              if (factor[channel][lane] !== expected[lane]) begin
                $display("  lane %0d: %h, expected %h", lane, factor[channel][lane],
                         expected[lane]);
              end
            end
            failed++;
          end else begin
            passed++;
          end
          checked[channel]++;
        end

        // Claim when a word is available
        claim[channel] = avail[channel] && $urandom_range(claim_rate[channel] - 1) == 0;
        if (claim[channel]) claim_q[channel].push_back(cycle);

        // Request handshake: an offered request stays until taken, except
        // that an abort may withdraw a waiting stage request
        if (taken[channel]) req_valid[channel] = 1'b0;
        taken[channel] = 1'b0;
        if (channel == 0 && req_valid[channel] && !req_ready[channel] && !withdrawn[channel] &&
            checked[channel] >= directed[channel] && $urandom_range(
                49
            ) == 0) begin
          req_valid[channel] = 1'b0;
          withdrawn[channel] = 1'b1;
          withdraw_delay[channel] = $urandom_range(30);
          withdrawals[channel]++;
        end
        if (!req_valid[channel] && !withdrawn[channel] && request_list[channel].size() != 0 &&
            $urandom_range(
                3
            ) != 0) begin
          req_valid[channel] = 1'b1;
          req[channel] = request_list[channel][0];
        end
        if (req_valid[channel] && !req_ready[channel]) stalls[channel]++;
        if (req_valid[channel] && req_ready[channel]) begin
          tw_req_t r;
          expected_q[channel].push_back(take_request(channel, r));
          expected_req_q[channel].push_back(r);
          taken[channel] = 1'b1;
        end
      end
    end
  end

  initial begin
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    psi = ref_pow(64'd7, (Modulus - 1) >> PsiExpWidth);
    cycle = 0;
    passed = 0;
    failed = 0;
    if (psi != PsiExpected || ref_pow(psi, 4) != RulePsi) begin
      $error("psi' %h, expected %h", psi, PsiExpected);
      failed++;
    end
    build_lists();
    build_shifts();
    shift_valid  = 1'b0;
    shift_value  = '0;
    shift_amount = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      req_valid[channel] = 1'b0;
      req[channel] = '0;
      claim[channel] = 1'b0;
      pop[channel] = 1'b0;
      flush[channel] = 1'b0;
      claim_rate[channel] = 1;
      pop_rate[channel] = 1;
      flushes[channel] = 0;
      taken[channel] = 1'b0;
      flushed_once[channel] = 1'b0;
      withdrawn[channel] = 1'b0;
      withdraw_delay[channel] = 0;
      withdrawals[channel] = 0;
      checked[channel] = 0;
      stalls[channel] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    while (cycle < longint'(TimeoutCycles)) begin
      bit done;
      done = 1'b1;
      @(posedge clk);
      for (int channel = 0; channel < Channels; channel++) begin
        if (request_list[channel].size() != 0 || expected_q[channel].size() != 0) done = 1'b0;
      end
      if (shift_operands.size() != 0 || shift_expected_q.size() != 0) done = 1'b0;
      if (done) break;
    end
    for (int channel = 0; channel < Channels; channel++) begin
      if (request_list[channel].size() != 0 || expected_q[channel].size() != 0) begin
        $error("channel %0d: %0d requests and %0d words left", channel,
               request_list[channel].size(), expected_q[channel].size());
        failed++;
      end
      $display("channel %0d: %0d flushes, %0d cycles without credit, %0d withdrawals", channel,
               flushes[channel], stalls[channel], withdrawals[channel]);
    end
    if (withdrawals[0] == 0) begin
      $error("no stage request was withdrawn");
      failed++;
    end
    if (shift_operands.size() != 0 || shift_expected_q.size() != 0) begin
      $error("shifter: %0d operands and %0d words left", shift_operands.size(),
             shift_expected_q.size());
      failed++;
    end
    repeat (40) @(posedge clk);
    $display("twg: %0d large-job forms among the directed requests", large_forms);
    $display("twg: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "twg test failed");
    $finish;
  end

endmodule
