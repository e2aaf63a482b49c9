// Two-stage sum of four operands spaced by a runtime digit width

`include "mk_assert.svh"

// Computes x0 + x1*2^(s*b) + x2*2^(2*s*b) + x3*2^(3*s*b) for the job's digit
// width b. The first stage aligns the operands with a one-hot select of b,
// registered by the owner at job start, and compresses them to two rows. The
// second stage adds the rows in 16-bit chunks with and without a carry in,
// resolves the chunk carries with a Kogge-Stone prefix and picks each chunk.
// With SplitCarry the second stage only resolves the carries within blocks of
// eight chunks, and a third stage carries between the blocks and picks.
module mk_crr_sum4
  import mk_pkg::*;
#(
    parameter int unsigned InWidth = 64,
    parameter int unsigned OutWidth = 160,
    parameter int unsigned Step = 1,
    parameter bit SplitCarry = 1'b0,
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

  logic total_valid_q;
  row_t total_q;

  if (!SplitCarry) begin : g_prefix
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
  end else begin : g_blocks
    // Carries within each block, for a block carry in of zero and of one.
    // Synthesis lays any carry logic out as a ripple once it has time, so
    // the 32 chunk carries of the group sum are cut into two stages to bound
    // that ripple.
    localparam int unsigned BlockChunks = 8;
    localparam int unsigned Blocks = Chunks / BlockChunks;

    typedef logic [Blocks-1:0] block_flags_t;

    chunk_flags_t local_generate;
    chunk_flags_t local_propagate;
    block_flags_t block_generate;
    block_flags_t block_propagate;

    always_comb begin
      logic carry_zero;
      logic carry_one;
      for (int k = 0; k < int'(Blocks); k++) begin
        carry_zero = 1'b0;
        carry_one  = 1'b1;
        for (int j = k * int'(BlockChunks); j < (k + 1) * int'(BlockChunks); j++) begin
          local_generate[j] = carry_zero;
          local_propagate[j] = carry_one;
          carry_zero = chunk_generate[j] | (chunk_propagate[j] & carry_zero);
          carry_one = chunk_generate[j] | (chunk_propagate[j] & carry_one);
        end
        block_generate[k]  = carry_zero;
        block_propagate[k] = carry_one;
      end
    end

    logic         block_valid_q;
    row_t         plain_q;
    row_t         plus_q;
    chunk_flags_t local_generate_q;
    chunk_flags_t local_propagate_q;
    block_flags_t block_generate_q;
    block_flags_t block_propagate_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_valid_q <= 1'b0;
      end else begin
        block_valid_q <= partial_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (partial_valid_q) begin
        plain_q           <= chunk_plain;
        plus_q            <= chunk_plus;
        local_generate_q  <= local_generate;
        local_propagate_q <= local_propagate;
        block_generate_q  <= block_generate;
        block_propagate_q <= block_propagate;
      end
    end

    // Carries between blocks and chunk select
    chunk_flags_t carry_in;
    row_t         total;

    always_comb begin
      logic block_carry;
      block_carry = 1'b0;
      for (int k = 0; k < int'(Blocks); k++) begin
        for (int j = k * int'(BlockChunks); j < (k + 1) * int'(BlockChunks); j++) begin
          carry_in[j] = block_carry ? local_propagate_q[j] : local_generate_q[j];
        end
        block_carry = block_carry ? block_propagate_q[k] : block_generate_q[k];
      end
      for (int j = 0; j < int'(Chunks); j++) begin
        total[j*ChunkWidth+:ChunkWidth] = carry_in[j] ? plus_q[j*ChunkWidth+:ChunkWidth]
                                                      : plain_q[j*ChunkWidth+:ChunkWidth];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        total_valid_q <= 1'b0;
      end else begin
        total_valid_q <= block_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (block_valid_q) begin
        total_q <= total;
      end
    end

    `MK_ASSERT_INIT(WholeBlocks, Chunks % BlockChunks == 0)
    // A carry with a carry in of zero is also one with a carry in of one
    `MK_ASSERT(LocalWithinPropagate,
               block_valid_q |-> (local_generate_q & ~local_propagate_q) == '0, clk_i, rst_ni)
    `MK_ASSERT(BlockWithinPropagate,
               block_valid_q |-> (block_generate_q & ~block_propagate_q) == '0, clk_i, rst_ni)
  end

  assign valid_o = total_valid_q;
  assign sum_o   = total_q;

  `MK_ASSERT_INIT(WholeChunks, OutWidth % ChunkWidth == 0 && Chunks > 1)
  `MK_ASSERT_INIT(OperandsFit, InWidth + 3 * Step * MaxDigitBits <= OutWidth)
  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(ShiftOneHot, valid_i |-> $onehot(shift_select_i), clk_i, rst_ni)

endmodule
