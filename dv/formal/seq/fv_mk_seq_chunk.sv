// Proof harness of mk_seq_chunk: the port rule that the offer proofs assume of chunk_free.sv

// Every input of the engine is free in every cycle, so the rule holds
// whatever the sequencer and the units around it do. The size is that of
// the engine inside the sequencer's proof harness.
module fv_mk_seq_chunk
  import mk_pkg::*;
#(
    parameter  int unsigned MaxLogN = 8,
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
    input  logic        [        NumSpms-1:0] load_ready_i,
    input  logic        [        NumSpms-1:0] load_done_i,
    input  logic        [        NumSpms-1:0] pass_grant_i,
    input  logic        [        NumSpms-1:0] pass_taken_i,
    input  logic        [        NumSpms-1:0] pass_done_i,
    input  logic                              store_ready_i,
    input  logic                              store_done_i,
    input  logic                              crr_done_i,
    input  logic                              reads_idle_i,
    output logic                              active_o,
    output logic                              done_o,
    output logic        [        NumSpms-1:0] load_valid_o,
    output logic        [        NumSpms-1:0] pass_offer_o,
    output pass_cmd_t   [        NumSpms-1:0] pass_cmd_o,
    output logic                              store_valid_o
);

  logic [NumSpms-1:0] load_valid_next;
  logic [NumSpms-1:0] load_issue;
  logic [NumSpms-1:0] load_abort;
  logic [NumSpms-1:0] load_abort_next;
  logic [NumSpms-1:0] pass_abort;
  logic               store_abort;
  logic               crr_start;
  logic               crr_chain;
  logic               crr_more;
  logic               st_spm;
  logic               st_int;
  logic               route_turn;
  logic               tw_flush;
  logic               tw_flush_next;

  // Device under test
  /* verilator lint_off PINCONNECTEMPTY */
  mk_seq_chunk #(
      .MaxLogN(MaxLogN)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .kind_i          (kind_i),
      .negacyclic_i    (negacyclic_i),
      .big_log_n_i     (big_log_n_i),
      .is_int_i        (is_int_i),
      .digit_bits_i    (digit_bits_i),
      .src_addr_i      (src_addr_i),
      .src_len_i       (src_len_i),
      .dst_addr_i      (dst_addr_i),
      .out_bytes_i     (out_bytes_i),
      .ok_i            (ok_i),
      .failed_i        (failed_i),
      .active_o        (active_o),
      .done_o          (done_o),
      .load_valid_o    (load_valid_o),
      .ld_valid_next_o (load_valid_next),
      .load_ready_i    (load_ready_i),
      .ld_issue_o      (load_issue),
      .load_cmd_o      (),
      .load_plan_o     (),
      .load_abort_o    (load_abort),
      .ld_abort_next_o (load_abort_next),
      .load_done_i     (load_done_i),
      .pass_offer_o    (pass_offer_o),
      .pass_cmd_o      (pass_cmd_o),
      .pass_grant_i    (pass_grant_i),
      .pass_taken_i    (pass_taken_i),
      .pass_abort_o    (pass_abort),
      .pass_done_i     (pass_done_i),
      .store_valid_o   (store_valid_o),
      .store_ready_i   (store_ready_i),
      .store_cmd_o     (),
      .store_runs_o    (),
      .store_abort_o   (store_abort),
      .store_done_i    (store_done_i),
      .crr_start_o     (crr_start),
      .crr_chain_o     (crr_chain),
      .crr_more_o      (crr_more),
      .crr_last_o      (),
      .crr_digit_bits_o(),
      .crr_log_n_o     (),
      .crr_out_bytes_o (),
      .crr_done_i      (crr_done_i),
      .reads_idle_i    (reads_idle_i),
      .st_spm_o        (st_spm),
      .st_int_o        (st_int),
      .route_turn_o    (route_turn),
      .route_spm_o     (),
      .tw_flush_o      (tw_flush),
      .tw_flush_next_o (tw_flush_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Port rule
  fv_seq_chunk_rules u_rules (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .active_i         (active_o),
      .done_i           (done_o),
      .load_valid_i     (load_valid_o),
      .load_valid_next_i(load_valid_next),
      .load_issue_i     (load_issue),
      .load_abort_i     (load_abort),
      .load_abort_next_i(load_abort_next),
      .pass_offer_i     (pass_offer_o),
      .store_valid_i    (store_valid_o),
      .store_abort_i    (store_abort),
      .crr_start_i      (crr_start),
      .crr_chain_i      (crr_chain),
      .crr_more_i       (crr_more),
      .st_spm_i         (st_spm),
      .st_int_i         (st_int),
      .route_turn_i     (route_turn),
      .tw_flush_i       (tw_flush),
      .tw_flush_next_i  (tw_flush_next)
  );

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

endmodule
