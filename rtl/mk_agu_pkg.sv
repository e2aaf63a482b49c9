// Pass settings of the address generator and their decoder

package mk_agu_pkg;

  import mk_pkg::*;

  localparam int unsigned MapIdxWidth = 4;
  localparam int unsigned AmountWidth = 4;
  localparam int unsigned LocBitIdxWidth = $clog2(LocWidth);
  localparam int unsigned ChunkLogLimit = 14;

  // Loc bit b takes bit map[b] of the counter value
  typedef logic [LocWidth-1:0][MapIdxWidth-1:0] bit_map_t;

  localparam int unsigned LargeMultipleWidth = 3;
  localparam int unsigned LargeAmountWidth = 5;

  // Exponent rule of a large job's pass, in psi' units: exp = +-(multiple * B)
  // << amount, with B = fixed | (loc & j_mask), or with the radix-16 digits of
  // loc reversed and shifted down by reverse_shift. A linear rule counts the
  // words in load order instead of the read order of a stage pass.
  typedef struct packed {
    logic                          on;
    logic                          linear;
    logic                          reverse;
    logic [LocBitIdxWidth-1:0]     reverse_shift;
    logic [PsiExpWidth-1:0]        fixed;
    logic [LargeMultipleWidth-1:0] multiple;
    logic [LargeAmountWidth-1:0]   amount;
    tw_large_t                     job;
  } tw_large_rule_t;

  // Exponent rule of a pass: exp = +-((rho ? k : 1) * J) << amount,
  // J = loc & j_mask and k = (loc >> k_pos) & k_mask
  typedef struct packed {
    tw_op_e                    op;
    logic                      rho;
    logic                      negate;
    loc_t                      j_mask;
    logic [LocBitIdxWidth-1:0] k_pos;
    logic [TwDigitWidth-1:0]   k_mask;
    logic [AmountWidth-1:0]    amount;
    radix_e                    radix;
    logic [ShiftWidth-1:0]     shift;
    logic [ShiftWidth-1:0]     step;
    tw_large_rule_t            large_rule;
  } tw_rule_t;

  // A chunk load counts load_last + 1 words in and last_word + 1 written
  typedef struct packed {
    agu_op_e   op;
    logic      twist;
    logic      chunk_load;
    log_n_t    log_n;
    loc_t      last_word;
    loc_t      load_last;
    bit_map_t  bit_map;
    bu_mode_t  bu_mode;
    mm_sel_e   mm_sel;
    swr_mode_t swr_mode;
    logic      writes;
    logic      factor;
    tw_rule_t  tw;
  } agu_pass_t;

  function automatic loc_t low_mask(input int unsigned width);
    return loc_t'((32'd1 << width) - 32'd1);
  endfunction

  function automatic loc_t gray(input loc_t value);
    return value ^ (value >> 1);
  endfunction

  // Radix-16 digits of a loc in reverse order
  function automatic loc_t digit_reverse(input loc_t value);
    loc_t out;
    for (int unsigned d = 0; d < LocWidth / 4; d++) begin
      out[4*(LocWidth/4-1-d)+:4] = value[4*d+:4];
    end
    return out;
  endfunction

  function automatic loc_t apply_map(input loc_t value, input bit_map_t bit_map, input loc_t mask);
    loc_t out;
    // Widened so that every index the map can hold reads a defined bit
    logic [2**MapIdxWidth-1:0] wide;
    wide = (2 ** MapIdxWidth)'(value);
    for (int b = 0; b < LocWidth; b++) begin
      out[b] = wide[bit_map[b]] & mask[b];
    end
    return out;
  endfunction

  // Rotation that puts counter bits [3:0] at loc[field+3:field]
  function automatic bit_map_t rotate_map(input int unsigned width, input int unsigned field);
    bit_map_t bit_map;
    bit_map = '0;
    for (int unsigned b = 0; b < LocWidth; b++) begin
      if (b < width) begin
        bit_map[b] = MapIdxWidth'((b >= field) ? b - field : b + width - field);
      end
    end
    return bit_map;
  endfunction

  // Where word w of 16 consecutive points sits after the last pass
  function automatic bit_map_t store_map(input int unsigned m, input logic forward_structure);
    int unsigned width;
    int unsigned sp;
    bit_map_t    bit_map;
    width = m - 4;
    sp = m & 3;
    if (m < 8) begin
      bit_map = rotate_map(width, 0);
    end else if (!forward_structure) begin
      bit_map = rotate_map(width, 4);
    end else begin
      bit_map = '0;
      for (int unsigned b = 0; b < LocWidth; b++) begin
        if (b >= width) begin
          bit_map[b] = '0;
        end else if (b < sp) begin
          bit_map[b] = MapIdxWidth'(width - 2 * sp + b);
        end else if (b < width - 4) begin
          bit_map[b] = MapIdxWidth'(width - sp - 8 - 4 * ((b - sp) >> 2) + ((b - sp) & 3));
        end else if (b < width - 4 + sp) begin
          bit_map[b] = MapIdxWidth'(b + 4 - sp);
        end else begin
          bit_map[b] = MapIdxWidth'(b - 2 * sp);
        end
      end
    end
    return bit_map;
  endfunction

  // Switcher mode of the pass that leaves 16 consecutive points per word
  function automatic swr_mode_t final_mode(input int unsigned m, input logic forward_structure);
    swr_mode_t mode;
    if (m == 4) begin
      mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
    end else if (m == 6) begin
      mode = '{
          op: forward_structure ? SwrExchangeInverse : SwrExchangeForward,
          radix: Radix4,
          field: '0,
          pack_odd: 1'b0
      };
    end else begin
      mode = '{
          op: SwrTranspose,
          radix: Radix16,
          field: 4'(forward_structure ? m - 8 : 0),
          pack_odd: 1'b0
      };
    end
    return mode;
  endfunction

  function automatic agu_pass_t decode_pass(
      input agu_op_e op, input xform_e xform, input log_n_t log_n,
      input logic [StageIdxWidth-1:0] stage, input logic negacyclic, input logic twist,
      input logic solo, input logic operand_b, input logic leader);
    agu_pass_t   cfg;
    int unsigned m;
    int unsigned width;
    int unsigned stages;
    int unsigned sp;
    int unsigned last_bits;
    int unsigned v;
    int unsigned field;
    logic        last;

    m = (log_n < 5'd4) ? 4 : 32'(log_n);
    width = m - 4;
    stages = (m + 3) >> 2;
    sp = m & 3;
    last_bits = (sp == 0) ? 4 : sp;
    v = 32'(stage);
    last = (v + 1 == stages);

    cfg = '0;
    cfg.op = op;
    cfg.twist = twist;
    cfg.log_n = log_n;
    cfg.last_word = low_mask(width);
    cfg.load_last = cfg.last_word;
    cfg.bit_map = rotate_map(width, 0);
    cfg.bu_mode = '{op: BuBypass, radix: Radix16};
    cfg.mm_sel = MmFactor;
    cfg.swr_mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
    cfg.writes = 1'b1;
    cfg.tw.op = TwPower;
    cfg.tw.radix = Radix16;

    unique case (op)
      AguStore: begin
        cfg.mm_sel  = MmOne;
        cfg.writes  = 1'b0;
        cfg.bit_map = store_map(m, xform != XformMulInverse && xform != XformMulForward);
      end

      AguStage: begin
        if (xform != XformMulInverse) begin
          // Forward structure, stage v
          cfg.bu_mode.op = (xform == XformNttInverse) ? BuInverse : BuForward;
          cfg.bu_mode.radix = last ? last_radix(log_n) : Radix16;
          if (!last) begin
            if (v + 2 == stages && sp != 0) begin
              cfg.swr_mode = '{
                  op: SwrExchangeForward,
                  radix: radix_e'(sp - 1),
                  field: '0,
                  pack_odd: 1'b0
              };
            end else begin
              cfg.swr_mode = '{
                  op: SwrTranspose,
                  radix: Radix16,
                  field: 4'(width - 4 - 4 * v),
                  pack_odd: 1'b0
              };
            end
            cfg.factor = 1'b1;
            cfg.tw.negate = (xform == XformNttInverse);
            cfg.tw.j_mask = low_mask(width - 4 * v);
            cfg.tw.amount = AmountWidth'(17 - m + 4 * v);
          end else begin
            unique case (xform)
              XformMulForward: begin
                // One datapath: A's last stage multiplies by one, and B's last stage takes A's
                // word from the side path of the butterfly
                if (solo) begin
                  cfg.mm_sel = operand_b ? MmDelayed : MmOne;
                end else begin
                  cfg.mm_sel = MmPartner;
                end
                cfg.writes = leader;
              end
              XformNttForward: begin
                cfg.swr_mode = final_mode(m, 1'b1);
                cfg.mm_sel   = MmOne;
              end
              default: begin
                cfg.swr_mode = final_mode(m, 1'b1);
                cfg.factor = 1'b1;
                cfg.tw.op = TwShift;
                cfg.tw.shift = ShiftWidth'(192 - m);
              end
            endcase
          end
        end else begin
          // Inverse of a multiply, pass v mirrors forward stage S-1-v
          cfg.bu_mode.op = BuInverse;
          cfg.bu_mode.radix = (v == 0) ? last_radix(log_n) : Radix16;
          cfg.factor = 1'b1;
          if (!last) begin
            field = (v == 0) ? 0 : last_bits + 4 * (v - 1);
            if (v == 0 && sp != 0) begin
              cfg.swr_mode = '{
                  op: SwrExchangeInverse,
                  radix: radix_e'(sp - 1),
                  field: '0,
                  pack_odd: 1'b0
              };
            end else begin
              cfg.swr_mode = '{
                  op: SwrTranspose,
                  radix: Radix16,
                  field: 4'(field),
                  pack_odd: 1'b0
              };
            end
            cfg.tw.op = TwRho;
            cfg.tw.rho = 1'b1;
            cfg.tw.negate = 1'b1;
            cfg.tw.j_mask = low_mask(field);
            cfg.tw.k_pos = 4'(field);
            cfg.tw.k_mask = 4'(low_mask((v == 0) ? last_bits : 4));
            cfg.tw.amount = AmountWidth'(9 - field);
            cfg.tw.radix = cfg.bu_mode.radix;
          end else begin
            cfg.swr_mode = final_mode(m, 1'b0);
            cfg.tw.op = TwShift;
            cfg.tw.shift = ShiftWidth'(192 - m);
            if (negacyclic) begin
              cfg.tw.negate = 1'b1;
              cfg.tw.j_mask = low_mask(width);
              cfg.tw.amount = AmountWidth'(16 - m);
              cfg.tw.step   = ShiftWidth'(114);
            end
          end
        end
        cfg.bit_map = rotate_map(width, 32'(cfg.swr_mode.field));
      end

      default: begin
      end
    endcase
    return cfg;
  endfunction

  function automatic int unsigned chunk_log_of(input log_n_t log_n);
    return (32'(log_n) < ChunkLogLimit) ? 32'(log_n) : ChunkLogLimit;
  endfunction

  // Store order of a cross chunk: N2 runs, each over the lane groups g and
  // then the words i of a group, reading loc = i*lanes + g*N2 + k2
  function automatic bit_map_t cross_store_map(
      input int unsigned width, input int unsigned lane_bits, input int unsigned split_log);
    int unsigned word_bits;
    int unsigned group_bits;
    bit_map_t    bit_map;
    word_bits = width - lane_bits;
    group_bits = lane_bits - split_log;
    bit_map = '0;
    for (int unsigned b = 0; b < LocWidth; b++) begin
      if (b >= width) begin
        bit_map[b] = '0;
      end else if (b < split_log) begin
        bit_map[b] = MapIdxWidth'(word_bits + group_bits + b);
      end else if (b < lane_bits) begin
        bit_map[b] = MapIdxWidth'(word_bits + b - split_log);
      end else begin
        bit_map[b] = MapIdxWidth'(b - lane_bits);
      end
    end
    return bit_map;
  endfunction

  // Cross twiddle of chunk load word j: E = unit * (c * Q + j) with Q = C / N2
  // points of a segment per chunk, and D = unit * R. The unit is psi_N for a
  // negacyclic pass and omega_N otherwise.
  function automatic tw_rule_t cross_rule(input log_n_t log_n, input int unsigned split_log,
                                          input logic negacyclic, input loc_t rows,
                                          input logic [ChunkIdxWidth-1:0] index);
    tw_rule_t    rule;
    int unsigned chunk_log;
    chunk_log = chunk_log_of(log_n);

    rule = '0;
    rule.op = TwCross;
    rule.radix = Radix16;
    rule.j_mask = rows;
    rule.step = ShiftWidth'(15 + chunk_log - 32'(log_n) - split_log);
    rule.large_rule.on = 1'b1;
    rule.large_rule.linear = 1'b1;
    rule.large_rule.fixed = PsiExpWidth'(index) << (chunk_log - split_log);
    rule.large_rule.multiple = LargeMultipleWidth'(1);
    rule.large_rule.amount = LargeAmountWidth'((negacyclic ? 18 : 19) - 32'(log_n) - split_log);
    rule.large_rule.job = '{
        split: SplitLogWidth'(split_log),
        segment: '0,
        negacyclic: negacyclic
    };
    return rule;
  endfunction

  // The inverse cross of a negacyclic job scales output segment n2 by
  // psi_N^(-N1 n2), a TwCross with a constant exponent and no group term
  function automatic tw_rule_t inverse_cross_rule(input int unsigned split_log);
    tw_rule_t rule;
    rule = '0;
    rule.op = TwCross;
    rule.radix = Radix16;
    rule.negate = 1'b1;
    rule.step = ShiftWidth'(PsiExpWidth);
    rule.large_rule.on = 1'b1;
    rule.large_rule.linear = 1'b1;
    rule.large_rule.fixed = PsiExpWidth'(1);
    rule.large_rule.multiple = LargeMultipleWidth'(1);
    rule.large_rule.amount = LargeAmountWidth'(PsiExpWidth - 1 - split_log);
    rule.large_rule.job = '{split: SplitLogWidth'(split_log), segment: '0, negacyclic: 1'b0};
    return rule;
  endfunction

  // Chunk passes: a chunk of 2^ChunkLogLimit points, or N1 = 2^m where that is
  // smaller, fills 2^(chunk_log - 4) words of the scratchpad
  function automatic agu_pass_t decode_chunk(
      input agu_op_e op, input log_n_t log_n, input chunk_cmd_t chunk,
      input logic [ChunkIdxWidth-1:0] index, input logic negacyclic);
    agu_pass_t   cfg;
    int unsigned width;
    int unsigned split_log;
    radix_e      split_radix;

    width = chunk_log_of(log_n) - 4;
    split_log = 32'(chunk.split_log);
    split_radix = radix_e'(split_log - 1);

    cfg = '0;
    cfg.op = op;
    cfg.log_n = log_n;
    cfg.last_word = low_mask(width);
    cfg.load_last = cfg.last_word;
    cfg.bit_map = rotate_map(width, 0);
    cfg.bu_mode = '{op: BuBypass, radix: Radix16};
    cfg.mm_sel = MmOne;
    cfg.swr_mode = '{op: SwrTranspose, radix: Radix16, field: '0, pack_odd: 1'b0};
    cfg.writes = 1'b1;
    cfg.tw.op = TwPower;
    cfg.tw.radix = Radix16;

    unique case (op)
      AguLoad: begin
        // Carry words go straight to the scratchpad at loc = w
        cfg.chunk_load = (chunk.pass != ChunkCarry);
        unique case (chunk.pass)
          ChunkCross: begin
            cfg.bu_mode = '{op: BuForward, radix: split_radix};
            cfg.factor = 1'b1;
            cfg.mm_sel = MmFactor;
            cfg.tw = cross_rule(log_n, split_log, 1'b0, cfg.load_last, index);
          end
          ChunkCrossNegacyclic: begin
            // Load words carry 8 points, so twice as many come in
            cfg.bu_mode = '{op: BuForward, radix: radix_e'(split_log)};
            cfg.swr_mode.pack_odd = 1'b1;
            cfg.load_last = low_mask(width + 1);
            cfg.factor = 1'b1;
            cfg.mm_sel = MmFactor;
            cfg.tw = cross_rule(log_n, split_log, 1'b1, cfg.load_last, index);
          end
          ChunkCrossInverse: begin
            cfg.bu_mode = '{op: BuInverse, radix: split_radix};
            if (negacyclic) begin
              cfg.factor = 1'b1;
              cfg.mm_sel = MmFactor;
              cfg.tw = inverse_cross_rule(split_log);
            end
          end
          ChunkInterleave: begin
            cfg.swr_mode = '{
                op: SwrExchangeInverse,
                radix: radix_e'(3 - split_log),
                field: '0,
                pack_odd: 1'b0
            };
          end
          ChunkDeinterleave: begin
            cfg.swr_mode = '{
                op: SwrExchangeInverse,
                radix: split_radix,
                field: '0,
                pack_odd: 1'b0
            };
          end
          default: begin
            cfg.swr_mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
          end
        endcase
      end

      AguStore: begin
        cfg.writes   = 1'b0;
        cfg.swr_mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
        unique case (chunk.pass)
          ChunkCross, ChunkCrossInverse: cfg.bit_map = cross_store_map(width, 4, split_log);
          ChunkCrossNegacyclic: cfg.bit_map = cross_store_map(width, 3, split_log);
          ChunkInterleave: cfg.bit_map = rotate_map(width, 4 - split_log);
          ChunkDeinterleave: cfg.bit_map = rotate_map(width, split_log);
          default: cfg.bit_map = rotate_map(width, 0);
        endcase
      end

      default: begin
      end
    endcase
    return cfg;
  endfunction

  // Lane shift step of a final factor, -39 m 2^(1 - split) mod 192 for
  // m = 2 k2 + negacyclic, because psi'^(2^13) = 2^39
  typedef logic [1:0][2**LargeMultipleWidth-1:0][ShiftWidth-1:0] final_steps_t;

  function automatic final_steps_t final_steps();
    final_steps_t steps;
    int unsigned  turn;
    for (int unsigned split = 1; split <= MaxSplitLog; split++) begin
      for (int unsigned m = 0; m < 2 ** LargeMultipleWidth; m++) begin
        turn = (39 * (m << (MaxSplitLog - split)) / 2) % 192;
        steps[split-1][m] = ShiftWidth'((192 - turn) % 192);
      end
    end
    return steps;
  endfunction

  localparam final_steps_t FinalSteps = final_steps();

  // Final factor of sub-job k2 in its last inverse pass, in place of N1^-1.
  // Lane l of the word at loc holds n1 = base + l N1 / 16, with base = loc
  // after a product and the digit-reversed loc after NTT_INV. Lane 0 gets
  // N^-1 psi_N^(-(2 k2 + negacyclic) base), and the lane ratio is a power of
  // two except for a negacyclic job at N2 = 4, which takes TwFinal.
  function automatic agu_pass_t final_rule(
      input agu_pass_t pass, input log_n_t log_n, input logic [SplitLogWidth-1:0] split,
      input logic [SegmentWidth-1:0] segment, input logic negacyclic, input logic reverse);
    agu_pass_t   cfg;
    int unsigned width;
    int unsigned split_log;
    int unsigned multiple;
    logic        ramp;

    width = 32'(log_n) - 4;
    split_log = 32'(split);
    multiple = 2 * 32'(segment) + 32'(negacyclic);
    ramp = negacyclic && (split_log == MaxSplitLog);

    cfg = pass;
    cfg.tw.op = ramp ? TwFinal : TwShift;
    cfg.tw.negate = 1'b1;
    cfg.tw.j_mask = low_mask(width);
    cfg.tw.shift = ShiftWidth'(192 - 32'(log_n) - split_log);
    cfg.tw.step = ramp ? '0 : FinalSteps[split_log==MaxSplitLog][multiple];
    cfg.tw.large_rule.on = 1'b1;
    cfg.tw.large_rule.reverse = reverse;
    cfg.tw.large_rule.reverse_shift = LocBitIdxWidth'(LocWidth - (width & ~32'd3));
    cfg.tw.large_rule.multiple = LargeMultipleWidth'(multiple);
    cfg.tw.large_rule.amount = LargeAmountWidth'(PsiExpWidth - 1 - 32'(log_n) - split_log);
    if (ramp) begin
      cfg.tw.large_rule.job = '{split: split, segment: segment, negacyclic: negacyclic};
    end
    return cfg;
  endfunction

  function automatic agu_pass_t decode_command(input pass_cmd_t cmd, input logic leader);
    agu_pass_t cfg;
    logic      last;
    if (cmd.chunk.pass != ChunkOff) begin
      return
          decode_chunk(cmd.op, cmd.log_n, cmd.chunk, cmd.large_job.chunk, cmd.large_job.negacyclic);
    end
    cfg = decode_pass(
        cmd.op,
        cmd.xform,
        cmd.log_n,
        cmd.stage,
        cmd.negacyclic,
        cmd.twist,
        cmd.solo,
        cmd.operand_b,
        leader
    );
    last = (32'(cmd.stage) + 1 == 32'(num_stages(cmd.log_n)));
    if (cmd.large_job.sub_job && cmd.op == AguStage && last
        && cmd.xform inside {XformMulInverse, XformNttInverse}) begin
      cfg = final_rule(
          cfg,
          cmd.log_n,
          cmd.large_job.split_log,
          cmd.large_job.segment,
          cmd.large_job.negacyclic,
          cmd.xform == XformNttInverse
      );
    end
    return cfg;
  endfunction

endpackage
