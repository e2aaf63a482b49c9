// Simulation run of the mk_agu proof harnesses at every proof size

`include "mk_assert.svh"

module tb_fv_agu;
  import mk_pkg::*;

  localparam int unsigned Sizes = 6;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned SizeLogN[Sizes] = '{4, 6, 8, 9, 11, 12};
  localparam int unsigned SizeMinLogN[Sizes] = '{4, 6, 8, 8, 8, 8};

  logic clk;
  logic rst_n = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned finished = 0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < Sizes; i++) begin : g_size
    localparam int unsigned LogN = SizeLogN[i];
    localparam int unsigned Stages = (LogN + 3) / 4;

    logic                            cmd_valid = 1'b0;
    agu_op_e                         cmd_op = AguLoad;
    xform_e                          cmd_xform = XformMulForward;
    logic        [StageIdxWidth-1:0] cmd_stage = '0;
    logic                            cmd_negacyclic = 1'b0;
    logic                            cmd_twist = 1'b0;
    logic                            cmd_ready;
    logic                            abort = 1'b0;
    logic                            done;
    logic                            tw_avail;
    logic                            tw_ld_avail;
    logic                            st_ready;
    logic        [              1:0] ld_offer;
    logic                            wr_pick;
    loc_t                            probe = '0;
    logic                            checked;
    int unsigned                     issued = 0;
    int unsigned                     ended;
    int unsigned                     clean;

    fv_mk_agu #(
        .LogN   (LogN),
        .MinLogN(SizeMinLogN[i])
    ) u_fv (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .cmd_valid_i      (cmd_valid),
        .cmd_op_i         (cmd_op),
        .cmd_xform_i      (cmd_xform),
        .cmd_stage_i      (cmd_stage),
        .cmd_negacyclic_i (cmd_negacyclic),
        .cmd_twist_i      (cmd_twist),
        .cmd_ready_o      (cmd_ready),
        .abort_i          (abort),
        .done_o           (done),
        .tw_avail_i       (tw_avail),
        .tw_req_ready_i   (1'b1),
        .tw_ld_avail_i    (tw_ld_avail),
        .tw_ld_req_ready_i(1'b1),
        .st_ready_i       (st_ready),
        .ld_offer_i       (ld_offer),
        .wr_pick_i        (wr_pick),
        .probe_i          (probe),
        .checked_o        (checked)
    );

    // Random environment
    always @(negedge clk) begin
      tw_avail    <= ($urandom_range(0, 9) < 8);
      tw_ld_avail <= ($urandom_range(0, 9) < 8);
      st_ready    <= ($urandom_range(0, 9) < 8);
      ld_offer    <= 2'($urandom_range(0, 3)) | 2'($urandom_range(0, 3));
      wr_pick     <= 1'($urandom_range(0, 1));
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        ended <= 0;
        clean <= 0;
      end else begin
        ended <= ended + 32'(done);
        clean <= clean + 32'(checked);
      end
    end

    task automatic issue(input agu_op_e op, input xform_e xform,
                         input logic [StageIdxWidth-1:0] stage, input logic twist,
                         input logic negacyclic);
      @(negedge clk);
      while (!cmd_ready) @(negedge clk);
      cmd_valid      = 1'b1;
      cmd_op         = op;
      cmd_xform      = xform;
      cmd_stage      = stage;
      cmd_twist      = twist;
      cmd_negacyclic = negacyclic;
      @(negedge clk);
      cmd_valid = 1'b0;
      issued++;
    endtask

    task automatic settle();
      int unsigned cycles;
      cycles = 0;
      while (ended != issued && cycles < TimeoutCycles) begin
        @(negedge clk);
        cycles++;
      end
    endtask

    initial begin : script
      wait (rst_n);

      // Whole jobs, passes issued back to back
      for (int x = 0; x < 4; x++) begin
        issue(AguLoad, xform_e'(x), 0, 1'b0, 1'b0);
        for (int unsigned s = 0; s < Stages; s++) begin
          issue(AguStage, xform_e'(x), StageIdxWidth'(s), 1'b0, 1'($urandom_range(0, 1)));
        end
        issue(AguStore, xform_e'(x), 0, 1'b0, 1'b0);
        if (x == 1) begin
          issue(AguLoad, xform_e'(x), 0, 1'b1, 1'b0);
        end
      end
      settle();

      // Aborts in a stage pass and in a store
      issue(AguStage, XformNttForward, 0, 1'b0, 1'b0);
      repeat ((1 << (LogN - 4)) / 2 + 2) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      settle();
      issue(AguStore, XformNttInverse, 0, 1'b0, 1'b0);
      repeat ((1 << (LogN - 4)) / 2 + 2) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      settle();

      // A stage pass after the aborts
      issue(AguStage, XformMulInverse, 0, 1'b0, 1'b0);
      settle();
      repeat (4) @(negedge clk);

      passed += clean;
      failed += u_fv.failures;
      if (ended != issued) begin
        failed++;
        $error("fv_agu: N = %0d ended %0d of %0d passes, %0d without abort", 1 << LogN, ended,
               issued, clean);
      end
      $display("fv_agu: N = %0d, %0d of %0d passes checked whole", 1 << LogN, clean, issued);
      finished++;
    end
  end

  // Chunk passes at log_n = 12: a load and a store of every pass and split,
  // then an aborted chunk load and store, and a whole chunk after them
  logic              chunk_cmd_valid = 1'b0;
  logic              chunk_store = 1'b0;
  logic        [2:0] chunk_pass = 3'(ChunkCarry);
  logic              chunk_split = 1'b0;
  logic              chunk_cmd_ready;
  logic              chunk_abort = 1'b0;
  logic              chunk_done;
  logic              chunk_tw_avail;
  logic              chunk_st_ready;
  logic        [1:0] chunk_ld_offer;
  logic              chunk_wr_go;
  logic              chunk_wr_pick;
  logic              chunk_wr_probe;
  loc_t              chunk_probe = '0;
  logic              chunk_checked;
  int unsigned       chunk_issued = 0;
  int unsigned       chunk_ended;
  int unsigned       chunk_clean;

  fv_mk_agu_chunk u_chunk (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (chunk_cmd_valid),
      .cmd_store_i     (chunk_store),
      .cmd_pass_i      (chunk_pass),
      .cmd_split_i     (chunk_split),
      .cmd_chunk_i     (ChunkIdxWidth'(chunk_issued)),
      .cmd_negacyclic_i(chunk_issued[1]),
      .cmd_ready_o     (chunk_cmd_ready),
      .abort_i         (chunk_abort),
      .done_o          (chunk_done),
      .tw_avail_i      (chunk_tw_avail),
      .tw_req_ready_i  (1'b1),
      .st_ready_i      (chunk_st_ready),
      .ld_offer_i      (chunk_ld_offer),
      .wr_go_i         (chunk_wr_go),
      .wr_pick_i       (chunk_wr_pick),
      .wr_probe_i      (chunk_wr_probe),
      .probe_i         (chunk_probe),
      .checked_o       (chunk_checked)
  );

  always @(negedge clk) begin
    chunk_tw_avail <= ($urandom_range(0, 9) < 8);
    chunk_st_ready <= ($urandom_range(0, 9) < 8);
    chunk_ld_offer <= 2'($urandom_range(0, 3)) | 2'($urandom_range(0, 3));
    chunk_wr_go    <= ($urandom_range(0, 9) < 7);
    chunk_wr_pick  <= 1'($urandom_range(0, 1));
    chunk_wr_probe <= 1'($urandom_range(0, 1));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_ended <= 0;
      chunk_clean <= 0;
    end else begin
      chunk_ended <= chunk_ended + 32'(chunk_done);
      chunk_clean <= chunk_clean + 32'(chunk_checked);
    end
  end

  task automatic chunk_issue(input logic store, input chunk_pass_e pass, input int unsigned split);
    @(negedge clk);
    while (!chunk_cmd_ready) @(negedge clk);
    chunk_cmd_valid = 1'b1;
    chunk_store     = store;
    chunk_pass      = 3'(pass);
    chunk_split     = (split == 2);
    @(negedge clk);
    chunk_cmd_valid = 1'b0;
    chunk_issued++;
  endtask

  // The probe moves only while no pass is outstanding
  task automatic chunk_settle();
    int unsigned cycles;
    cycles = 0;
    while (chunk_ended != chunk_issued && cycles < TimeoutCycles) begin
      @(negedge clk);
      cycles++;
    end
    chunk_probe = loc_t'($urandom_range(0, 255));
  endtask

  task automatic chunk_abort_after(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
    chunk_abort = 1'b1;
    @(negedge clk);
    chunk_abort = 1'b0;
    chunk_settle();
  endtask

  initial begin : chunk_script
    wait (rst_n);

    for (int pass = 1; pass <= 6; pass++) begin
      for (int unsigned split = 1; split <= 2; split++) begin
        chunk_issue(1'b0, chunk_pass_e'(pass), split);
        chunk_issue(1'b1, chunk_pass_e'(pass), split);
        chunk_settle();
      end
    end

    chunk_issue(1'b0, ChunkCrossNegacyclic, 2);
    chunk_abort_after(300);
    chunk_issue(1'b1, ChunkCross, 1);
    chunk_abort_after(100);
    chunk_issue(1'b0, ChunkCross, 2);
    chunk_issue(1'b1, ChunkCross, 2);
    chunk_settle();
    repeat (4) @(negedge clk);

    passed += chunk_clean;
    failed += u_chunk.failures;
    if (chunk_ended != chunk_issued) begin
      failed++;
      $error("fv_agu: chunk passes ended %0d of %0d, %0d without abort", chunk_ended, chunk_issued,
             chunk_clean);
    end
    $display("fv_agu: chunks, %0d of %0d passes checked whole", chunk_clean, chunk_issued);
    finished++;
  end

  initial begin
    wait (finished == Sizes + 1);
    $display("fv_agu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
