// Simulation run of the mk_fstep proof harness under a random environment, free and fair

`include "mk_assert.svh"

module tb_fv_fstep;
  import mk_pkg::*;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned MinLargeGood = 300;
  localparam int unsigned MinOther = 1000;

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

  // Inputs change at the falling edge. Most jobs are good, a quarter of
  // them large, and a fault, an abort or a step error comes about once in
  // a few hundred cycles, so most large jobs run all their steps.
  logic                 job_valid;
  logic [          2:0] job_opcode;
  logic [          1:0] job_size;
  logic [          2:0] job_fault;
  logic [          1:0] job_queue;
  logic                 job_irq;
  logic                 job_desc_error;
  logic                 job_fetch_aborted;
  logic [          1:0] job_words;
  logic                 job_far;
  logic                 done_ready;
  logic [NumQueues-1:0] abort_rise;
  logic [NumQueues-1:0] abort_fall;
  logic                 seq_offer;
  logic [          3:0] seq_status;
  logic [          1:0] seq_ecc;

  function automatic logic chance(input int unsigned in_thousand);
    return $urandom_range(0, 999) < in_thousand;
  endfunction

  always @(negedge clk) begin
    job_valid <= chance(200);
    job_opcode <= chance(30) ? 3'($urandom_range(0, 7)) : 3'($urandom_range(1, 5));
    job_size <= chance(250) ? 2'($urandom_range(1, 2)) : (chance(20) ? 2'd3 : 2'd0);
    job_fault <= chance(40) ? 3'($urandom_range(1, 7)) : 3'd0;
    job_queue <= 2'($urandom);
    job_irq <= 1'($urandom);
    job_desc_error <= chance(10);
    job_fetch_aborted <= chance(5);
    job_words <= 2'($urandom);
    job_far <= 1'($urandom);
    done_ready <= chance(700);
    abort_rise <= chance(3) ? NumQueues'(1 << $urandom_range(0, NumQueues - 1)) : '0;
    abort_fall <= NumQueues'($urandom);
    seq_offer <= chance(400);
    seq_status <= chance(15) ? 4'($urandom_range(1, 15)) : 4'(StOk);
    seq_ecc <= chance(100) ? 2'($urandom) : 2'd0;
  end

  // The free environment and the fair one
  localparam int unsigned Harnesses = 2;

  logic    [Harnesses-1:0] completed;
  status_e [Harnesses-1:0] completed_status;
  int unsigned failures[Harnesses];
  int unsigned large_good[Harnesses];
  int unsigned other[Harnesses];

  for (genvar h = 0; h < Harnesses; h++) begin : g_env
    fv_mk_fstep #(
        .Fair(h == 1)
    ) u_fv (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .job_valid_i        (job_valid),
        .job_opcode_i       (job_opcode),
        .job_size_i         (job_size),
        .job_fault_i        (job_fault),
        .job_queue_i        (job_queue),
        .job_irq_i          (job_irq),
        .job_desc_error_i   (job_desc_error),
        .job_fetch_aborted_i(job_fetch_aborted),
        .job_words_i        (job_words),
        .job_far_i          (job_far),
        .done_ready_i       (done_ready),
        .abort_rise_i       (abort_rise),
        .abort_fall_i       (abort_fall),
        .seq_offer_i        (seq_offer),
        .seq_status_i       (seq_status),
        .seq_ecc_i          (seq_ecc),
        .completed_o        (completed[h]),
        .completed_status_o (completed_status[h])
    );

    assign failures[h] = u_fv.failures;

    initial begin
      large_good[h] = 0;
      other[h] = 0;
    end

    always @(posedge clk) begin
      if (rst_n && completed[h]) begin
        if (u_fv.record_large_good) begin
          large_good[h] <= large_good[h] + 1;
        end else begin
          other[h] <= other[h] + 1;
        end
      end
    end
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    repeat (Cycles) @(posedge clk);
    for (int h = 0; h < Harnesses; h++) begin
      $display(
          "fv_fstep: %s environment: %0d large jobs complete OK, %0d other records, %0d checks failed",
          (h == 1) ? "fair" : "free", large_good[h], other[h], failures[h]);
      if (failures[h] == 0 && large_good[h] >= MinLargeGood && other[h] >= MinOther) begin
        passed++;
      end else begin
        failed++;
        $error("fv_fstep: harness %0d failed", h);
      end
    end
    $display("fv_fstep: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
