// Free stand-in for mk_seq_chunk in the sequencer's offer proofs

// Every output is a free value in every cycle, constrained only by the port
// rule that seq_chunk_quiet_full proves of the real engine at the same
// MaxLogN (fv_seq_chunk_rules.sv): from reset to its first start the engine
// is idle and raises no request, pulse, or load or store abort. The pass
// aborts, the commands, the carry settings and the route's scratchpad are
// free in every cycle, and everything is free after the first start. The
// free values are undriven nets, which the proof script turns into free
// inputs before anything is optimized.
module mk_seq_chunk
  import mk_pkg::*;
#(
    parameter  int unsigned MaxLogN = 16,
    localparam int unsigned NumSpms = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  step_kind_e                        kind_i,
    input  logic                              negacyclic_i,
    input  log_n_t                            big_log_n_i,
    input  logic                              is_int_i,
    input  digit_bits_t                       digit_bits_i,
    input  logic        [  HostAddrWidth-1:0] src_addr_i,
    input  logic        [OperandLenWidth-1:0] src_len_i,
    input  logic        [  HostAddrWidth-1:0] dst_addr_i,
    input  logic        [ ResultLenWidth-1:0] out_bytes_i,
    input  logic                              ok_i,
    input  logic                              failed_i,
    output logic                              active_o,
    output logic                              done_o,
    output logic        [        NumSpms-1:0] load_valid_o,
    output logic        [        NumSpms-1:0] ld_valid_next_o,
    input  logic        [        NumSpms-1:0] load_ready_i,
    output logic        [        NumSpms-1:0] ld_issue_o,
    output load_cmd_t                         load_cmd_o,
    output load_plan_t                        load_plan_o,
    output logic        [        NumSpms-1:0] load_abort_o,
    output logic        [        NumSpms-1:0] ld_abort_next_o,
    input  logic        [        NumSpms-1:0] load_done_i,
    output logic        [        NumSpms-1:0] pass_offer_o,
    output pass_cmd_t   [        NumSpms-1:0] pass_cmd_o,
    input  logic        [        NumSpms-1:0] pass_grant_i,
    input  logic        [        NumSpms-1:0] pass_taken_i,
    output logic        [        NumSpms-1:0] pass_abort_o,
    input  logic        [        NumSpms-1:0] pass_done_i,
    output logic                              store_valid_o,
    input  logic                              store_ready_i,
    output store_cmd_t                        store_cmd_o,
    output chunk_plan_t                       store_runs_o,
    output logic                              store_abort_o,
    input  logic                              store_done_i,
    output logic                              crr_start_o,
    output logic                              crr_chain_o,
    output logic                              crr_more_o,
    output logic                              crr_last_o,
    output digit_bits_t                       crr_digit_bits_o,
    output log_n_t                            crr_log_n_o,
    output logic        [ ResultLenWidth-1:0] crr_out_bytes_o,
    input  logic                              crr_done_i,
    input  logic                              reads_idle_i,
    output logic                              st_spm_o,
    output logic                              st_int_o,
    output logic                              route_turn_o,
    output logic                              route_spm_o,
    output logic                              tw_flush_o,
    output logic                              tw_flush_next_o
);

  // Free outputs
  (* anyseq *) logic free_active;
  (* anyseq *) logic free_done;
  (* anyseq *) logic [NumSpms-1:0] free_load_valid;
  (* anyseq *) logic [NumSpms-1:0] free_load_valid_next;
  (* anyseq *) logic [NumSpms-1:0] free_load_issue;
  (* anyseq *) logic [NumSpms-1:0] free_load_abort_next;
  (* anyseq *) logic free_tw_flush_next;
  (* anyseq *) load_cmd_t free_load_cmd;
  (* anyseq *) load_plan_t free_load_plan;
  (* anyseq *) logic [NumSpms-1:0] free_load_abort;
  (* anyseq *) logic [NumSpms-1:0] free_pass_offer;
  (* anyseq *) pass_cmd_t [NumSpms-1:0] free_pass_cmd;
  (* anyseq *) logic [NumSpms-1:0] free_pass_abort;
  (* anyseq *) logic free_store_valid;
  (* anyseq *) store_cmd_t free_store_cmd;
  (* anyseq *) chunk_plan_t free_store_runs;
  (* anyseq *) logic free_store_abort;
  (* anyseq *) logic free_crr_start;
  (* anyseq *) logic free_crr_chain;
  (* anyseq *) logic free_crr_more;
  (* anyseq *) logic free_crr_last;
  (* anyseq *) digit_bits_t free_crr_digit_bits;
  (* anyseq *) log_n_t free_crr_log_n;
  (* anyseq *) logic [ResultLenWidth-1:0] free_crr_out_bytes;
  (* anyseq *) logic free_st_spm;
  (* anyseq *) logic free_st_int;
  (* anyseq *) logic free_route_turn;
  (* anyseq *) logic free_route_spm;
  (* anyseq *) logic free_tw_flush;

  assign active_o = free_active;
  assign done_o = free_done;
  assign load_valid_o = free_load_valid;
  assign ld_valid_next_o = free_load_valid_next;
  assign ld_issue_o = free_load_issue;
  assign ld_abort_next_o = free_load_abort_next;
  assign tw_flush_next_o = free_tw_flush_next;
  assign load_cmd_o = free_load_cmd;
  assign load_plan_o = free_load_plan;
  assign load_abort_o = free_load_abort;
  assign pass_offer_o = free_pass_offer;
  assign pass_cmd_o = free_pass_cmd;
  assign pass_abort_o = free_pass_abort;
  assign store_valid_o = free_store_valid;
  assign store_cmd_o = free_store_cmd;
  assign store_runs_o = free_store_runs;
  assign store_abort_o = free_store_abort;
  assign crr_start_o = free_crr_start;
  assign crr_chain_o = free_crr_chain;
  assign crr_more_o = free_crr_more;
  assign crr_last_o = free_crr_last;
  assign crr_digit_bits_o = free_crr_digit_bits;
  assign crr_log_n_o = free_crr_log_n;
  assign crr_out_bytes_o = free_crr_out_bytes;
  assign st_spm_o = free_st_spm;
  assign st_int_o = free_st_int;
  assign route_turn_o = free_route_turn;
  assign route_spm_o = free_route_spm;
  assign tw_flush_o = free_tw_flush;

  // Port rule
  fv_seq_chunk_rules #(
      .Assume(1'b1)
  ) u_rules (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .active_i         (active_o),
      .done_i           (done_o),
      .load_valid_i     (load_valid_o),
      .load_valid_next_i(ld_valid_next_o),
      .load_issue_i     (ld_issue_o),
      .load_abort_i     (load_abort_o),
      .load_abort_next_i(ld_abort_next_o),
      .pass_offer_i     (pass_offer_o),
      .store_valid_i    (store_valid_o),
      .store_abort_i    (store_abort_o),
      .crr_start_i      (crr_start_o),
      .crr_chain_i      (crr_chain_o),
      .crr_more_i       (crr_more_o),
      .st_spm_i         (st_spm_o),
      .st_int_i         (st_int_o),
      .route_turn_i     (route_turn_o),
      .tw_flush_i       (tw_flush_o),
      .tw_flush_next_i  (tw_flush_next_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{kind_i, negacyclic_i, big_log_n_i, is_int_i, digit_bits_i, src_addr_i,
                           src_len_i, dst_addr_i, out_bytes_i, ok_i, failed_i, load_ready_i,
                           load_done_i, pass_grant_i, pass_taken_i, pass_done_i, store_ready_i,
                           store_done_i, crr_done_i, reads_idle_i};

endmodule
