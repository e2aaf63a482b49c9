// Pipelined modular multiplier for one lane

`include "mk_assert.svh"

// The assertion macros sample the reset in disable iff, which is not a sync use
/* verilator lint_off SYNCASYNCNET */

// The 64x64 product is built from sixteen 16x16 tiles, which are laid out as
// seven non-overlapping rows and compressed to two rows with carry-save adders.
// Two more cycles resolve the carries, and the last three reduce the 128-bit
// product with 2^64 = 2^32 - 1 and 2^96 = -1 (mod p) and make it canonical.
module mk_mulmod
  import mk_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  mm_sel_e sel_i,
    input  point_t  a_i,
    input  point_t  factor_i,
    input  point_t  partner_i,
    input  point_t  delayed_i,
    output logic    valid_o,
    output point_t  p_o
);

  localparam int unsigned TileWidth = 16;
  localparam int unsigned Tiles = PointWidth / TileWidth;
  localparam int unsigned TileProductWidth = 2 * TileWidth;
  localparam int unsigned ProductWidth = 2 * PointWidth;
  localparam int unsigned Rows = 7;
  localparam int unsigned EvenRows = 3;
  localparam int unsigned LimbWidth = PointWidth / 2;
  localparam int unsigned WideWidth = PointWidth + 3;
  localparam point_t Epsilon = 64'h0000_0000_FFFF_FFFF;

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [WideWidth-1:0] wide_t;

  function automatic product_t csa_sum(input product_t x, input product_t y, input product_t z);
    return x ^ y ^ z;
  endfunction

  function automatic product_t csa_carry(input product_t x, input product_t y, input product_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  logic [MulModStages-1:0] valid_q;

  // Stage 1: operand select and tile products
  point_t operand;
  logic [Tiles-1:0][Tiles-1:0][TileProductWidth-1:0] tile_d, tile_q;

  always_comb begin
    case (sel_i)
      MmOne: operand = point_t'(1);
      MmPartner: operand = partner_i;
      MmDelayed: operand = delayed_i;
      default: operand = factor_i;
    endcase
  end

  always_comb begin
    for (int i = 0; i < Tiles; i++) begin
      for (int j = 0; j < Tiles; j++) begin
        tile_d[i][j] = a_i[i*TileWidth+:TileWidth] * operand[j*TileWidth+:TileWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tile_q <= tile_d;
    end
  end

  // Stage 2: row placement and 7:2 compression
  product_t [Rows-1:0] row;
  product_t sum_l1a, carry_l1a, sum_l1b, carry_l1b;
  product_t sum_l2, carry_l2, sum_l3, carry_l3;
  product_t sum_d, carry_d, sum_q, carry_q;

  // Tiles on one anti-diagonal i + j share a weight. Even diagonals fill rows
  // 0..2 and odd diagonals rows 3..6, one tile per row and diagonal.
  always_comb begin
    int diagonal;
    int slot;
    row = '0;
    for (int i = 0; i < Tiles; i++) begin
      for (int j = 0; j < Tiles; j++) begin
        diagonal = i + j;
        slot = (diagonal < Tiles) ? i : i - (diagonal - Tiles + 1);
        if (diagonal[0]) begin
          row[EvenRows+slot][diagonal*TileWidth+:TileProductWidth] = tile_q[i][j];
        end else begin
          row[slot][diagonal*TileWidth+:TileProductWidth] = tile_q[i][j];
        end
      end
    end
  end

  always_comb begin
    sum_l1a   = csa_sum(row[0], row[1], row[2]);
    carry_l1a = csa_carry(row[0], row[1], row[2]);
    sum_l1b   = csa_sum(row[3], row[4], row[5]);
    carry_l1b = csa_carry(row[3], row[4], row[5]);
    sum_l2    = csa_sum(sum_l1a, carry_l1a, sum_l1b);
    carry_l2  = csa_carry(sum_l1a, carry_l1a, sum_l1b);
    sum_l3    = csa_sum(sum_l2, carry_l2, carry_l1b);
    carry_l3  = csa_carry(sum_l2, carry_l2, carry_l1b);
    sum_d     = csa_sum(sum_l3, carry_l3, row[6]);
    carry_d   = csa_carry(sum_l3, carry_l3, row[6]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sum_q   <= sum_d;
      carry_q <= carry_d;
    end
  end

  // Stage 3: half-width additions
  logic [PointWidth:0] low_sum_q;
  point_t high_sum_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      low_sum_q  <= {1'b0, sum_q[PointWidth-1:0]} + {1'b0, carry_q[PointWidth-1:0]};
      high_sum_q <= sum_q[ProductWidth-1:PointWidth] + carry_q[ProductWidth-1:PointWidth];
    end
  end

  // Stage 4: carry into the high half
  product_t product_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      product_q <= {high_sum_q + point_t'(low_sum_q[PointWidth]), low_sum_q[PointWidth-1:0]};
    end
  end

  // Stage 5: low half minus x3, and x2 * (2^32 - 1)
  logic [LimbWidth-1:0] limb2, limb3;
  logic [PointWidth:0] low_diff_q;
  point_t fold_q;

  assign limb2 = product_q[2*PointWidth-LimbWidth-1:PointWidth];
  assign limb3 = product_q[ProductWidth-1:ProductWidth-LimbWidth];

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low_diff_q <= {1'b0, product_q[PointWidth-1:0]} - (PointWidth + 1)'(limb3);
      fold_q <= {limb2, LimbWidth'(0)} - point_t'(limb2);
    end
  end

  // Stage 6: signed sum in (-2^32, 2^65 - 2^33]
  wide_t reduced_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      reduced_q <= {{2{low_diff_q[PointWidth]}}, low_diff_q} + wide_t'(fold_q);
    end
  end

  // Stage 7: canonical result
  point_t reduced_low, plus_epsilon, minus_epsilon, result, p_q;

  assign reduced_low   = reduced_q[PointWidth-1:0];
  assign plus_epsilon  = reduced_low + Epsilon;
  assign minus_epsilon = reduced_low - Epsilon;

  always_comb begin
    if (reduced_q[WideWidth-1]) begin
      result = minus_epsilon;
    end else if (reduced_q[WideWidth-2:PointWidth] != '0 || reduced_low >= Modulus) begin
      result = plus_epsilon;
    end else begin
      result = reduced_low;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      p_q <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MulModStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[MulModStages-1];
  assign p_o     = p_q;

  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(SelKnown, valid_i |-> !$isunknown(sel_i), clk_i, rst_ni)
  `MK_ASSERT(InputCanonical, valid_i |-> canonical(a_i), clk_i, rst_ni)
  `MK_ASSERT(OperandCanonical, valid_i |-> canonical(operand), clk_i, rst_ni)
  `MK_ASSERT(OutputCanonical, valid_o |-> canonical(p_o), clk_i, rst_ni)
  `MK_ASSERT(ReducedInRange, valid_q[5] |-> !reduced_q[WideWidth-1] || reduced_low > ~Epsilon,
             clk_i, rst_ni)

endmodule
