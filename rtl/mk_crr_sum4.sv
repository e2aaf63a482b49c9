// Two-stage sum of four operands spaced by a runtime digit width

`include "mk_assert.svh"

// Computes x0 + x1*2^(s*b) + x2*2^(2*s*b) + x3*2^(3*s*b) for the job's digit
// width b. The first stage shifts the operands, compresses them to two rows
// and adds the rows in 32-bit chunks. The second stage resolves the chunk
// carries with a Kogge-Stone prefix and increments the chunks that take one.
module mk_crr_sum4
  import mk_pkg::*;
#(
    parameter int unsigned InWidth = 64,
    parameter int unsigned OutWidth = 160,
    parameter int unsigned Step = 1
) (
    input  logic                                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    valid_i,
    input  digit_bits_t                             digit_shift_i,
    input  logic        [         3:0][InWidth-1:0] operand_i,
    output logic                                    valid_o,
    output logic        [OutWidth-1:0]              sum_o
);

  localparam int unsigned Operands = 4;
  localparam int unsigned ChunkWidth = 32;
  localparam int unsigned Chunks = OutWidth / ChunkWidth;
  localparam int unsigned ShiftBits = 5;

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
    for (int m = 0; m < int'(Operands); m++) begin
      aligned[m] = row_t'(operand_i[m]) << (m * int'(Step) * int'(MinDigitBits));
      for (int i = 0; i < int'(ShiftBits); i++) begin
        if (digit_shift_i[i]) begin
          aligned[m] = aligned[m] << (m * int'(Step) * (1 << i));
        end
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

  // Chunk sums
  row_t         partial;
  chunk_flags_t partial_generate;

  always_comb begin
    for (int j = 0; j < int'(Chunks); j++) begin
      {partial_generate[j], partial[j*ChunkWidth+:ChunkWidth]} =
          {1'b0, sum_second[j*ChunkWidth+:ChunkWidth]}
          + {1'b0, carry_second[j*ChunkWidth+:ChunkWidth]};
    end
  end

  logic         partial_valid_q;
  row_t         partial_q;
  chunk_flags_t partial_generate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      partial_q          <= partial;
      partial_generate_q <= partial_generate;
    end
  end

  // Chunk carries
  chunk_flags_t partial_propagate;
  chunk_flags_t carry_in;
  row_t         total;

  always_comb begin
    for (int j = 0; j < int'(Chunks); j++) begin
      partial_propagate[j] = &partial_q[j*ChunkWidth+:ChunkWidth];
    end
    carry_in = chunk_carries(partial_generate_q, partial_propagate);
    for (int j = 0; j < int'(Chunks); j++) begin
      total[j*ChunkWidth+:ChunkWidth] = partial_q[j*ChunkWidth+:ChunkWidth]
                                      + ChunkWidth'(carry_in[j]);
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

endmodule
