// Pipelined modular multiplier for one lane

`include "mk_assert.svh"

// The 64x64 product is built from sixteen 16x16 tiles. Stage 1 compresses the
// sixteen partial-product rows of every tile to a sum and a carry row and
// stops there, because a carry-propagate add per tile would not fit the cycle.
// Stage 2 lays the tile rows out as fourteen non-overlapping rows and
// compresses them to two. Stages 3 and 4 resolve the carries in 16-bit
// segments, and stages 4 to 7 reduce the 128-bit product with the butterfly's
// reduction, taken as a 192-bit value whose top 64 bits are zero.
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
  localparam int unsigned PlaceRows = 7;
  localparam int unsigned EvenRows = 3;
  localparam int unsigned Rows = 2 * PlaceRows;
  localparam int unsigned SegmentBits = 16;

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [TileProductWidth-1:0] tile_row_t;

  logic [MulModStages-1:0] valid_q;

  // Stage 1: operand select
  logic select_factor, select_one, select_partner, select_delayed;
  point_t operand;

  assign select_factor = sel_i == MmFactor;
  assign select_one = sel_i == MmOne;
  assign select_partner = sel_i == MmPartner;
  assign select_delayed = sel_i == MmDelayed;
  assign operand = ({PointWidth{select_factor}} & factor_i) |
      ({PointWidth{select_partner}} & partner_i) | ({PointWidth{select_delayed}} & delayed_i) |
      point_t'(select_one);

  // Stage 1: tiles in carry-save form
  tile_row_t [Tiles-1:0][Tiles-1:0] tile_sum_d, tile_sum_q, tile_carry_d, tile_carry_q;

  for (genvar i = 0; i < Tiles; i++) begin : g_tile_a
    for (genvar j = 0; j < Tiles; j++) begin : g_tile_b
      tile_row_t partial[TileWidth];
      tile_row_t pair[2];

      for (genvar bit_index = 0; bit_index < TileWidth; bit_index++) begin : g_partial
        logic [TileWidth-1:0] masked;
        assign masked = a_i[i*TileWidth+:TileWidth] & {TileWidth{operand[j*TileWidth+bit_index]}};
        assign partial[bit_index] = tile_row_t'(masked) << bit_index;
      end

      mk_bu_wallace #(
          .Width    (TileProductWidth),
          .NumIn    (TileWidth),
          .NumOut   (2),
          .EndAround(1'b0)
      ) u_tree (
          .operand_i(partial),
          .result_o (pair)
      );

      assign tile_sum_d[i][j]   = pair[0];
      assign tile_carry_d[i][j] = pair[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tile_sum_q   <= tile_sum_d;
      tile_carry_q <= tile_carry_d;
    end
  end

  // Stage 2: row placement and 14:2 compression
  product_t row[Rows];
  product_t pair_d[2];
  product_t sum_q, carry_q;

  // Tiles on one anti-diagonal i + j share a weight. Even diagonals fill
  // placement rows 0..2 and odd diagonals rows 3..6, one tile per row and
  // diagonal. Sums and carries take separate copies of that layout.
  always_comb begin
    int diagonal;
    int slot;
    for (int index = 0; index < Rows; index++) begin
      row[index] = '0;
    end
    for (int i = 0; i < Tiles; i++) begin
      for (int j = 0; j < Tiles; j++) begin
        diagonal = i + j;
        slot = (diagonal < Tiles) ? i : i - (diagonal - Tiles + 1);
        if (diagonal[0]) begin
          slot = slot + EvenRows;
        end
        row[slot][diagonal*TileWidth+:TileProductWidth] = tile_sum_q[i][j];
        row[PlaceRows+slot][diagonal*TileWidth+:TileProductWidth] = tile_carry_q[i][j];
      end
    end
  end

  mk_bu_wallace #(
      .Width    (ProductWidth),
      .NumIn    (Rows),
      .NumOut   (2),
      .EndAround(1'b0)
  ) u_tree (
      .operand_i(row),
      .result_o (pair_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sum_q   <= pair_d[0];
      carry_q <= pair_d[1];
    end
  end

  // Stages 3 and 4: segmented carry-propagate add of the product
  product_t product;

  mk_bu_adder #(
      .Width      (ProductWidth),
      .SegmentBits(SegmentBits),
      .EndAround  (1'b0)
  ) u_adder (
      .clk_i(clk_i),
      .a_i  (sum_q),
      .b_i  (carry_q),
      .sum_o(product)
  );

  // Stages 4 to 7: the butterfly's reduction, whose two top words are zero here
  mk_bu_reduce #(
      .Wide(1'b1)
  ) u_reduce (
      .clk_i   (clk_i),
      .value_i ({PointWidth'(0), product}),
      .result_o(p_o)
  );

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MulModStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[MulModStages-1];

  `MK_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `MK_ASSERT(SelKnown, valid_i |-> !$isunknown(sel_i), clk_i, rst_ni)
  `MK_ASSERT(InputCanonical, valid_i |-> canonical(a_i), clk_i, rst_ni)
  `MK_ASSERT(OperandCanonical, valid_i |-> canonical(operand), clk_i, rst_ni)
  `MK_ASSERT(SelectOneHot, valid_i |-> $onehot({select_factor, select_one, select_partner,
                                                select_delayed}), clk_i, rst_ni)
  `MK_ASSERT(OutputCanonical, valid_o |-> canonical(p_o), clk_i, rst_ni)

endmodule
