// Route of datapath 0 between the two scratchpads

`include "mk_assert.svh"

// The sequencer's route says which address generator drives datapath 0 and
// which scratchpad takes its writes, and it changes only while datapath 0
// holds no word. With one datapath, operand B is transformed on scratchpad 1
// by datapath 0, and in the fused pass B's word from scratchpad 1 goes
// through the butterfly while A's word from scratchpad 0 rides on the side
// path. With two, datapath 1 stays on scratchpad 1, and datapath 0 reaches
// scratchpad 1 only for the chunk loads of large jobs, while scratchpad 1's
// write port and generator 1's write count follow the route.
//
// The multiplier operands (butterfly word, partner or side word, select and
// factor) and the switcher inputs that travel with the products leave
// registers here, one cycle behind the generators' tag lines. Everything else
// is a plain select. Each group of outputs takes its own copy of the route
// register, so no copy selects more than a quarter of a word.
module mk_dp_route
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  dp_route_e [RouteCopies-1:0] route_i,
    // Address generators
    input  logic      [            1:0] rd_valid_i,
    input  spm_loc_t  [            1:0] rd_loc_i,
    input  bu_mode_t  [            1:0] bu_mode_i,
    input  mm_sel_e   [            1:0] mm_sel_i,
    input  swr_mode_t [            1:0] swr_mode_i,
    input  logic      [            1:0] swr_valid_i,
    input  word_tag_t [            1:0] swr_tag_i,
    output logic      [            1:0] wr_done_o,
    output logic      [            1:0] wb_room_o,
    input  logic      [            1:0] tl_valid_i,
    input  word_t     [            1:0] tl_data_i,
    input  logic      [            1:0] abort_i,
    // Stage twiddles
    input  logic      [            1:0] tw_req_valid_i,
    output logic      [            1:0] tw_req_ready_o,
    input  tw_req_t   [            1:0] tw_req_i,
    input  logic      [            1:0] tw_claim_i,
    input  logic      [            1:0] tw_pop_i,
    output logic                        tw_req_valid_o,
    input  logic                        tw_req_ready_i,
    output tw_req_t                     tw_req_o,
    output logic                        tw_claim_o,
    output logic                        tw_pop_o,
    // Lane factors
    input  word_t                       tw_factor_i,
    input  logic      [            1:0] tw_ld_pop_i,
    input  word_t     [            1:0] tw_ld_factor_i,
    // Scratchpads
    input  logic      [            1:0] spm_rd_valid_i,
    input  word_t     [            1:0] spm_rd_data_i,
    output logic      [            1:0] spm_wr_valid_o,
    output spm_loc_t  [            1:0] spm_wr_loc_o,
    output word_t     [            1:0] spm_wr_data_o,
    // Butterfly of datapath 0
    output logic                        bu_rd_valid_o,
    output word_t                       bu_rd_data_o,
    output logic                        bu_ld_valid_o,
    output word_t                       bu_ld_data_o,
    output bu_mode_t                    bu_mode_o,
    output word_t                       bu_side_o,
    input  logic                        bu_valid_i,
    input  word_t                       bu_y_i,
    input  word_t                       bu_side_i,
    // Butterfly output of datapath 1, the partner of a fused multiply
    input  logic                        partner_valid_i,
    input  word_t                       partner_i,
    // Lane multipliers of datapath 0
    output logic      [      Lanes-1:0] mm_valid_o,
    output word_t                       mm_a_o,
    output mm_sel_e   [      Lanes-1:0] mm_sel_o,
    output word_t                       mm_factor_o,
    output word_t                       mm_partner_o,
    output word_t                       mm_delayed_o,
    // Switcher of datapath 0
    output swr_mode_t                   swr_mode_o,
    output logic                        swr_valid_o,
    output word_tag_t                   swr_tag_o,
    output logic                        swr_rd_valid_o,
    output logic                        swr_rd_bank_o,
    output logic                        swr_flush_o,
    input  logic                        swr_room_i,
    input  logic                        swr_wr_valid_i,
    input  spm_loc_t                    swr_wr_loc_i,
    input  word_t                       swr_wr_data_i,
    // Switcher of datapath 1
    // verilator lint_off UNUSEDSIGNAL
    // The one-datapath build has no datapath 1 and ties these off
    input  logic                        swr1_room_i,
    input  logic                        swr1_wr_valid_i,
    input  spm_loc_t                    swr1_wr_loc_i,
    input  word_t                       swr1_wr_data_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned LanesPerGroup = Lanes / RouteLaneGroups;

  // Route copies of each receiver group
  localparam int unsigned CopyFactor = 0;
  localparam int unsigned CopyButterfly = CopyFactor + RouteLaneGroups;
  localparam int unsigned CopyWriteWord = CopyButterfly + RouteLaneGroups;
  localparam int unsigned CopySwitcher = CopyWriteWord + RouteLaneGroups;
  localparam int unsigned CopyTwiddle = CopySwitcher + 1;
  localparam int unsigned CopyWrite = CopyTwiddle + 1;

  // The generator in control is also the scratchpad written. The scratchpad
  // feeding the butterfly differs from it only in the fused pass.
  function automatic logic route_ctrl(dp_route_e route);
    return route == RouteSpm1;
  endfunction

  function automatic logic route_src(dp_route_e route);
    return (NumDatapaths == 1) ? (route != RouteSpm0) : (route == RouteSpm1);
  endfunction

  // Butterfly inputs
  for (genvar g = 0; g < RouteLaneGroups; g++) begin : g_butterfly
    localparam int unsigned First = g * LanesPerGroup;
    logic ctrl;
    logic src;

    assign ctrl = route_ctrl(route_i[CopyButterfly+g]);
    assign src = route_src(route_i[CopyButterfly+g]);

    assign bu_rd_data_o[First+:LanesPerGroup] = spm_rd_data_i[src][First+:LanesPerGroup];
    assign bu_ld_data_o[First+:LanesPerGroup] = tl_data_i[ctrl][First+:LanesPerGroup];

    if (g == 0) begin : g_controls
      assign bu_rd_valid_o = spm_rd_valid_i[src];
      assign bu_ld_valid_o = tl_valid_i[ctrl];
      assign bu_mode_o     = bu_mode_i[ctrl];
    end
  end

  if (NumDatapaths == 1) begin : g_side_one
    assign bu_side_o = spm_rd_data_i[0];
  end else begin : g_side_two
    // No fused pass, so the side path stays unused
    assign bu_side_o = '0;
  end

  // Multiplier operands
  // The load-twist channel is popped exactly when its factor is taken, so the
  // factor register loads in the pop cycle along with the butterfly word.
  word_t mm_factor_d;
  mm_sel_e [Lanes-1:0] mm_sel_d;

  for (genvar g = 0; g < RouteLaneGroups; g++) begin : g_factor
    localparam int unsigned First = g * LanesPerGroup;
    logic ctrl;

    assign ctrl = route_ctrl(route_i[CopyFactor+g]);
    assign mm_factor_d[First+:LanesPerGroup] = tw_ld_pop_i[ctrl] ?
        tw_ld_factor_i[ctrl][First+:LanesPerGroup] : tw_factor_i[First+:LanesPerGroup];
    for (genvar l = First; l < First + LanesPerGroup; l++) begin : g_lane
      assign mm_sel_d[l] = mm_sel_i[ctrl];
    end
  end

  // One valid and one select flop per lane, so no flop drives all sixteen
  (* keep *) logic [Lanes-1:0] mm_valid_q;
  (* keep *) mm_sel_e [Lanes-1:0] mm_sel_q;
  word_t mm_a_q;
  word_t mm_factor_q;
  word_t mm_partner_q;
  word_t mm_delayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mm_valid_q <= '0;
      for (int l = 0; l < Lanes; l++) begin
        mm_sel_q[l] <= MmOne;
      end
    end else begin
      mm_valid_q <= {Lanes{bu_valid_i}};
      mm_sel_q   <= mm_sel_d;
    end
  end

  always_ff @(posedge clk_i) begin
    mm_a_q       <= bu_y_i;
    mm_factor_q  <= mm_factor_d;
    mm_partner_q <= partner_i;
    mm_delayed_q <= bu_side_i;
  end

  assign mm_valid_o   = mm_valid_q;
  assign mm_a_o       = mm_a_q;
  assign mm_sel_o     = mm_sel_q;
  assign mm_factor_o  = mm_factor_q;
  assign mm_partner_o = mm_partner_q;
  assign mm_delayed_o = mm_delayed_q;

  // Switcher
  // Mode, tag, valid and flush take the same register as the products they
  // meet. The read valid and bank stay a plain select, because the switcher
  // picks its next write against the bank read in the same cycle.
  logic swr_ctrl;
  swr_mode_t swr_mode_q;
  logic swr_valid_q;
  word_tag_t swr_tag_q;
  logic swr_flush_q;

  assign swr_ctrl = route_ctrl(route_i[CopySwitcher]);
  assign swr_rd_valid_o = rd_valid_i[swr_ctrl];
  assign swr_rd_bank_o = rd_loc_i[swr_ctrl].bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swr_mode_q  <= '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
      swr_valid_q <= 1'b0;
      swr_tag_q   <= '0;
      swr_flush_q <= 1'b0;
    end else begin
      swr_mode_q  <= swr_mode_i[swr_ctrl];
      swr_valid_q <= swr_valid_i[swr_ctrl];
      swr_tag_q   <= swr_tag_i[swr_ctrl];
      swr_flush_q <= abort_i[swr_ctrl];
    end
  end

  assign swr_mode_o  = swr_mode_q;
  assign swr_valid_o = swr_valid_q;
  assign swr_tag_o   = swr_tag_q;
  assign swr_flush_o = swr_flush_q;

  // Twiddles
  logic tw_ctrl;

  assign tw_ctrl        = route_ctrl(route_i[CopyTwiddle]);
  assign tw_req_valid_o = tw_req_valid_i[tw_ctrl];
  assign tw_req_o       = tw_req_i[tw_ctrl];
  assign tw_claim_o     = tw_claim_i[tw_ctrl];
  assign tw_pop_o       = tw_pop_i[tw_ctrl];

  always_comb begin
    tw_req_ready_o          = '0;
    tw_req_ready_o[tw_ctrl] = tw_req_ready_i;
  end

  // Writes
  if (NumDatapaths == 1) begin : g_write_one
    logic ctrl;
    logic unused_copies;

    assign ctrl = route_ctrl(route_i[CopyWrite]);
    // Both scratchpads take the one write word, so its copies are spare
    assign unused_copies = ^route_i[CopyWriteWord+:RouteLaneGroups];

    always_comb begin
      spm_wr_valid_o       = '0;
      wr_done_o            = '0;
      spm_wr_valid_o[ctrl] = swr_wr_valid_i;
      wr_done_o[ctrl]      = swr_wr_valid_i;
    end

    // Both generators wait on the one switcher, which keeps the fused pass in lockstep
    assign wb_room_o     = {2{swr_room_i}};

    assign spm_wr_loc_o  = {2{swr_wr_loc_i}};
    assign spm_wr_data_o = {2{swr_wr_data_i}};
  end else begin : g_write_two
    logic ctrl;

    assign ctrl              = route_ctrl(route_i[CopyWrite]);

    // Scratchpad 1 takes datapath 0's writes only on RouteSpm1
    assign spm_wr_valid_o[0] = swr_wr_valid_i && !ctrl;
    assign spm_wr_loc_o[0]   = swr_wr_loc_i;
    assign spm_wr_data_o[0]  = swr_wr_data_i;
    assign spm_wr_valid_o[1] = ctrl ? swr_wr_valid_i : swr1_wr_valid_i;
    assign spm_wr_loc_o[1]   = ctrl ? swr_wr_loc_i : swr1_wr_loc_i;
    assign wr_done_o         = spm_wr_valid_o;

    for (genvar g = 0; g < RouteLaneGroups; g++) begin : g_word
      localparam int unsigned First = g * LanesPerGroup;
      logic word_ctrl;

      assign word_ctrl = route_ctrl(route_i[CopyWriteWord+g]);
      assign spm_wr_data_o[1][First+:LanesPerGroup] = word_ctrl ?
          swr_wr_data_i[First+:LanesPerGroup] : swr1_wr_data_i[First+:LanesPerGroup];
    end

    // Both generators share the leader's twiddle stream, so they wait on both switchers
    assign wb_room_o[0] = swr_room_i && swr1_room_i;
    assign wb_room_o[1] = ctrl ? swr_room_i : (swr_room_i && swr1_room_i);
  end

  // Checks
  for (genvar c = 0; c < RouteCopies; c++) begin : g_check_copy
    `MK_ASSERT(RouteLegal, route_i[c] inside {RouteSpm0, RouteSpm1, RouteFused}, clk_i, rst_ni)
    `MK_ASSERT(RouteCopiesAgree, route_i[c] == route_i[0], clk_i, rst_ni)
  end

  `MK_ASSERT(TwiddlesOfRouted,
             !tw_req_valid_i[!tw_ctrl] && !tw_claim_i[!tw_ctrl] && !tw_pop_i[!tw_ctrl], clk_i,
             rst_ni)
  // The registered selects and factors change source only between words
  `MK_ASSERT(RouteChangesEmpty, !$stable(route_i) |-> !bu_valid_i && mm_valid_q == '0, clk_i,
             rst_ni)
  `MK_ASSERT(LaneCopiesAgree, mm_valid_q == '0 || mm_valid_q == '1, clk_i, rst_ni)

  if (NumDatapaths == 1) begin : g_check_one
    `MK_ASSERT(FusedLockstep,
               route_i[CopySwitcher] == RouteFused && rd_valid_i != '0 |-> rd_valid_i == 2'b11 && rd_loc_i[0] == rd_loc_i[1],
               clk_i, rst_ni)
    `MK_ASSERT(ReadsOfRouted, rd_valid_i[!swr_ctrl] |-> route_i[CopySwitcher] == RouteFused, clk_i,
               rst_ni)
    `MK_ASSERT(TagsOfRouted, !swr_valid_i[!swr_ctrl] && !tl_valid_i[!swr_ctrl], clk_i, rst_ni)
    `MK_ASSERT(LoadFactorOfRouted, !tw_ld_pop_i[!swr_ctrl], clk_i, rst_ni)
  end else begin : g_check_two
    // Generator 1 keeps datapath 1 on RouteSpm0, so only generator 0 must be quiet on RouteSpm1
    `MK_ASSERT(ReadsOfRouted, swr_ctrl |-> !rd_valid_i[0], clk_i, rst_ni)
    `MK_ASSERT(TagsOfRouted, swr_ctrl |-> !swr_valid_i[0] && !tl_valid_i[0], clk_i, rst_ni)
    `MK_ASSERT(LoadFactorOfRouted, swr_ctrl |-> !tw_ld_pop_i[0], clk_i, rst_ni)
  end

`ifdef MK_ASSERT_ON
  // Word tags
  // Each scratchpad's read locations run beside the words down to the
  // multipliers and on to the switcher. Where two paths meet, the tags must
  // name the same word: the butterfly word and its partner or side word, the
  // product and the generator's tag, and the word and its factor pop.
  localparam int unsigned ReadToMultiplier = SpmStageReadLatency + BuStages + 1;

  typedef struct packed {
    logic     valid;
    spm_loc_t loc;
  } read_tag_t;

  read_tag_t [1:0][ReadToMultiplier-1:0] read_tag_q;
  read_tag_t [MulModStages-1:0] product_tag_q;
  read_tag_t word_tag;
  read_tag_t other_tag;
  read_tag_t product_tag;
  spm_loc_t swr_loc;
  logic word_src;
  logic factor_pop_q;
  logic partner_valid_q;

  assign word_src = route_src(route_i[CopyFactor]);
  assign word_tag = read_tag_q[word_src][ReadToMultiplier-1];
  assign other_tag = read_tag_q[!word_src][ReadToMultiplier-1];
  assign product_tag = product_tag_q[MulModStages-1];
  assign swr_loc = '{bank: ^swr_tag_o.loc, addr: spm_addr_t'(swr_tag_o.loc >> 1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q      <= '0;
      product_tag_q   <= '0;
      factor_pop_q    <= 1'b0;
      partner_valid_q <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        read_tag_q[s] <= {
          read_tag_q[s][ReadToMultiplier-2:0],
          read_tag_t'{valid: rd_valid_i[s], loc: rd_loc_i[s]}
        };
      end
      product_tag_q   <= {product_tag_q[MulModStages-2:0], word_tag};
      factor_pop_q    <= tw_pop_o || tw_ld_pop_i[route_ctrl(route_i[CopyFactor])];
      partner_valid_q <= partner_valid_i;
    end
  end

  `MK_ASSERT(ReadWordReachesMultiplier, word_tag.valid |-> mm_valid_o[0], clk_i, rst_ni)
  `MK_ASSERT(FactorWithItsWord, factor_pop_q |-> mm_valid_o[0] && mm_sel_o[0] == MmFactor, clk_i,
             rst_ni)
  `MK_ASSERT(WordWithItsFactor, mm_valid_o[0] && mm_sel_o[0] == MmFactor |-> factor_pop_q, clk_i,
             rst_ni)
  `MK_ASSERT(
      PartnerWithItsWord,
      mm_valid_o[0] && mm_sel_o[0] inside {MmPartner, MmDelayed} |-> word_tag.valid && other_tag.valid && other_tag.loc == word_tag.loc,
      clk_i, rst_ni)
  `MK_ASSERT(PartnerValid, mm_valid_o[0] && mm_sel_o[0] == MmPartner |-> partner_valid_q, clk_i,
             rst_ni)
  `MK_ASSERT(ProductWithItsTag, swr_valid_o && product_tag.valid |-> swr_loc == product_tag.loc,
             clk_i, rst_ni)
`endif

endmodule
