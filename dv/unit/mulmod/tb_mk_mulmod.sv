// Unit testbench of the lane multiplier

`include "mk_assert.svh"

// Stimulus and checks run between edges with blocking assignments
/* verilator lint_off BLKSEQ */
// The reference model keeps only the low bits of its wide intermediates
/* verilator lint_off UNUSEDSIGNAL */

module tb_mk_mulmod;

  import mk_pkg::*;

  localparam int unsigned RandomProducts = 200000;
  localparam int unsigned Seed = 32'h4d4d_0001;
  localparam int unsigned Specials = 12;

  typedef struct {
    point_t expected;
    longint unsigned cycle;
  } expect_t;

  logic    clk;
  logic    rst_n;
  logic    valid_in;
  mm_sel_e sel;
  point_t  a;
  point_t  factor;
  point_t  partner;
  point_t  delayed;
  logic    valid_out;
  point_t  product;

  longint unsigned cycle;
  int unsigned passed;
  int unsigned seed;
  int unsigned failed;
  expect_t expect_queue[$];
  point_t special[Specials];

  mk_mulmod dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .sel_i(sel),
      .a_i(a),
      .factor_i(factor),
      .partner_i(partner),
      .delayed_i(delayed),
      .valid_o(valid_out),
      .p_o(product)
  );

  // Reference arithmetic
  function automatic point_t ref_mul(input point_t x, input point_t y);
    logic [127:0] wide;
    wide = (128'(x) * 128'(y)) % 128'(Modulus);
    return point_t'(wide);
  endfunction

  function automatic point_t ref_pow(input point_t x, input logic [63:0] e);
    point_t result = 64'd1;
    point_t base = x;
    for (int i = 0; i < 64; i++) begin
      if (e[i]) result = ref_mul(result, base);
      base = ref_mul(base, base);
    end
    return result;
  endfunction

  function automatic point_t random_point();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    while (value >= Modulus) value = {$urandom(), $urandom()};
    return value;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Output checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (valid_out) begin
        expect_t head;
        if (expect_queue.size() == 0) begin
          $error("unexpected output %h", product);
          failed++;
        end else begin
          head = expect_queue.pop_front();
          if (cycle - head.cycle != 64'(MulModStages)) begin
            $error("latency %0d, expected %0d", cycle - head.cycle, MulModStages);
            failed++;
          end else if (product !== head.expected) begin
            $error("product %h, expected %h", product, head.expected);
            failed++;
          end else begin
            passed++;
          end
        end
      end
    end
  end

  // One operation driven in the current cycle, recorded at the next edge
  task automatic issue(input point_t x, input point_t y, input mm_sel_e which);
    point_t operand;
    a = x;
    sel = which;
    factor = random_point();
    partner = random_point();
    delayed = random_point();
    unique case (which)
      MmFactor: factor = y;
      MmPartner: partner = y;
      MmDelayed: delayed = y;
      MmOne: ;
    endcase
    operand  = (which == MmOne) ? 64'd1 : y;
    valid_in = 1'b1;
    @(posedge clk);
    expect_queue.push_back('{expected: ref_mul(x, operand), cycle: cycle});
    #1;
    valid_in = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    valid_in = 1'b0;
    a = 'x;
    factor = 'x;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  initial begin
    mm_sel_e sels[4];
    point_t x;
    point_t y;
    point_t target;
    point_t offset;
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sels = '{MmFactor, MmOne, MmPartner, MmDelayed};
    special = '{
        64'd0,
        64'd1,
        64'd2,
        Modulus - 1,
        Modulus - 2,
        64'hFFFF_FFFF_0000_0000,
        64'h0000_0001_0000_0000,
        64'h8000_0000_0000_0000,
        64'h0000_0000_FFFF_FFFF,
        64'hFFFF_FFFE_FFFF_FFFF,
        64'h7FFF_FFFF_8000_0000,
        64'h0000_FFFF_FFFF_0000
    };
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    valid_in = 1'b0;
    sel = MmFactor;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Corner operands, every pair, every select
    foreach (sels[s]) begin
      foreach (special[i]) begin
        foreach (special[j]) begin
          issue(special[i], special[j], sels[s]);
        end
      end
    end
    idle(3);

    // Products that land close to 0 and p
    for (int n = 0; n < 2000; n++) begin
      x = random_point();
      if (x == 0) x = 1;
      offset = 64'(n % 7);
      target = (n[0] == 1'b0) ? Modulus - 1 - offset : offset;
      y = ref_mul(target, ref_pow(x, Modulus - 2));
      issue(x, y, sels[n%4]);
    end

    // Random operands, back-to-back with occasional gaps
    for (int n = 0; n < RandomProducts; n++) begin
      issue(random_point(), random_point(), sels[$urandom_range(3)]);
      if ($urandom_range(15) == 0) idle($urandom_range(3));
    end
    idle(MulModStages + 2);

    if (expect_queue.size() != 0) begin
      $error("%0d products never came out", expect_queue.size());
      failed++;
    end
    $display("mulmod: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mulmod test failed");
    $finish;
  end

endmodule
