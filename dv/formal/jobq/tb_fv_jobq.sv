// Simulation run of the mk_jobq proof harness under a random host, DMA and sequencer

`include "mk_assert.svh"

module tb_fv_jobq;
  import mk_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned MinCompletions = 200;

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

  logic                     host_valid = 1'b0;
  logic [QueueIdxWidth-1:0] host_queue = '0;
  logic [              3:0] host_reg = '0;
  logic [AxilDataWidth-1:0] host_data = '0;
  logic                     host_bready;
  logic                     desc_req_ready;
  logic                     desc_rsp_valid;
  logic                     desc_rsp_error;
  logic                     done_valid;
  logic [              3:0] done_status;
  logic                     done_irq;
  logic                     cpl_req_ready;
  logic                     cpl_rsp_valid;
  logic                     cpl_rsp_error;
  logic [    NumQueues-1:0] completed;

  fv_mk_jobq u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .host_valid_i    (host_valid),
      .host_queue_i    (host_queue),
      .host_reg_i      (host_reg),
      .host_data_i     (host_data),
      .host_bready_i   (host_bready),
      .desc_req_ready_i(desc_req_ready),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_error_i(desc_rsp_error),
      .done_valid_i    (done_valid),
      .done_status_i   (done_status),
      .done_irq_i      (done_irq),
      .cpl_req_ready_i (cpl_req_ready),
      .cpl_rsp_valid_i (cpl_rsp_valid),
      .cpl_rsp_error_i (cpl_rsp_error),
      .completed_o     (completed)
  );

  // Random DMA and sequencer; one response in 40 is an error (SLVERR or
  // DECERR, which reach the unit as the same flag)
  always @(negedge clk) begin
    host_bready    <= ($urandom_range(0, 9) < 8);
    desc_req_ready <= ($urandom_range(0, 9) < 7);
    desc_rsp_valid <= ($urandom_range(0, 9) < 5);
    desc_rsp_error <= ($urandom_range(0, 39) == 0);
    done_valid     <= ($urandom_range(0, 9) < 4);
    done_status    <= ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 13)) : 4'(StOk);
    done_irq       <= 1'($urandom_range(0, 1));
    cpl_req_ready  <= ($urandom_range(0, 9) < 7);
    cpl_rsp_valid  <= ($urandom_range(0, 9) < 5);
    cpl_rsp_error  <= ($urandom_range(0, 59) == 0);
  end

  task automatic host_write(input int unsigned queue, input logic [5:0] offset,
                            input logic [31:0] data);
    @(negedge clk);
    host_valid = 1'b1;
    host_queue = QueueIdxWidth'(queue);
    host_reg   = offset[5:2];
    host_data  = data;
    @(negedge clk);
    host_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Host: set up every queue, then move tails and heads, with aborts, stops,
  // restarts and ring changes mixed in
  int unsigned cycle = 0;
  int unsigned total[NumQueues];
  int unsigned aborts = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int q = 0; q < NumQueues; q++) begin
      if (completed[q]) begin
        total[q] <= total[q] + 1;
      end
    end
  end

  initial begin : host
    int unsigned pick;
    int unsigned queue;
    for (int q = 0; q < NumQueues; q++) begin
      total[q] = 0;
    end
    @(posedge rst_n);
    for (int q = 0; q < NumQueues; q++) begin
      host_write(q, QregSqBaseLo, 32'h1000 * (q + 1));
      host_write(q, QregCqBaseLo, 32'h8000 + 32'h100 * q);
      host_write(q, QregSqSize, 2);
      host_write(q, QregCqSize, 2);
      host_write(q, QregControl, 32'h1 | (32'(q) << 8));
    end
    while (cycle < Cycles) begin
      pick  = $urandom_range(0, 99);
      queue = $urandom_range(0, NumQueues - 1);
      if (pick < 45) begin
        host_write(queue, QregSqTail, 32'(submit_tail(queue)));
      end else if (pick < 80) begin
        host_write(queue, QregCqHead, 32'(cq_tail(queue)));
      end else if (pick < 90) begin
        host_write(queue, QregControl, 32'h1 | 32'($urandom_range(0, 3)) << 8);
      end else if (pick < 93) begin
        host_write(queue, QregAbort, 32'h1);
        aborts++;
      end else if (pick < 95) begin
        host_write(queue, QregControl, 32'h0);
      end else if (pick < 98) begin
        host_write(queue, ($urandom_range(0, 1) != 0) ? QregSqSize : QregCqSize, $urandom_range(1, 2
                   ));
      end else begin
        host_write(queue, QregIrqStatus, 32'h7);
      end
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    finish_run();
  end

  // The host moves a tail only over free entries and a head only over
  // written records, so both are read from the unit as a driver would
  function automatic int unsigned submit_tail(input int unsigned queue);
    int unsigned size;
    int unsigned tail;
    int unsigned head;
    int unsigned free;
    unique case (queue)
      0: begin
        size = 1 << u_fv.u_dut.g_queue[0].u_queue.sq_size_q;
        tail = u_fv.u_dut.g_queue[0].u_queue.sq_tail_q;
        head = u_fv.u_dut.g_queue[0].u_queue.sq_head_q;
      end
      1: begin
        size = 1 << u_fv.u_dut.g_queue[1].u_queue.sq_size_q;
        tail = u_fv.u_dut.g_queue[1].u_queue.sq_tail_q;
        head = u_fv.u_dut.g_queue[1].u_queue.sq_head_q;
      end
      2: begin
        size = 1 << u_fv.u_dut.g_queue[2].u_queue.sq_size_q;
        tail = u_fv.u_dut.g_queue[2].u_queue.sq_tail_q;
        head = u_fv.u_dut.g_queue[2].u_queue.sq_head_q;
      end
      default: begin
        size = 1 << u_fv.u_dut.g_queue[3].u_queue.sq_size_q;
        tail = u_fv.u_dut.g_queue[3].u_queue.sq_tail_q;
        head = u_fv.u_dut.g_queue[3].u_queue.sq_head_q;
      end
    endcase
    free = size - 1 - ((tail - head) & (size - 1));
    return (tail + $urandom_range(0, free)) & (size - 1);
  endfunction

  function automatic int unsigned cq_tail(input int unsigned queue);
    unique case (queue)
      0: return u_fv.u_dut.g_queue[0].u_queue.cq_tail_q;
      1: return u_fv.u_dut.g_queue[1].u_queue.cq_tail_q;
      2: return u_fv.u_dut.g_queue[2].u_queue.cq_tail_q;
      default: return u_fv.u_dut.g_queue[3].u_queue.cq_tail_q;
    endcase
  endfunction

  task automatic finish_run();
    int unsigned sum;
    int unsigned failed;
    sum = 0;
    for (int q = 0; q < NumQueues; q++) begin
      sum += total[q];
      $display("fv_jobq: queue %0d, %0d completions", q, total[q]);
    end
    failed = u_fv.failures;
    if (sum < MinCompletions) begin
      failed++;
      $error("fv_jobq: only %0d completions in %0d cycles", sum, Cycles);
    end
    $display("fv_jobq: %0d completions, %0d aborts written, %0d failed", sum, aborts, failed);
    if (failed != 0) begin
      $error("fv_jobq: %0d checks failed", failed);
    end
    $finish;
  endtask

endmodule
