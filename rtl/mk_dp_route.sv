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
module mk_dp_route
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 1
) (
    input  logic            clk_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the assertions read the reset, and lint leaves their reset term out
    input  logic            rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  dp_route_e       route_i,
    // Address generators
    input  logic      [1:0] rd_valid_i,
    input  spm_loc_t  [1:0] rd_loc_i,
    input  bu_mode_t  [1:0] bu_mode_i,
    input  mm_sel_e   [1:0] mm_sel_i,
    input  swr_mode_t [1:0] swr_mode_i,
    input  logic      [1:0] swr_valid_i,
    input  word_tag_t [1:0] swr_tag_i,
    output logic      [1:0] wr_done_o,
    output logic      [1:0] wb_room_o,
    input  logic      [1:0] tl_valid_i,
    input  word_t     [1:0] tl_data_i,
    input  logic      [1:0] abort_i,
    // Stage twiddles
    input  logic      [1:0] tw_req_valid_i,
    output logic      [1:0] tw_req_ready_o,
    input  tw_req_t   [1:0] tw_req_i,
    input  logic      [1:0] tw_claim_i,
    input  logic      [1:0] tw_pop_i,
    output logic            tw_req_valid_o,
    input  logic            tw_req_ready_i,
    output tw_req_t         tw_req_o,
    output logic            tw_claim_o,
    output logic            tw_pop_o,
    // Lane factors
    input  word_t           tw_factor_i,
    input  logic      [1:0] tw_ld_pop_i,
    input  word_t     [1:0] tw_ld_factor_i,
    // Scratchpads
    input  logic      [1:0] spm_rd_valid_i,
    input  word_t     [1:0] spm_rd_data_i,
    output logic      [1:0] spm_wr_valid_o,
    output spm_loc_t  [1:0] spm_wr_loc_o,
    output word_t     [1:0] spm_wr_data_o,
    // Datapath 0
    output logic            bu_rd_valid_o,
    output word_t           bu_rd_data_o,
    output logic            bu_ld_valid_o,
    output word_t           bu_ld_data_o,
    output bu_mode_t        bu_mode_o,
    output word_t           bu_side_o,
    output mm_sel_e         mm_sel_o,
    output word_t           mm_factor_o,
    output swr_mode_t       swr_mode_o,
    output logic            swr_valid_o,
    output word_tag_t       swr_tag_o,
    output logic            swr_rd_valid_o,
    output logic            swr_rd_bank_o,
    output logic            swr_flush_o,
    input  logic            swr_room_i,
    input  logic            swr_wr_valid_i,
    input  spm_loc_t        swr_wr_loc_i,
    input  word_t           swr_wr_data_i,
    // Switcher of datapath 1
    // verilator lint_off UNUSEDSIGNAL
    // The one-datapath build has no datapath 1 and ties these off
    input  logic            swr1_room_i,
    input  logic            swr1_wr_valid_i,
    input  spm_loc_t        swr1_wr_loc_i,
    input  word_t           swr1_wr_data_i
    // verilator lint_on UNUSEDSIGNAL
);

  // Address generator in control, which is also the scratchpad written
  logic ctrl;
  // Scratchpad feeding the butterfly
  logic src;

  assign ctrl = (route_i == RouteSpm1);

  if (NumDatapaths == 1) begin : g_fused
    assign src       = (route_i != RouteSpm0);
    assign bu_side_o = spm_rd_data_i[0];
  end else begin : g_split
    // No fused pass, so the side path stays unused
    assign src       = ctrl;
    assign bu_side_o = '0;
  end

  // Butterfly inputs
  assign bu_rd_valid_o  = spm_rd_valid_i[src];
  assign bu_rd_data_o   = spm_rd_data_i[src];
  assign bu_ld_valid_o  = tl_valid_i[ctrl];
  assign bu_ld_data_o   = tl_data_i[ctrl];

  // Controls and tags
  assign bu_mode_o      = bu_mode_i[ctrl];
  assign mm_sel_o       = mm_sel_i[ctrl];
  assign swr_mode_o     = swr_mode_i[ctrl];
  assign swr_valid_o    = swr_valid_i[ctrl];
  assign swr_tag_o      = swr_tag_i[ctrl];
  assign swr_rd_valid_o = rd_valid_i[ctrl];
  assign swr_rd_bank_o  = rd_loc_i[ctrl].bank;
  assign swr_flush_o    = abort_i[ctrl];

  // The load-twist channel is popped exactly when its factor is consumed
  assign mm_factor_o    = tw_ld_pop_i[ctrl] ? tw_ld_factor_i[ctrl] : tw_factor_i;

  // Twiddles
  assign tw_req_valid_o = tw_req_valid_i[ctrl];
  assign tw_req_o       = tw_req_i[ctrl];
  assign tw_claim_o     = tw_claim_i[ctrl];
  assign tw_pop_o       = tw_pop_i[ctrl];

  always_comb begin
    tw_req_ready_o       = '0;
    tw_req_ready_o[ctrl] = tw_req_ready_i;
  end

  // Writes
  if (NumDatapaths == 1) begin : g_write_one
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
    // Scratchpad 1 takes datapath 0's writes only on RouteSpm1
    assign spm_wr_valid_o[0] = swr_wr_valid_i && !ctrl;
    assign spm_wr_loc_o[0]   = swr_wr_loc_i;
    assign spm_wr_data_o[0]  = swr_wr_data_i;
    assign spm_wr_valid_o[1] = ctrl ? swr_wr_valid_i : swr1_wr_valid_i;
    assign spm_wr_loc_o[1]   = ctrl ? swr_wr_loc_i : swr1_wr_loc_i;
    assign spm_wr_data_o[1]  = ctrl ? swr_wr_data_i : swr1_wr_data_i;
    assign wr_done_o         = spm_wr_valid_o;

    // Both generators share the leader's twiddle stream, so they wait on both switchers
    assign wb_room_o[0]      = swr_room_i && swr1_room_i;
    assign wb_room_o[1]      = ctrl ? swr_room_i : (swr_room_i && swr1_room_i);
  end

  // Checks
  `MK_ASSERT(RouteLegal, route_i inside {RouteSpm0, RouteSpm1, RouteFused}, clk_i, rst_ni)
  `MK_ASSERT(TwiddlesOfRouted, !tw_req_valid_i[!ctrl] && !tw_claim_i[!ctrl] && !tw_pop_i[!ctrl],
             clk_i, rst_ni)

  if (NumDatapaths == 1) begin : g_check_one
    `MK_ASSERT(FusedLockstep,
               route_i == RouteFused && rd_valid_i != '0 |-> rd_valid_i == 2'b11 && rd_loc_i[0] == rd_loc_i[1],
               clk_i, rst_ni)
    `MK_ASSERT(ReadsOfRouted, rd_valid_i[!ctrl] |-> route_i == RouteFused, clk_i, rst_ni)
    `MK_ASSERT(TagsOfRouted, !swr_valid_i[!ctrl] && !tl_valid_i[!ctrl], clk_i, rst_ni)
    `MK_ASSERT(LoadFactorOfRouted, !tw_ld_pop_i[!ctrl], clk_i, rst_ni)
  end else begin : g_check_two
    // Generator 1 keeps datapath 1 on RouteSpm0, so only generator 0 must be quiet on RouteSpm1
    `MK_ASSERT(ReadsOfRouted, ctrl |-> !rd_valid_i[0], clk_i, rst_ni)
    `MK_ASSERT(TagsOfRouted, ctrl |-> !swr_valid_i[0] && !tl_valid_i[0], clk_i, rst_ni)
    `MK_ASSERT(LoadFactorOfRouted, ctrl |-> !tw_ld_pop_i[0], clk_i, rst_ni)
  end

endmodule
