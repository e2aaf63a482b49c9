// Self-checking testbench of mk_bu against bu_model_pkg

module tb_mk_bu;
  import mk_pkg::*;
  import bu_model_pkg::*;

  localparam int unsigned RandomWords = 3000;
  localparam int unsigned ReduceValues = 20000;
  localparam int unsigned ReduceLatency = 4;
  localparam int unsigned ReduceSignBit = 66;

  typedef struct {
    int unsigned stamp;
    word_t       y;
    word_t       side;
    bu_mode_t    mode;
  } expect_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        rd_valid = 1'b0;
  word_t       rd_data = '0;
  logic        ld_valid = 1'b0;
  word_t       ld_data = '0;
  bu_mode_t    mode = '0;
  word_t       side = '0;
  logic        valid_out;
  word_t       y_out;
  word_t       side_out;

  int unsigned edge_count;
  int unsigned passed;
  int unsigned failed;
  expect_t     pending         [$];
  bu_mode_t    all_modes       [$];

  mk_bu u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rd_valid_i(rd_valid),
      .rd_data_i (rd_data),
      .ld_valid_i(ld_valid),
      .ld_data_i (ld_data),
      .mode_i    (mode),
      .side_i    (side),
      .valid_o   (valid_out),
      .y_o       (y_out),
      .side_o    (side_out)
  );

  // Bare reductions, checked apart from the trees
  logic        [191:0] wide_value = '0;
  logic        [ 95:0] narrow_value = '0;
  point_t              wide_result;
  point_t              narrow_result;
  point_t              wide_expect        [$];
  point_t              narrow_expect      [$];
  int unsigned         reduce_passed;
  int unsigned         reduce_failed;
  int unsigned         wide_above_p;
  int unsigned         narrow_above_p;
  bit                  reduce_done = 1'b0;

  mk_bu_reduce #(
      .Wide(1'b1)
  ) u_reduce_wide (
      .clk_i   (clk),
      .value_i (wide_value),
      .result_o(wide_result)
  );

  mk_bu_reduce #(
      .Wide(1'b0)
  ) u_reduce_narrow (
      .clk_i   (clk),
      .value_i (narrow_value),
      .result_o(narrow_result)
  );

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // Output check, just after each edge
  initial begin
    edge_count = 0;
    passed = 0;
    failed = 0;
    forever begin
      @(posedge clk);
      edge_count++;
      #1;
      check_output();
    end
  end

  task automatic check_output();
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].stamp + BuStages - 1 == edge_count - 1) begin
        expect_t item;
        item = pending.pop_front();
        if (valid_out !== 1'b1) begin
          failed++;
          $display("MISMATCH: valid_o low at edge %0d", edge_count - 1);
        end else if (y_out !== item.y || side_out !== item.side) begin
          failed++;
          $display("MISMATCH: mode op %0d radix %0d at edge %0d", item.mode.op, item.mode.radix,
                   edge_count - 1);
          for (int lane = 0; lane < Lanes; lane++) begin
            if (y_out[lane] !== item.y[lane]) begin
              $display("  lane %0d: got %h, expected %h", lane, y_out[lane], item.y[lane]);
            end
          end
          if (side_out !== item.side) $display("  side differs");
        end else begin
          passed++;
        end
      end else if (valid_out !== 1'b0) begin
        failed++;
        $display("MISMATCH: unexpected valid_o at edge %0d", edge_count - 1);
      end
    end
  endtask

  function automatic logic [63:0] random_point();
    logic [63:0] value;
    unique case ($urandom_range(
        0, 9
    ))
      0: value = 64'($urandom_range(0, 3));
      1: value = P - 64'($urandom_range(1, 4));
      2: value = {32'hFFFF_FFFF, $urandom} % P;
      3: value = 64'(1) << $urandom_range(0, 63);
      default: value = {$urandom, $urandom};
    endcase
    if (value >= P) value = value - P;
    return value;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int lane = 0; lane < Lanes; lane++) word[lane] = random_point();
    return word;
  endfunction

  function automatic word_t fill(logic [63:0] value);
    word_t word;
    for (int lane = 0; lane < Lanes; lane++) word[lane] = value;
    return word;
  endfunction

  // Drive one word for the coming edge, or an idle cycle when kind is 0
  task automatic drive(int kind, bu_mode_t word_mode, word_t word);
    expect_t item;
    @(negedge clk);
    rd_valid = (kind == 1);
    ld_valid = (kind == 2);
    rd_data = (kind == 1) ? word : random_word();
    ld_data = (kind == 2) ? word : random_word();
    mode = word_mode;
    side = random_word();
    if (kind != 0) begin
      item.stamp = edge_count;
      item.y = butterfly(word, word_mode);
      item.side = side;
      item.mode = word_mode;
      pending.push_back(item);
    end
  endtask

  // 32-bit words that put the folded sums next to 0, p and 2p
  function automatic logic [31:0] random_limb();
    unique case ($urandom_range(
        0, 9
    ))
      0: return 32'($urandom_range(0, 5));
      1: return 32'hFFFF_FFFF - 32'($urandom_range(0, 5));
      2: return 32'h8000_0000 - 32'($urandom_range(0, 1));
      3: return 32'hFFFF_0000;
      4: return 32'h0000_FFFF;
      5: return 32'hBFFF_FFFF;
      6: return 32'hC000_0000;
      default: return $urandom;
    endcase
  endfunction

  // Values go in after the falling edge and come out ReduceLatency rising edges later
  task automatic check_reductions();
    logic [191:0] value;
    for (int count = 0; count < ReduceValues + ReduceLatency; count++) begin
      @(negedge clk);
      if (count >= ReduceLatency) begin
        if (wide_result !== wide_expect[0] || narrow_result !== narrow_expect[0]) begin
          reduce_failed++;
          $display("MISMATCH: reduction %0d: wide %h, expected %h, narrow %h, expected %h",
                   count - ReduceLatency, wide_result, wide_expect[0], narrow_result,
                   narrow_expect[0]);
        end else begin
          reduce_passed++;
        end
        void'(wide_expect.pop_front());
        void'(narrow_expect.pop_front());
      end
      for (int limb = 0; limb < 6; limb++) value[limb*32+:32] = random_limb();
      // The largest folded sum that a search over the wide build found, 2p - 1
      if (count == 7) value = 192'hC000_0000_0000_0000_0000_0000_BFFF_FFFF_FFFF_FFFF_FFFF_FFFF;
      if (count == 8) value = '1;
      if (count == 9) value = '0;
      wide_value   = value;
      narrow_value = value[95:0];
      wide_expect.push_back(point_t'(value % {128'd0, P}));
      narrow_expect.push_back(point_t'(value[95:0] % {32'd0, P}));
    end
    reduce_done = 1'b1;
  endtask

  always @(posedge clk) begin
    if (u_reduce_wide.difference[1][ReduceSignBit]) wide_above_p++;
    if (u_reduce_narrow.difference[1][ReduceSignBit]) narrow_above_p++;
  end

  // Load words take bypass and, for the cross passes, both butterflies at radix 2 and 4 and
  // the forward one at radix 8
  task automatic drive_all_modes(word_t word);
    foreach (all_modes[index]) drive(1, all_modes[index], word);
    drive(2, '{op: BuBypass, radix: Radix16}, word);
    for (int radix = 0; radix < 2; radix++) begin
      drive(2, '{op: BuForward, radix: radix_e'(radix)}, word);
      drive(2, '{op: BuInverse, radix: radix_e'(radix)}, word);
    end
    drive(2, '{op: BuForward, radix: Radix8}, word);
  endtask

  initial begin
    int unsigned seed;
    word_t word;
    bu_mode_t random_mode;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    all_modes.push_back('{op: BuBypass, radix: Radix16});
    for (int radix = 0; radix < 4; radix++) begin
      all_modes.push_back('{op: BuForward, radix: radix_e'(radix)});
      all_modes.push_back('{op: BuInverse, radix: radix_e'(radix)});
    end

    reduce_passed  = 0;
    reduce_failed  = 0;
    wide_above_p   = 0;
    narrow_above_p = 0;
    fork
      check_reductions();
    join_none

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) drive(0, '0, '0);

    // Uniform words
    drive_all_modes(fill(64'd0));
    drive_all_modes(fill(64'd1));
    drive_all_modes(fill(P - 64'd1));
    drive_all_modes(fill(64'hFFFF_FFFF_0000_0000));
    drive_all_modes(fill(64'h0000_0000_FFFF_FFFF));
    drive_all_modes(fill(64'h8000_0000_0000_0000));

    // X0 lands on p: (p-1) + 1
    word = '0;
    word[0] = P - 64'd1;
    word[1] = 64'd1;
    drive_all_modes(word);

    // X0 lands on 2^64 - 1: (p-1) + (2^32-1)
    word[1] = 64'h0000_0000_FFFF_FFFF;
    drive_all_modes(word);

    // X0 lands on 2^64: (p-1) + 2^32
    word[1] = 64'h0000_0001_0000_0000;
    drive_all_modes(word);

    // X0 lands on p with all sixteen terms: fifteen of (p-1)/16 rounded down plus the rest
    word = fill((P - 64'd1) >> 4);
    word[15] = P - 64'd15 * ((P - 64'd1) >> 4);
    drive_all_modes(word);

    // X0 lands on 2^64 - 1 with all sixteen terms: fifteen 2^60 plus 2^60 - 1
    word = fill(64'h1000_0000_0000_0000);
    word[15] = 64'h0FFF_FFFF_FFFF_FFFF;
    drive_all_modes(word);

    // Shift output 1 of radix 16 is x0 + x4 * 2^48 = 2^96 - 1
    word = '0;
    word[0] = 64'h0000_FFFF_FFFF_FFFF;
    word[4] = 64'h0000_FFFF_FFFF_FFFF;
    drive_all_modes(word);

    // Radix-4 shift output 1 of group 0 is x0 + x1 * 2^48 = 2^96 - 1
    word = '0;
    word[0] = 64'h0000_FFFF_FFFF_FFFF;
    word[1] = 64'h0000_FFFF_FFFF_FFFF;
    drive_all_modes(word);

    // Shift output 1 of radix 16 is sum of 0xFFF * 2^(12n) = 2^192 - 1, which is zero mod p
    drive_all_modes(fill(64'h0000_0000_0000_0FFF));

    // Shift output 8 of radix 16 sums the even inputs at weight one: (p-1) + 1 = p
    word = '0;
    word[0] = P - 64'd1;
    word[2] = 64'd1;
    drive_all_modes(word);

    // Single impulses in every lane
    for (int lane = 0; lane < Lanes; lane++) begin
      word = '0;
      word[lane] = 64'd1;
      drive_all_modes(word);
      word[lane] = P - 64'd1;
      drive_all_modes(word);
    end

    // Random words, a new mode every cycle, some idle cycles
    for (int count = 0; count < RandomWords; count++) begin
      int kind;
      random_mode = all_modes[$urandom_range(0, all_modes.size()-1)];
      kind = ($urandom_range(0, 9) == 0) ? 0 : 1;
      if (kind == 1 && random_mode.op == BuBypass && $urandom_range(0, 1) == 1) kind = 2;
      if (kind == 1 && (random_mode.radix inside {Radix2, Radix4} ||
                        (random_mode.op == BuForward && random_mode.radix == Radix8)) &&
          $urandom_range(0, 2) == 0) begin
        kind = 2;
      end
      if (kind == 0) begin
        random_mode = bu_mode_t'($urandom_range(0, 15));
      end
      drive(kind, random_mode, random_word());
    end

    // Reset in the middle of a stream drops the words in flight
    repeat (3) drive(1, '{op: BuForward, radix: Radix16}, random_word());
    @(negedge clk);
    rd_valid = 1'b0;
    rst_n = 1'b0;
    pending.delete();
    @(negedge clk);
    rst_n = 1'b1;
    for (int count = 0; count < 64; count++) begin
      drive(1, all_modes[count%all_modes.size()], random_word());
    end

    drive(0, '0, '0);
    repeat (BuStages + 2) @(negedge clk);
    if (pending.size() != 0) begin
      failed += pending.size();
      $display("MISMATCH: %0d words never came out", pending.size());
    end
    wait (reduce_done);
    // Each build must have taken both sides of the subtraction of p
    if (wide_above_p == 0 || narrow_above_p == 0 || wide_above_p >= ReduceValues ||
        narrow_above_p >= ReduceValues) begin
      reduce_failed++;
      $display("MISMATCH: reductions at or above p: wide %0d, narrow %0d of %0d", wide_above_p,
               narrow_above_p, ReduceValues);
    end
    $display("bu: %0d passed, %0d failed; reductions: %0d passed, %0d failed", passed, failed,
             reduce_passed, reduce_failed);
    if (failed != 0 || reduce_failed != 0) $fatal(1, "bu: test failed");
    $finish;
  end

endmodule
