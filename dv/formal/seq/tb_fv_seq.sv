// Simulation run of the mk_seq proof harness under a random environment, both builds

`include "mk_assert.svh"

module tb_fv_seq;
  import mk_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned MinGood = 1000;

  logic clk;
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reset falls after time zero, so the asynchronous resets see an edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // Inputs change at the falling edge. An abort, an error or an ECC fault
  // comes about once in a few hundred cycles, so most jobs run through.
  logic                      job_valid;
  logic [          2:0]      job_opcode;
  logic                      job_large;
  logic [          1:0]      job_a_words;
  logic [          1:0]      job_b_words;
  logic [          2:0]      job_far;
  logic [          1:0]      job_queue;
  logic                      job_irq;
  logic                      job_desc_error;
  logic                      job_fetch_aborted;
  logic                      done_ready;
  logic [NumQueues-1:0]      abort;
  logic [          1:0]      load_ready;
  logic [          1:0]      load_end;
  logic [          1:0][1:0] load_error;
  logic [          1:0]      issue_end;
  logic [          1:0]      pass_end;
  logic                      store_read;
  logic                      store_last;
  logic                      store_ready;
  logic                      store_end;
  logic [          1:0]      store_error;
  logic                      crr_end;
  logic                      crr_overflow;
  logic                      crr_ready;
  logic                      dma_pts_ready;
  logic [          1:0]      ecc_fatal;

  function automatic logic chance(input int unsigned in_thousand);
    return $urandom_range(0, 999) < in_thousand;
  endfunction

  always @(negedge clk) begin
    job_valid <= chance(300);
    job_opcode <= chance(50) ? 3'($urandom_range(0, 7)) : 3'($urandom_range(1, 5));
    job_large <= chance(20);
    job_a_words <= 2'($urandom);
    job_b_words <= 2'($urandom);
    job_far <= 3'($urandom);
    job_queue <= 2'($urandom);
    job_irq <= 1'($urandom);
    job_desc_error <= chance(10);
    job_fetch_aborted <= chance(5);
    done_ready <= chance(700);
    abort <= chance(4) ? NumQueues'(1 << $urandom_range(0, NumQueues - 1)) : '0;
    load_ready <= {chance(600), chance(600)};
    load_end <= {chance(150), chance(150)};
    load_error <= {
      chance(30) ? 2'($urandom_range(1, 3)) : 2'd0, chance(30) ? 2'($urandom_range(1, 3)) : 2'd0
    };
    issue_end <= {chance(250), chance(250)};
    pass_end <= {chance(300), chance(300)};
    store_read <= chance(700);
    store_last <= chance(150);
    store_ready <= chance(600);
    store_end <= chance(150);
    store_error <= chance(30) ? 2'($urandom_range(1, 2)) : 2'd0;
    crr_end <= chance(150);
    crr_overflow <= chance(20);
    crr_ready <= chance(800);
    dma_pts_ready <= chance(800);
    ecc_fatal <= {chance(2), chance(2)};
  end

  // Two datapaths and one
  localparam int unsigned Harnesses = 2;

  logic    [Harnesses-1:0] completed;
  status_e [Harnesses-1:0] completed_status;
  int unsigned failures[Harnesses];

  for (genvar b = 0; b < Harnesses; b++) begin : g_build
    fv_mk_seq #(
        .NumDatapaths(2 - b)
    ) u_fv (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .job_valid_i        (job_valid),
        .job_opcode_i       (job_opcode),
        .job_large_i        (job_large),
        .job_a_words_i      (job_a_words),
        .job_b_words_i      (job_b_words),
        .job_far_i          (job_far),
        .job_queue_i        (job_queue),
        .job_irq_i          (job_irq),
        .job_desc_error_i   (job_desc_error),
        .job_fetch_aborted_i(job_fetch_aborted),
        .done_ready_i       (done_ready),
        .abort_i            (abort),
        .load_ready_i       (load_ready),
        .load_end_i         (load_end),
        .load_error_i       (load_error),
        .issue_end_i        (issue_end),
        .pass_end_i         (pass_end),
        .store_read_i       (store_read),
        .store_last_i       (store_last),
        .store_ready_i      (store_ready),
        .store_end_i        (store_end),
        .store_error_i      (store_error),
        .crr_end_i          (crr_end),
        .crr_overflow_i     (crr_overflow),
        .crr_ready_i        (crr_ready),
        .dma_pts_ready_i    (dma_pts_ready),
        .ecc_fatal_i        (ecc_fatal),
        .completed_o        (completed[b]),
        .completed_status_o (completed_status[b])
    );

    assign failures[b] = u_fv.failures;
  end

  // Completions per build and status
  int unsigned good[Harnesses];
  int unsigned aborted[Harnesses];
  int unsigned failed_jobs[Harnesses];

  initial begin
    for (int b = 0; b < Harnesses; b++) begin
      good[b] = 0;
      aborted[b] = 0;
      failed_jobs[b] = 0;
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < Harnesses; b++) begin
      if (rst_n && completed[b]) begin
        if (completed_status[b] == StOk) begin
          good[b] <= good[b] + 1;
        end else if (completed_status[b] == StAborted) begin
          aborted[b] <= aborted[b] + 1;
        end else begin
          failed_jobs[b] <= failed_jobs[b] + 1;
        end
      end
    end
  end

  // Chunk engine alone
  // It has a reset of its own, which comes back every few hundred cycles,
  // because its rule holds from a reset to the first start. The units around
  // it answer as the sequencer's pass registers, the DMA and carry resolution
  // do, and a running step fails in about one cycle in 500.
  localparam int unsigned MinChunkResets = 100;
  localparam int unsigned MinChunkSteps = 200;

  logic chunk_rst_n = 1'b1;
  logic chunk_start;
  step_kind_e chunk_kind;
  logic chunk_negacyclic;
  log_n_t chunk_big_log_n;
  logic chunk_is_int;
  logic chunk_fail;
  logic [1:0] chunk_load_ready;
  logic [1:0] chunk_load_end;
  logic [1:0] chunk_grant_pick;
  logic [1:0] chunk_taken_pick;
  logic [1:0] chunk_pass_end;
  logic chunk_store_ready;
  logic chunk_store_end;
  logic chunk_crr_end;
  logic chunk_active;
  logic chunk_done;
  logic [1:0] chunk_pass_offer;
  logic chunk_store_valid;
  logic [1:0] chunk_load_valid;
  logic chunk_failed_q;
  logic [1:0] chunk_load_busy_q;
  logic [1:0] chunk_granted_q;
  logic [1:0] chunk_pass_busy_q;
  logic chunk_store_busy_q;
  logic [1:0] chunk_grant;
  logic [1:0] chunk_taken;
  logic [1:0] chunk_load_done;
  logic [1:0] chunk_pass_done;
  logic chunk_store_done;
  int unsigned chunk_resets;
  int unsigned chunk_steps;

  initial begin
    chunk_resets = 0;
    #1 chunk_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    chunk_rst_n = 1'b1;
    forever begin
      repeat ($urandom_range(50, 800)) @(negedge clk);
      chunk_rst_n = 1'b0;
      chunk_resets++;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      chunk_rst_n = 1'b1;
    end
  end

  always @(negedge clk) begin
    chunk_start <= chance(50);
    chunk_kind <= step_kind_e'($urandom_range(1, 5));
    chunk_negacyclic <= 1'($urandom);
    chunk_big_log_n <= log_n_t'($urandom_range(9, 10));
    chunk_is_int <= 1'($urandom);
    chunk_fail <= chance(2);
    chunk_load_ready <= {chance(500), chance(500)};
    chunk_load_end <= {chance(100), chance(100)};
    chunk_grant_pick <= {chance(600), chance(600)};
    chunk_taken_pick <= {chance(700), chance(700)};
    chunk_pass_end <= {chance(100), chance(100)};
    chunk_store_ready <= chance(500);
    chunk_store_end <= chance(100);
    chunk_crr_end <= chance(100);
  end

  assign chunk_grant = chunk_pass_offer & chunk_grant_pick & ~chunk_granted_q & ~chunk_pass_busy_q;
  assign chunk_taken = chunk_granted_q & chunk_taken_pick;
  assign chunk_load_done = chunk_load_busy_q & chunk_load_end;
  assign chunk_pass_done = chunk_pass_busy_q & chunk_pass_end;
  assign chunk_store_done = chunk_store_busy_q && chunk_store_end;

  always_ff @(posedge clk or negedge chunk_rst_n) begin
    if (!chunk_rst_n) begin
      chunk_failed_q <= 1'b0;
      chunk_load_busy_q <= '0;
      chunk_granted_q <= '0;
      chunk_pass_busy_q <= '0;
      chunk_store_busy_q <= 1'b0;
    end else begin
      if (chunk_start && !chunk_active) begin
        chunk_failed_q <= 1'b0;
      end else if (chunk_active && chunk_fail) begin
        chunk_failed_q <= 1'b1;
      end
      chunk_load_busy_q <= (chunk_load_busy_q & ~chunk_load_done) |
          (chunk_load_valid & chunk_load_ready);
      chunk_granted_q <= (chunk_granted_q & ~chunk_taken) | chunk_grant;
      chunk_pass_busy_q <= (chunk_pass_busy_q & ~chunk_pass_done) | chunk_taken;
      if (chunk_store_valid && chunk_store_ready) begin
        chunk_store_busy_q <= 1'b1;
      end else if (chunk_store_done) begin
        chunk_store_busy_q <= 1'b0;
      end
    end
  end

  fv_mk_seq_chunk u_fv_chunk (
      .clk_i        (clk),
      .rst_ni       (chunk_rst_n),
      .start_i      (chunk_start && !chunk_active),
      .kind_i       (chunk_kind),
      .negacyclic_i (chunk_negacyclic),
      .big_log_n_i  (chunk_big_log_n),
      .is_int_i     (chunk_is_int),
      .digit_bits_i (digit_bits_t'(MinDigitBits)),
      .src_addr_i   ('0),
      .src_len_i    (OperandLenWidth'(1) << (chunk_big_log_n + 3)),
      .dst_addr_i   ('0),
      .out_bytes_i  (ResultLenWidth'(1) << (chunk_big_log_n + 3)),
      .ok_i         (!chunk_failed_q && !(chunk_active && chunk_fail)),
      .failed_i     (chunk_failed_q),
      .load_ready_i (chunk_load_ready & ~chunk_load_busy_q),
      .load_done_i  (chunk_load_done),
      .pass_grant_i (chunk_grant),
      .pass_taken_i (chunk_taken),
      .pass_done_i  (chunk_pass_done),
      .store_ready_i(chunk_store_ready && !chunk_store_busy_q),
      .store_done_i (chunk_store_done),
      .crr_done_i   (chunk_crr_end),
      .reads_idle_i (1'b1),
      .active_o     (chunk_active),
      .done_o       (chunk_done),
      .load_valid_o (chunk_load_valid),
      .pass_offer_o (chunk_pass_offer),
      .pass_cmd_o   (),
      .store_valid_o(chunk_store_valid)
  );

  initial chunk_steps = 0;

  always @(posedge clk) begin
    if (chunk_rst_n && chunk_done) begin
      chunk_steps <= chunk_steps + 1;
    end
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    repeat (Cycles) @(posedge clk);
    for (int b = 0; b < Harnesses; b++) begin
      $display("fv_seq: %0d datapaths: %0d good, %0d aborted, %0d failed jobs, %0d checks failed",
               2 - b, good[b], aborted[b], failed_jobs[b], failures[b]);
      if (failures[b] == 0 && good[b] >= MinGood) begin
        passed++;
      end else begin
        failed++;
        $error("fv_seq: harness %0d failed", b);
      end
    end
    $display("fv_seq: chunk engine: %0d resets, %0d steps, %0d checks failed", chunk_resets,
             chunk_steps, u_fv_chunk.u_rules.failures);
    if (u_fv_chunk.u_rules.failures == 0 && chunk_resets >= MinChunkResets &&
        chunk_steps >= MinChunkSteps) begin
      passed++;
    end else begin
      failed++;
      $error("fv_seq: chunk engine harness failed");
    end
    $display("fv_seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
