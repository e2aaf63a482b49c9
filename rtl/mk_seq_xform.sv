// Pass sequencer of the forward and inverse phases of one job. It hands each
// stage pass to the pass registers of the address generators that run it,
// and hands the next one over as soon as they have room, which is once the
// previous pass has issued its last read, so the next pass's twiddles are
// made while the previous one drains. A failed job stops handing out passes
// and waits for the handed ones.

`include "mk_assert.svh"

module mk_seq_xform
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Job at the compute pointer
    input  logic                          start_i,
    input  logic                          failed_i,
    input  opcode_e                       opcode_i,
    input  log_n_t                        log_n_i,
    // Scratchpad that datapath 0 is routed to now
    input  dp_route_e                     route_i,
    // Address generators, with room in their pass registers
    input  logic      [              1:0] room_i,
    input  logic      [              1:0] pass_done_i,
    output logic                          issue_o,
    output logic      [              1:0] use_o,
    output logic      [StageIdxWidth-1:0] stage_o,
    output xform_e                        xform_o,
    output logic                          operand_b_o,
    output dp_route_e                     route_o,
    output logic      [              1:0] abort_o,
    // Phase state
    output logic                          active_o,
    output logic                          finish_o,
    output logic                          flush_o,
    output logic                          flush_next_o,
    output logic                          spm1_release_o
);

  localparam bit Solo = (NumDatapaths == 1);
  localparam int unsigned PendingWidth = 2;

  typedef enum logic [1:0] {
    CompIdle,
    CompRun,
    CompDrain,
    CompFlush
  } comp_state_e;

  comp_state_e state_q;
  logic inverse_q;
  logic operand_b_q;
  logic [StageIdxWidth-1:0] stage_q;
  logic issued_all_q;
  logic spm1_held_q;
  logic [1:0][PendingWidth-1:0] pending_q, pending_d;
  logic [1:0] use_pass;
  logic [1:0] done;
  logic two_operand;
  logic [StageIdxWidth-1:0] last_stage;
  logic last_pass;
  logic quiet;
  logic issue;
  dp_route_e route;

  assign two_operand = (opcode_i == OpIntMul) || (opcode_i == OpPolyCyclic) ||
      (opcode_i == OpPolyNegacyclic);
  assign last_stage = num_stages(log_n_i) - 1'b1;
  assign last_pass = (stage_q == last_stage) && (inverse_q || !two_operand);

  always_comb begin
    unique case (opcode_i)
      OpNttForward: xform_o = XformNttForward;
      OpNttInverse: xform_o = XformNttInverse;
      default: xform_o = inverse_q ? XformMulInverse : XformMulForward;
    endcase
  end

  // The forward phase of a product runs on both datapaths in lockstep. With
  // one datapath, A runs on address generator 0, B on 1, and B's last stage
  // on both, reading A's word beside B's.
  always_comb begin
    if (!two_operand || inverse_q) begin
      use_pass = 2'b01;
    end else if (!Solo) begin
      use_pass = 2'b11;
    end else if (!operand_b_q) begin
      use_pass = 2'b01;
    end else begin
      use_pass = (stage_q == last_stage) ? 2'b11 : 2'b10;
    end
  end

  always_comb begin
    if (!Solo || !operand_b_q) begin
      route = RouteSpm0;
    end else begin
      route = (use_pass == 2'b11) ? RouteFused : RouteSpm1;
    end
  end

  // Datapath 0 changes scratchpads only between passes, so with one
  // datapath a pass that needs another route waits for the previous to end
  assign issue = (state_q == CompRun) && !issued_all_q && !failed_i &&
      (((room_i | ~use_pass) & 2'b11) == 2'b11) &&
      (!Solo || (route == route_i) || (pending_q == '0));

  // Passes handed out and not yet finished, per address generator
  // Every use of quiet comes when no pass is issued, so it leaves out the
  // issue term and with it the path from the pass registers' room.
  always_comb begin
    quiet = 1'b1;
    for (int s = 0; s < 2; s++) begin
      done[s] = pass_done_i[s] && (pending_q[s] != '0);
      pending_d[s] = pending_q[s] + PendingWidth'(issue && use_pass[s]) - PendingWidth'(done[s]);
      if (pending_q[s] != PendingWidth'(done[s])) begin
        quiet = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CompIdle;
      inverse_q <= 1'b0;
      operand_b_q <= 1'b0;
      stage_q <= '0;
      issued_all_q <= 1'b0;
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
      unique case (state_q)
        CompIdle: begin
          if (start_i) begin
            state_q <= CompRun;
            inverse_q <= 1'b0;
            operand_b_q <= 1'b0;
            stage_q <= '0;
            issued_all_q <= 1'b0;
          end
        end
        CompRun: begin
          if (issue) begin
            if (last_pass) begin
              issued_all_q <= 1'b1;
            end else if (stage_q != last_stage) begin
              stage_q <= stage_q + 1'b1;
            end else if (Solo && !operand_b_q) begin
              operand_b_q <= 1'b1;
              stage_q <= '0;
            end else begin
              inverse_q <= 1'b1;
              operand_b_q <= 1'b0;
              stage_q <= '0;
            end
          end
          if (failed_i) begin
            state_q <= CompDrain;
          end else if (issued_all_q && quiet) begin
            state_q <= CompIdle;
          end
        end
        CompDrain: begin
          // Passes not yet handed out are dropped, handed ones drain
          if (quiet) begin
            state_q <= CompFlush;
          end
        end
        CompFlush: begin
          state_q <= CompIdle;
        end
        default: state_q <= CompIdle;
      endcase
    end
  end

  // Scratchpad 1 stays with a product until its last forward pass has finished
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spm1_held_q <= 1'b0;
    end else if ((state_q == CompIdle) && start_i) begin
      spm1_held_q <= two_operand;
    end else if (spm1_release_o) begin
      spm1_held_q <= 1'b0;
    end
  end

  assign spm1_release_o = spm1_held_q && (((inverse_q || issued_all_q) && done[1] &&
      (pending_d[1] == '0)) || (state_q == CompFlush));

  assign issue_o = issue;
  assign use_o = use_pass;
  assign stage_o = stage_q;
  assign operand_b_o = operand_b_q;
  assign route_o = route;
  assign active_o = state_q != CompIdle;
  assign finish_o = ((state_q == CompRun) && !failed_i && issued_all_q && quiet) ||
      (state_q == CompFlush);
  assign flush_o = state_q == CompFlush;
  assign flush_next_o = (state_q == CompDrain) && quiet;

  for (genvar s = 0; s < 2; s++) begin : g_abort
    assign abort_o[s] = (state_q == CompDrain) && (pending_q[s] != '0);
  end

  `MK_ASSERT(PendingBounded, pending_q[0] <= 2'd2 && pending_q[1] <= 2'd2, clk_i, rst_ni)
  `MK_ASSERT(StartOnlyIdle, start_i |-> state_q == CompIdle, clk_i, rst_ni)
  `MK_ASSERT(FlushFollowsNext, flush_next_o |=> flush_o, clk_i, rst_ni)

endmodule
