// Reference butterfly: plain sums of x_n * omega_r^(nk) mod p with the customary roots

package bu_model_pkg;
  import mk_pkg::*;

  localparam logic [63:0] P = 64'hFFFF_FFFF_0000_0001;
  localparam logic [63:0] Generator = 64'd7;

  function automatic logic [63:0] mul_mod(logic [63:0] a, logic [63:0] b);
    logic [127:0] product;
    product = {64'd0, a} * {64'd0, b};
    return 64'(product % {64'd0, P});
  endfunction

  function automatic logic [63:0] add_mod(logic [63:0] a, logic [63:0] b);
    logic [64:0] total;
    total = {1'b0, a} + {1'b0, b};
    if (total >= {1'b0, P}) total = total - {1'b0, P};
    return total[63:0];
  endfunction

  function automatic logic [63:0] pow_mod(logic [63:0] base, logic [63:0] exponent);
    logic [63:0] result = 64'd1;
    logic [63:0] square = base;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (exponent[bit_index]) result = mul_mod(result, square);
      square = mul_mod(square, square);
    end
    return result;
  endfunction

  // omega_r = 7^((p-1)/r), or its inverse omega_r^(r-1)
  function automatic logic [63:0] root(int log_radix, bit inverse);
    logic [63:0] omega;
    omega = pow_mod(Generator, (P - 64'd1) >> log_radix);
    if (inverse) omega = pow_mod(omega, (64'd1 << log_radix) - 64'd1);
    return omega;
  endfunction

  function automatic word_t butterfly(word_t x, bu_mode_t mode);
    word_t y;
    int log_radix;
    int size;
    logic [63:0] omega;
    logic [63:0] acc;
    if (mode.op == BuBypass) return x;
    log_radix = int'(mode.radix) + 1;
    size = 1 << log_radix;
    omega = root(log_radix, mode.op == BuInverse);
    for (int group = 0; group < 16 / size; group++) begin
      for (int k = 0; k < size; k++) begin
        acc = 64'd0;
        for (int n = 0; n < size; n++) begin
          acc = add_mod(acc, mul_mod(x[group*size+n], pow_mod(omega, 64'((n * k) % size))));
        end
        y[group*size+k] = acc;
      end
    end
    return y;
  endfunction

endpackage
