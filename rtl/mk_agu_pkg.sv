// Pass settings of the address generator and their decoder

package mk_agu_pkg;

  import mk_pkg::*;

  localparam int unsigned MapIdxWidth = 4;
  localparam int unsigned AmountWidth = 4;
  localparam int unsigned LocBitIdxWidth = $clog2(LocWidth);
  localparam int unsigned ChunkLogLimit = 14;

  // Loc bit b takes bit map[b] of the counter value
  typedef logic [LocWidth-1:0][MapIdxWidth-1:0] bit_map_t;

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

  // Chunk passes: a chunk of 2^ChunkLogLimit points, or N1 = 2^m where that is
  // smaller, fills 2^(chunk_log - 4) words of the scratchpad
  function automatic agu_pass_t decode_chunk(input agu_op_e op, input log_n_t log_n,
                                             input chunk_cmd_t chunk);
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
          ChunkCross: cfg.bu_mode = '{op: BuForward, radix: split_radix};
          ChunkCrossNegacyclic: begin
            // Load words carry 8 points, so twice as many come in
            cfg.bu_mode = '{op: BuForward, radix: radix_e'(split_log)};
            cfg.swr_mode.pack_odd = 1'b1;
            cfg.load_last = low_mask(width + 1);
          end
          ChunkCrossInverse: cfg.bu_mode = '{op: BuInverse, radix: split_radix};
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

  function automatic agu_pass_t decode_command(input pass_cmd_t cmd, input logic leader);
    if (cmd.chunk.pass != ChunkOff) begin
      return decode_chunk(cmd.op, cmd.log_n, cmd.chunk);
    end
    return decode_pass(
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
  endfunction

endpackage
