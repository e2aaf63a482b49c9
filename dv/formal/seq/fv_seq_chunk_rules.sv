// Port rule of mk_seq_chunk, asserted on the engine or assumed of its stand-in

module fv_seq_chunk_rules #(
    // One makes the rule an assumption, for chunk_free.sv in the offer proofs
    parameter  bit          Assume  = 1'b0,
    localparam int unsigned NumSpms = 2
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               start_i,
    input logic               active_i,
    input logic               done_i,
    input logic [NumSpms-1:0] load_valid_i,
    input logic [NumSpms-1:0] load_valid_next_i,
    input logic [NumSpms-1:0] load_issue_i,
    input logic [NumSpms-1:0] load_abort_i,
    input logic [NumSpms-1:0] load_abort_next_i,
    input logic [NumSpms-1:0] pass_offer_i,
    input logic               store_valid_i,
    input logic               store_abort_i,
    input logic               crr_start_i,
    input logic               crr_chain_i,
    input logic               crr_more_i,
    input logic               st_spm_i,
    input logic               st_int_i,
    input logic               route_turn_i,
    input logic               tw_flush_i,
    input logic               tw_flush_next_i
);

  // Until its first start the engine is idle and drives none of the outputs
  // that the sequencer uses without a look at active_o. The pass aborts are
  // left out, because they follow pass_taken_i, which the engine does not
  // check against its own offers, so a free environment can raise them.
  logic started_q;
  logic quiet;
  logic quiet_until_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  assign quiet = !active_i && !done_i && (load_valid_i == '0) && (load_valid_next_i == '0) &&
      (load_issue_i == '0) && (load_abort_i == '0) && (load_abort_next_i == '0) &&
      (pass_offer_i == '0) && !store_valid_i && !store_abort_i && !crr_start_i && !crr_chain_i &&
      !crr_more_i && !st_spm_i && !st_int_i && !route_turn_i && !tw_flush_i && !tw_flush_next_i;
  assign quiet_until_start = started_q || quiet;

`ifdef FORMAL
  if (Assume) begin : g_assume
    always_comb begin
      QuietUntilStart : assume (quiet_until_start);
    end
  end else begin : g_assert
    always_comb begin
      QuietUntilStart : assert (quiet_until_start);
    end
  end
`else
  int unsigned failures = 0;

  QuietUntilStartSva :
  assert property (@(posedge clk_i) !started_q |-> quiet)
  else begin
    failures++;
    $error("%m: chunk engine active or requesting before its first start");
  end

  logic unused_checks;
  assign unused_checks = ^{quiet_until_start, Assume};
`endif

endmodule
