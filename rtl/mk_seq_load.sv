// Load phase of one scratchpad. It takes jobs in table order at its own
// pointer, sends the DMA load and, through the pass registers, the address
// generator's load pass, and ends when both have finished. A job that fails
// or is aborted while loading drains what it issued before the pointer moves.
// The DMA command valid is a register, and the abort's next value is given
// for the sequencer's port register, so neither leaves through logic.

`include "mk_assert.svh"

module mk_seq_load
  import mk_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Job at the pointer
    output logic [JobIdxWidth-1:0] ptr_o,
    input  logic                   start_i,
    input  logic                   skip_i,
    input  logic                   job_ok_i,
    input  logic                   job_ok_next_i,
    output logic                   idle_o,
    output logic                   run_o,
    output logic                   done_o,
    output logic                   step_o,
    // DMA load
    output logic                   load_valid_o,
    output logic                   load_valid_next_o,
    input  logic                   load_ready_i,
    output logic                   load_abort_o,
    output logic                   load_abort_next_o,
    input  logic                   load_done_i,
    input  logic                   load_fail_i,
    // Load pass
    output logic                   pass_sent_o,
    input  logic                   pass_pending_i,
    input  logic                   pass_taken_i,
    input  logic                   pass_done_i
);

  typedef enum logic [1:0] {
    LoadIdle,
    LoadRun,
    LoadDrain
  } load_state_e;

  load_state_e state_q, state_d;
  logic dma_done_q, agu_done_q, cmd_sent_q, pass_sent_q;
  logic valid_q, valid_d, taken;
  logic [JobIdxWidth-1:0] ptr_q;
  logic run_done, drain_done;

  // A load ends when both the DMA and the address generator have finished
  assign run_done = (dma_done_q || load_done_i) && (agu_done_q || pass_done_i);
  assign drain_done = (dma_done_q || load_done_i || !cmd_sent_q) &&
      (agu_done_q || pass_done_i || !(pass_sent_q || pass_pending_i));

  assign taken = valid_q && load_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoadIdle: begin
        if (start_i) begin
          state_d = LoadRun;
        end
      end
      LoadRun: begin
        if (run_done) begin
          state_d = LoadIdle;
        end else if (!job_ok_i || load_fail_i) begin
          state_d = LoadDrain;
        end
      end
      LoadDrain: begin
        if (drain_done) begin
          state_d = LoadIdle;
        end
      end
      default: state_d = LoadIdle;
    endcase
  end

  // DMA command
  // The valid is offered from the cycle after the start while the job's
  // status is good, and drops in the cycle the status turns.
  assign valid_d = job_ok_next_i && (state_d == LoadRun) &&
      !(((state_q == LoadRun) && cmd_sent_q) || taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      dma_done_q <= 1'b0;
      agu_done_q <= 1'b0;
      cmd_sent_q <= 1'b0;
      pass_sent_q <= 1'b0;
    end else begin
      state_q <= state_d;
      unique case (state_q)
        LoadIdle: begin
          if (start_i) begin
            dma_done_q  <= 1'b0;
            agu_done_q  <= 1'b0;
            cmd_sent_q  <= 1'b0;
            pass_sent_q <= 1'b0;
          end
        end
        LoadRun: begin
          if (taken) begin
            cmd_sent_q <= 1'b1;
          end
          if (pass_taken_i) begin
            pass_sent_q <= 1'b1;
          end
          if (load_done_i) begin
            dma_done_q <= 1'b1;
          end
          if (pass_done_i) begin
            agu_done_q <= 1'b1;
          end
        end
        LoadDrain: begin
          if (pass_taken_i) begin
            pass_sent_q <= 1'b1;
          end
          if (load_done_i) begin
            dma_done_q <= 1'b1;
          end
          if (pass_done_i) begin
            agu_done_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // A job that needs no load here passes straight on
  always_comb begin
    done_o = 1'b0;
    if (skip_i) begin
      done_o = 1'b1;
    end else if (state_q == LoadRun) begin
      done_o = run_done;
    end else if (state_q == LoadDrain) begin
      done_o = drain_done;
    end
  end

  assign step_o = done_o || skip_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (step_o) begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  assign ptr_o = ptr_q;
  assign idle_o = state_q == LoadIdle;
  assign run_o = state_q == LoadRun;
  assign pass_sent_o = pass_sent_q;
  assign load_valid_o = valid_q;
  assign load_valid_next_o = valid_d;
  assign load_abort_o = (state_q != LoadIdle) &&
      (!job_ok_i || load_fail_i || (state_q == LoadDrain));
  // The status part of the abort is given a cycle ahead, as the valid is. A
  // failure that the DMA reports itself reaches the port a cycle later.
  assign load_abort_next_o = ((state_d != LoadIdle) && (!job_ok_next_i || (state_d == LoadDrain))) ||
      ((state_q != LoadIdle) && load_fail_i);

  `MK_ASSERT(SkipWhenIdle, skip_i |-> state_q == LoadIdle && !start_i, clk_i, rst_ni)
  `MK_ASSERT(PassTakenWhileLoading, pass_taken_i |-> state_q != LoadIdle, clk_i, rst_ni)
  `MK_ASSERT(OneLoadPerJob, load_valid_o |-> !cmd_sent_q, clk_i, rst_ni)
  `MK_ASSERT(ValidWhileRunning, load_valid_o == ((state_q == LoadRun) && !cmd_sent_q && job_ok_i),
             clk_i, rst_ni)
  `MK_ASSERT(ValidApartFromAbort, !(load_valid_o && load_abort_o), clk_i, rst_ni)
  // An abort raised beside an offer is raised for that offer's own job
  `MK_ASSERT(AbortGapOwnCommand, load_valid_o && load_abort_next_o |-> !job_ok_next_i, clk_i,
             rst_ni)

endmodule
