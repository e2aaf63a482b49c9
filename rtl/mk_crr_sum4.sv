// Two-stage sum of four operands spaced by a runtime digit width

`include "mk_assert.svh"

// Computes x0 + x1*2^(s*b) + x2*2^(2*s*b) + x3*2^(3*s*b) for the job's digit
// width b. The first stage aligns the operands with a one-hot select of b,
// registered by the owner at job start, and compresses them to two rows. The
// second stage adds the rows in 16-bit chunks with and without a carry in,
// resolves the chunk carries with a Kogge-Stone prefix and picks each chunk.
module mk_crr_sum4
  import mk_pkg::*;
#(
    parameter int unsigned InWidth = 64,
    parameter int unsigned OutWidth = 160,
    parameter int unsigned Step = 1,
    localparam int unsigned ShiftChoices = MaxDigitBits - MinDigitBits + 1,
    localparam int unsigned Operands = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  logic [ShiftChoices-1:0]              shift_select_i,
    input  logic [    Operands-1:0][InWidth-1:0] operand_i,
    output logic                                 valid_o,
    output logic [    OutWidth-1:0]              sum_o
);

  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned Chunks = OutWidth / ChunkWidth;

  typedef logic [OutWidth-1:0] row_t;
  typedef logic [Chunks-1:0] chunk_flags_t;

  // Carry into every chunk from chunk generate and propagate flags
  function automatic chunk_flags_t chunk_carries(input chunk_flags_t generate_in,
                                                 input chunk_flags_t propagate_in);
    chunk_flags_t gen;
    chunk_flags_t prop;
    chunk_flags_t gen_next;
    chunk_flags_t prop_next;
    gen  = generate_in;
    prop = propagate_in;
    for (int distance = 1; distance < int'(Chunks); distance = distance * 2) begin
      for (int j = 0; j < int'(Chunks); j++) begin
        if (j >= distance) begin
          gen_next[j]  = gen[j] | (prop[j] & gen[j-distance]);
          prop_next[j] = prop[j] & prop[j-distance];
        end else begin
          gen_next[j]  = gen[j];
          prop_next[j] = prop[j];
        end
      end
      gen  = gen_next;
      prop = prop_next;
    end
    return {gen[Chunks-2:0], 1'b0};
  endfunction

  // Operand alignment
  row_t [Operands-1:0] aligned;

  always_comb begin
    aligned[0] = row_t'(operand_i[0]);
    for (int m = 1; m < int'(Operands); m++) begin
      aligned[m] = '0;
      for (int shift = 0; shift < int'(ShiftChoices); shift++) begin
        aligned[m] |= {OutWidth{shift_select_i[shift]}} &
            (row_t'(operand_i[m]) << (m * int'(Step) * (int'(MinDigitBits) + shift)));
      end
    end
  end

  // 4:2 compression
  row_t sum_first;
  row_t carry_first;
  row_t sum_second;
  row_t carry_second;

  always_comb begin
    sum_first = aligned[0] ^ aligned[1] ^ aligned[2];
    carry_first = ((aligned[0] & aligned[1]) | (aligned[0] & aligned[2])
                 | (aligned[1] & aligned[2])) << 1;
    sum_second = sum_first ^ carry_first ^ aligned[3];
    carry_second = ((sum_first & carry_first) | (sum_first & aligned[3])
                  | (carry_first & aligned[3])) << 1;
  end

  logic partial_valid_q;
  row_t sum_q;
  row_t carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sum_q   <= sum_second;
      carry_q <= carry_second;
    end
  end

  // Chunk sums with a carry in of zero and of one
  row_t         chunk_plain;
  row_t         chunk_plus;
  chunk_flags_t chunk_generate;
  chunk_flags_t chunk_propagate;

  always_comb begin
    for (int j = 0; j < int'(Chunks); j++) begin
      {chunk_generate[j], chunk_plain[j*ChunkWidth+:ChunkWidth]} =
          {1'b0, sum_q[j*ChunkWidth+:ChunkWidth]} + {1'b0, carry_q[j*ChunkWidth+:ChunkWidth]};
      {chunk_propagate[j], chunk_plus[j*ChunkWidth+:ChunkWidth]} =
          {1'b0, sum_q[j*ChunkWidth+:ChunkWidth]} + {1'b0, carry_q[j*ChunkWidth+:ChunkWidth]}
          + (ChunkWidth + 1)'(1);
    end
  end

  // Chunk carries
  // The carry out with a carry in of one stands for propagate, because it
  // already covers the chunks that generate.
  chunk_flags_t carry_in;
  row_t         total;

  always_comb begin
    carry_in = chunk_carries(chunk_generate, chunk_propagate);
    for (int j = 0; j < int'(Chunks); j++) begin
      total[j*ChunkWidth+:ChunkWidth] = carry_in[j] ? chunk_plus[j*ChunkWidth+:ChunkWidth]
                                                    : chunk_plain[j*ChunkWidth+:ChunkWidth];
    end
  end

  logic total_valid_q;
  row_t total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (partial_valid_q) begin
      total_q <= total;
    end
  end

  assign valid_o = total_valid_q;
  assign sum_o   = total_q;

  `MK_ASSERT_INIT(WholeChunks, OutWidth % ChunkWidth == 0 && Chunks > 1)
  `MK_ASSERT_INIT(OperandsFit, InWidth + 3 * Step * MaxDigitBits <= OutWidth)
  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(ShiftOneHot, valid_i |-> $onehot(shift_select_i), clk_i, rst_ni)

endmodule
