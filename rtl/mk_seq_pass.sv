// Pass command registers of the two address generators. Loads, stages,
// the store and the chunk engine offer passes, a fixed priority (load,
// stage, store, chunk) picks one offer per generator, and the winner is
// written into that generator's register, so the address generators decode
// from flops. A register takes an
// offer only while it is empty and its generator is ready, so every offer is
// taken in the next cycle, and both halves of a lockstep stage together.

`include "mk_assert.svh"

module mk_seq_pass
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    localparam int unsigned NumSpms = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Loads, one per scratchpad
    input  logic        [      NumSpms-1:0] load_offer_i,
    input  opcode_e     [      NumSpms-1:0] load_opcode_i,
    input  log_n_t      [      NumSpms-1:0] load_log_n_i,
    input  pass_large_t [      NumSpms-1:0] load_large_i,
    output logic        [      NumSpms-1:0] load_pending_o,
    output logic        [      NumSpms-1:0] load_taken_o,
    // Stages of the forward and inverse phases
    output logic        [      NumSpms-1:0] stage_room_o,
    input  logic                            stage_issue_i,
    input  logic        [      NumSpms-1:0] stage_use_i,
    input  opcode_e                         stage_opcode_i,
    input  log_n_t                          stage_log_n_i,
    input  pass_large_t                     stage_large_i,
    input  logic        [StageIdxWidth-1:0] stage_i,
    input  xform_e                          stage_xform_i,
    input  logic                            stage_operand_b_i,
    output logic        [      NumSpms-1:0] stage_taken_o,
    // Store, on address generator 0
    input  logic                            store_offer_i,
    input  opcode_e                         store_opcode_i,
    input  log_n_t                          store_log_n_i,
    input  pass_large_t                     store_large_i,
    output logic                            store_pending_o,
    output logic                            store_taken_o,
    // Chunk passes of a large job's chunk steps
    input  logic        [      NumSpms-1:0] chunk_offer_i,
    input  pass_cmd_t   [      NumSpms-1:0] chunk_cmd_i,
    output logic        [      NumSpms-1:0] chunk_grant_o,
    output logic        [      NumSpms-1:0] chunk_taken_o,
    // Address generators
    output logic        [      NumSpms-1:0] pass_valid_o,
    input  logic        [      NumSpms-1:0] pass_ready_i,
    output pass_cmd_t   [      NumSpms-1:0] pass_cmd_o
);

  localparam bit Solo = (NumDatapaths == 1);

  typedef enum logic [1:0] {
    SrcLoad,
    SrcStage,
    SrcStore,
    SrcChunk
  } pass_src_e;

  function automatic logic is_two_operand(input opcode_e opcode);
    return (opcode == OpIntMul) || (opcode == OpPolyCyclic) || (opcode == OpPolyNegacyclic);
  endfunction

  logic      [NumSpms-1:0] valid_q;
  pass_src_e [NumSpms-1:0] src_q;
  pass_cmd_t [NumSpms-1:0] cmd_q;
  logic      [NumSpms-1:0] room;
  logic      [NumSpms-1:0] load_grant;
  logic      [NumSpms-1:0] stage_grant;
  logic                    store_grant;
  logic      [NumSpms-1:0] chunk_grant;
  logic      [NumSpms-1:0] taken;
  pass_cmd_t [NumSpms-1:0] load_cmd;
  pass_cmd_t               stage_cmd;
  pass_cmd_t               store_cmd;

  // Select
  // The stage sequencer sees the room left after a load, and issues only
  // when every generator of its pass has room, so it never loses a grant.
  for (genvar s = 0; s < NumSpms; s++) begin : g_select
    assign room[s] = pass_ready_i[s] && !valid_q[s];
    assign load_grant[s] = room[s] && load_offer_i[s];
    assign stage_room_o[s] = room[s] && !load_offer_i[s];
    assign stage_grant[s] = stage_issue_i && stage_use_i[s];
    assign taken[s] = valid_q[s] && pass_ready_i[s];
  end

  assign store_grant = room[0] && store_offer_i && !load_offer_i[0] && !stage_grant[0];

  // The chunk engine runs alone, so its offers meet no other
  for (genvar s = 0; s < NumSpms; s++) begin : g_chunk_select
    assign chunk_grant[s] = room[s] && chunk_offer_i[s] && !load_offer_i[s] && !stage_grant[s] &&
        !((s == 0) && store_offer_i);
  end

  // Commands
  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      load_cmd[s] = '0;
      load_cmd[s].op = AguLoad;
      load_cmd[s].log_n = load_log_n_i[s];
      load_cmd[s].twist = load_opcode_i[s] == OpPolyNegacyclic;
      load_cmd[s].xform = XformMulForward;
      load_cmd[s].solo = Solo && is_two_operand(load_opcode_i[s]);
      load_cmd[s].large_job = load_large_i[s];
    end

    stage_cmd = '0;
    stage_cmd.op = AguStage;
    stage_cmd.xform = stage_xform_i;
    stage_cmd.log_n = stage_log_n_i;
    stage_cmd.stage = stage_i;
    stage_cmd.negacyclic = stage_opcode_i == OpPolyNegacyclic;
    stage_cmd.solo = Solo && is_two_operand(stage_opcode_i);
    stage_cmd.operand_b = stage_operand_b_i;
    stage_cmd.large_job = stage_large_i;

    store_cmd = '0;
    store_cmd.op = AguStore;
    store_cmd.log_n = store_log_n_i;
    store_cmd.solo = Solo && is_two_operand(store_opcode_i);
    store_cmd.large_job = store_large_i;
    unique case (store_opcode_i)
      OpNttForward: store_cmd.xform = XformNttForward;
      OpNttInverse: store_cmd.xform = XformNttInverse;
      default: store_cmd.xform = XformMulInverse;
    endcase
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      src_q   <= '{default: SrcLoad};
      cmd_q   <= '0;
    end else begin
      for (int s = 0; s < NumSpms; s++) begin
        if (load_grant[s]) begin
          valid_q[s] <= 1'b1;
          src_q[s]   <= SrcLoad;
          cmd_q[s]   <= load_cmd[s];
        end else if (stage_grant[s]) begin
          valid_q[s] <= 1'b1;
          src_q[s]   <= SrcStage;
          cmd_q[s]   <= stage_cmd;
        end else if ((s == 0) && store_grant) begin
          valid_q[s] <= 1'b1;
          src_q[s]   <= SrcStore;
          cmd_q[s]   <= store_cmd;
        end else if (chunk_grant[s]) begin
          valid_q[s] <= 1'b1;
          src_q[s]   <= SrcChunk;
          cmd_q[s]   <= chunk_cmd_i[s];
        end else if (taken[s]) begin
          valid_q[s] <= 1'b0;
        end
      end
    end
  end

  assign pass_valid_o = valid_q;
  assign pass_cmd_o   = cmd_q;

  for (genvar s = 0; s < NumSpms; s++) begin : g_status
    assign load_pending_o[s] = valid_q[s] && (src_q[s] == SrcLoad);
    assign load_taken_o[s]   = taken[s] && (src_q[s] == SrcLoad);
    assign stage_taken_o[s]  = taken[s] && (src_q[s] == SrcStage);
    assign chunk_taken_o[s]  = taken[s] && (src_q[s] == SrcChunk);
  end

  assign chunk_grant_o   = chunk_grant;

  assign store_pending_o = valid_q[0] && (src_q[0] == SrcStore);
  assign store_taken_o   = taken[0] && (src_q[0] == SrcStore);

  // Assertions
  `MK_ASSERT(StageIssueHasRoom, stage_issue_i |-> (stage_room_o | ~stage_use_i) == '1, clk_i,
             rst_ni)
  `MK_ASSERT(StoreOfferAlone, !(store_offer_i && (load_offer_i[0] || stage_grant[0])), clk_i,
             rst_ni)
  `MK_ASSERT(LockstepTaken, stage_grant == '1 |=> stage_taken_o == '1, clk_i, rst_ni)
  for (genvar s = 0; s < NumSpms; s++) begin : g_offer_check
    `MK_ASSERT(OneGrant, $onehot0(
               {load_grant[s], stage_grant[s], (s == 0) && store_grant, chunk_grant[s]}), clk_i,
               rst_ni)
    `MK_ASSERT(ChunkOfferAlone,
               chunk_offer_i[s] |-> !load_offer_i[s] && !stage_issue_i && !store_offer_i, clk_i,
               rst_ni)
    `MK_ASSERT(GrantIntoRoom, (load_grant[s] || stage_grant[s]) |-> room[s], clk_i, rst_ni)
    `MK_ASSERT(OfferHeld,
               pass_valid_o[s] && !pass_ready_i[s] |=> pass_valid_o[s] && $stable(
                   pass_cmd_o[s]
               ) && $stable(
                   src_q[s]
               ),
               clk_i, rst_ni)
    // Nothing else runs on a generator that has room, so an offer never waits
    `MK_ASSERT(OfferTakenAtOnce, pass_valid_o[s] |-> pass_ready_i[s], clk_i, rst_ni)
  end
  `MK_ASSERT_IN_RESET(NoOfferInReset, pass_valid_o == '0, clk_i, rst_ni)

endmodule
