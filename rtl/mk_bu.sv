`include "mk_assert.svh"

// Radix-16 butterfly of one datapath from sixteen merged-operand trees, where tree P sums
// x_n * 2^(12*n*P mod 192) and reduces it mod p. Radix r' < 16 reuses the trees: slot n of
// tree P takes x[(P & -r') + n*r'/16] when 16/r' divides n and zero otherwise, so tree P
// gives output P mod r' of butterfly P / r'. The root order, the inverse and bypass (slot 0
// alone) are then only a choice of tree per output lane. Load words may take the radix-2 and
// radix-4 butterflies too, and the forward radix-8 one, for the cross passes of large jobs.
module mk_bu
  import mk_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     rd_valid_i,
    input  word_t    rd_data_i,
    input  logic     ld_valid_i,
    input  word_t    ld_data_i,
    input  bu_mode_t mode_i,
    input  word_t    side_i,
    output logic     valid_o,
    output word_t    y_o,
    output word_t    side_o
);

  localparam int unsigned LogLanes = LaneIdxWidth;
  localparam int unsigned ModeStages = BuStages - 1;

  logic                    in_valid;
  logic     [BuStages-1:0] valid_q;
  bu_mode_t                mode_q     [ModeStages];
  word_t                   side_q     [  BuStages];
  word_t                   word_q;
  logic                    bypass_sel;
  logic     [  LogLanes:1] radix_sel;
  point_t                  slot       [     Lanes] [Lanes];
  point_t                  point      [     Lanes];
  word_t                   y_d;
  word_t                   y_q;

  assign in_valid = rd_valid_i | ld_valid_i;

  // Valid, mode and side pipelines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BuStages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    mode_q[0] <= mode_i;
    side_q[0] <= side_i;
    for (int unsigned stage = 1; stage < BuStages; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
    for (int unsigned stage = 1; stage < ModeStages; stage++) begin
      mode_q[stage] <= mode_q[stage-1];
    end
  end

  // Stage 1: input word
  always_ff @(posedge clk_i) begin
    word_q <= ld_valid_i ? ld_data_i : rd_data_i;
  end

  // Stage 2: slot selection per tree
  always_comb begin
    bypass_sel = (mode_q[0].op != BuForward) && (mode_q[0].op != BuInverse);
    for (int unsigned log_radix = 1; log_radix <= LogLanes; log_radix++) begin
      radix_sel[log_radix] = !bypass_sel && (int'(mode_q[0].radix) == log_radix - 1);
    end
  end

  always_comb begin
    int unsigned step;
    int unsigned source;
    for (int unsigned tree = 0; tree < Lanes; tree++) begin
      for (int unsigned n = 0; n < Lanes; n++) begin
        slot[tree][n] = '0;
        for (int unsigned log_radix = 1; log_radix <= LogLanes; log_radix++) begin
          step = Lanes >> log_radix;
          if ((n & (step - 1)) == 0) begin
            source = (tree & ~((1 << log_radix) - 1)) + (n >> (LogLanes - log_radix));
            slot[tree][n] |= {PointWidth{radix_sel[log_radix]}} & word_q[source];
          end
        end
        if (n == 0) begin
          slot[tree][n] |= {PointWidth{bypass_sel}} & word_q[tree];
        end
      end
    end
  end

  // Stages 2 to 7: trees and reductions
  for (genvar tree = 0; tree < Lanes; tree++) begin : g_tree
    localparam bit Wide = (tree != 0);
    localparam int unsigned Width = Wide ? ExtendedWidth : HalfExtendedWidth;
    logic [Width-1:0] sum;

    mk_bu_tree #(
        .Key(tree)
    ) u_tree (
        .clk_i (clk_i),
        .slot_i(slot[tree]),
        .sum_o (sum)
    );

    mk_bu_reduce #(
        .Wide(Wide)
    ) u_reduce (
        .clk_i   (clk_i),
        .value_i (sum),
        .result_o(point[tree])
    );
  end

  // Stage 8: output lane order
  // Tree index feeding a lane: forward steps are 13, 5, 1, 1 for radix 16, 8, 4, 2
  // (omega_16 = 2^(12*13), omega_8 = 2^(24*5)), and the inverse negates the step.
  function automatic int unsigned lane_source(int unsigned lane, bit inverse,
                                              int unsigned log_radix);
    int unsigned size = 1 << log_radix;
    int unsigned step;
    unique case (log_radix)
      4: step = 13;
      3: step = 5;
      default: step = 1;
    endcase
    if (inverse) step = size - step;
    return (lane & ~(size - 1)) + ((lane * step) & (size - 1));
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      y_d[lane] = point[lane];
      if (mode_q[ModeStages-1].op == BuForward || mode_q[ModeStages-1].op == BuInverse) begin
        for (int unsigned log_radix = 1; log_radix <= LogLanes; log_radix++) begin
          if (int'(mode_q[ModeStages-1].radix) == log_radix - 1) begin
            y_d[lane] = point[lane_source(lane, mode_q[ModeStages-1].op==BuInverse, log_radix)];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    y_q <= y_d;
  end

  assign valid_o = valid_q[BuStages-1];
  assign y_o = y_q;
  assign side_o = side_q[BuStages-1];

  `MK_ASSERT_KNOWN(ValidKnown_A, {rd_valid_i, ld_valid_i}, clk_i, rst_ni)
  `MK_ASSERT(OneValid_A, !(rd_valid_i && ld_valid_i), clk_i, rst_ni)
  `MK_ASSERT(LoadRadix_A,
             ld_valid_i |-> mode_i.op == BuBypass || mode_i.radix inside {Radix2, Radix4} ||
                 (mode_i.op == BuForward && mode_i.radix == Radix8),
             clk_i, rst_ni)
  `MK_ASSERT(ModeLegal_A, in_valid |-> mode_i.op inside {BuBypass, BuForward, BuInverse}, clk_i,
             rst_ni)

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    `MK_ASSERT(ReadCanonical_A, rd_valid_i |-> canonical(rd_data_i[lane]), clk_i, rst_ni)
    `MK_ASSERT(LoadCanonical_A, ld_valid_i |-> canonical(ld_data_i[lane]), clk_i, rst_ni)
    `MK_ASSERT(OutCanonical_A, valid_o |-> canonical(y_o[lane]), clk_i, rst_ni)
  end

endmodule
