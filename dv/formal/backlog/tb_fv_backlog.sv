// Simulation run of the backlog harness at both proof sizes

module tb_fv_backlog;
  import mk_pkg::*;

  localparam int unsigned Sizes = 2;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned SizeLogN[Sizes] = '{9, 12};
  localparam int unsigned Jobs = 6;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned failed = 0;
  int unsigned finished = 0;
  int unsigned passes = 0;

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
    logic                            hold;
    logic                            room;
    int unsigned                     stall = 0;
    int unsigned                     issued = 0;
    int unsigned                     ended;
    int unsigned                     room_low;

    fv_backlog #(
        .LogN   (LogN),
        .MinLogN(8)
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
        .hold_i           (hold),
        .room_o           (room)
    );

    // Random environment with long twiddle stalls, which build the backlog
    always @(negedge clk) begin
      if (stall != 0) begin
        stall <= stall - 1;
        tw_avail <= 1'b0;
      end else if ($urandom_range(0, 99) < 3) begin
        stall <= $urandom_range(8, 80);
        tw_avail <= 1'b0;
      end else begin
        tw_avail <= ($urandom_range(0, 9) < 8);
      end
      tw_ld_avail <= ($urandom_range(0, 9) < 8);
      st_ready    <= ($urandom_range(0, 9) < 8);
      ld_offer    <= 2'($urandom_range(0, 3)) | 2'($urandom_range(0, 3));
      hold        <= ($urandom_range(0, 9) == 0);
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        ended    <= 0;
        room_low <= 0;
      end else begin
        ended    <= ended + 32'(done);
        room_low <= room_low + 32'(!room);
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
      xform_e xform;

      wait (rst_n);

      // Whole jobs, passes issued back to back
      for (int j = 0; j < Jobs; j++) begin
        xform = xform_e'(j % 4);
        issue(AguLoad, xform, 0, 1'(j == 1), 1'b0);
        for (int unsigned s = 0; s < Stages; s++) begin
          issue(AguStage, xform, StageIdxWidth'(s), 1'b0, 1'($urandom_range(0, 1)));
        end
        issue(AguStore, xform, 0, 1'b0, 1'b0);
      end
      settle();

      // An abort with words in the switcher, then a stage pass after it
      issue(AguStage, XformNttForward, 0, 1'b0, 1'b0);
      repeat ((1 << (LogN - 4)) / 2 + 2) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      settle();
      issue(AguStage, XformNttInverse, StageIdxWidth'(Stages - 1), 1'b0, 1'b0);
      settle();
      repeat (8) @(negedge clk);

      failed += u_fv.failures;
      if (ended != issued) begin
        failed++;
        $error("fv_backlog: N = %0d ended %0d of %0d passes", 1 << LogN, ended, issued);
      end
      passes += ended;
      $display("fv_backlog: N = %0d, %0d passes, peak backlog %0d words, room low for %0d cycles",
               1 << LogN, ended, u_fv.peak_backlog, room_low);
      finished++;
    end
  end

  initial begin
    wait (finished == Sizes);
    $display("fv_backlog: %0d passes, %0d failed", passes, failed);
    $finish;
  end

endmodule
