// Proof harness of mk_seq: completions in acceptance order, pass offers and scratchpad owners

`include "mk_assert.svh"

// Every choice of the environment is an input that the harness makes legal
// by construction. The harness sees the sequencer through its ports alone.
// Each accepted job gets a 3-bit number, which it carries in its SQ index
// and in bits 5:3 of its operand and result addresses, so every load and
// store command names its job. Bit 12 of each address is free, which makes
// the ranges of two jobs overlap or not and so drives the memory ordering.
module fv_mk_seq
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    // Groups of checks that a proof can leave out: the jobs, the pass
    // register's offers, and the offers' timing against the generators
    parameter bit JobChecks = 1'b1,
    parameter bit OfferChecks = 1'b1,
    parameter bit TimingChecks = 1'b1,
    // One makes every unit of the environment answer at its first legal
    // cycle without errors, and every job a good forward NTT of queue 0,
    // leaving the job timing and the aborts free. Only the deep cover uses
    // it, to reach good completions in few solver steps.
    parameter bit Directed = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Jobs
    input  logic                         job_valid_i,
    input  logic    [          2:0]      job_opcode_i,
    input  logic                         job_large_i,
    input  logic    [          1:0]      job_a_words_i,
    input  logic    [          1:0]      job_b_words_i,
    input  logic    [          2:0]      job_far_i,
    input  logic    [          1:0]      job_queue_i,
    input  logic                         job_irq_i,
    input  logic                         job_desc_error_i,
    input  logic                         job_fetch_aborted_i,
    input  logic                         done_ready_i,
    input  logic    [NumQueues-1:0]      abort_i,
    // Operand loads
    input  logic    [          1:0]      load_ready_i,
    input  logic    [          1:0]      load_end_i,
    input  logic    [          1:0][1:0] load_error_i,
    // Address generators
    input  logic    [          1:0]      issue_end_i,
    input  logic    [          1:0]      pass_end_i,
    input  logic                         store_read_i,
    input  logic                         store_last_i,
    // Result store and carry resolution
    input  logic                         store_ready_i,
    input  logic                         store_end_i,
    input  logic    [          1:0]      store_error_i,
    input  logic                         crr_end_i,
    input  logic                         crr_overflow_i,
    input  logic                         crr_ready_i,
    input  logic                         dma_pts_ready_i,
    input  logic    [          1:0]      ecc_fatal_i,
    // Jobs completed
    output logic                         completed_o,
    output status_e                      completed_status_o
);

  localparam int unsigned MaxLogN = 8;
  localparam int unsigned NumSpms = 2;
  localparam int unsigned IdWidth = 3;
  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned IdLsb = 3;
  localparam int unsigned FarBit = 12;
  localparam int unsigned OpenWidth = IdWidth;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [OpenWidth-1:0] open_t;

  // Kinds of pass that the address generator model keeps apart
  typedef enum logic [1:0] {
    KindOther,
    KindStore,
    KindLastForward
  } pass_kind_e;

  function automatic id_t addr_id(input logic [HostAddrWidth-1:0] addr);
    return addr[IdLsb+:IdWidth];
  endfunction

  function automatic logic [HostAddrWidth-1:0] job_addr(input id_t id, input logic far);
    logic [HostAddrWidth-1:0] addr;
    addr = '0;
    addr[IdLsb+:IdWidth] = id;
    addr[FarBit] = far;
    return addr;
  endfunction

  function automatic pass_kind_e pass_kind(input pass_cmd_t cmd);
    if (cmd.op == AguStore) begin
      return KindStore;
    end
    if ((cmd.op == AguStage) && (cmd.xform == XformMulForward) && (cmd.stage == num_stages(
            cmd.log_n
        ) - 1'b1)) begin
      return KindLastForward;
    end
    return KindOther;
  endfunction

  function automatic logic two_operand(input logic [7:0] opcode);
    return (opcode == 8'(OpIntMul)) || (opcode == 8'(OpPolyCyclic)) ||
        (opcode == 8'(OpPolyNegacyclic));
  endfunction

  // Environment choices
  logic [1:0] load_ready_pick;
  logic [1:0] load_end_pick;
  logic [1:0] issue_end_pick;
  logic [1:0] pass_end_pick;
  logic store_read_pick;
  logic store_last_pick;
  logic store_ready_pick;
  logic store_end_pick;
  logic crr_end_pick;
  logic crr_ready_pick;
  logic pts_ready_pick;
  logic done_ready_pick;
  logic [1:0] ecc_fatal_pick;
  logic crr_overflow_pick;
  logic [1:0] store_error_pick;
  logic [1:0][1:0] load_error_pick;

  if (Directed) begin : g_directed
    assign load_ready_pick = '1;
    assign load_end_pick = '1;
    assign issue_end_pick = '1;
    assign pass_end_pick = '1;
    assign store_read_pick = '1;
    assign store_last_pick = '1;
    assign store_ready_pick = '1;
    assign store_end_pick = '1;
    assign crr_end_pick = '1;
    assign crr_ready_pick = '1;
    assign pts_ready_pick = '1;
    assign done_ready_pick = '1;
    assign ecc_fatal_pick = '0;
    assign crr_overflow_pick = '0;
    assign store_error_pick = '0;
    assign load_error_pick = '0;

    logic unused_choices;
    assign unused_choices = ^{
      load_ready_i,
      load_end_i,
      issue_end_i,
      pass_end_i,
      store_read_i,
      store_last_i,
      store_ready_i,
      store_end_i,
      crr_end_i,
      crr_ready_i,
      dma_pts_ready_i,
      done_ready_i,
      ecc_fatal_i,
      crr_overflow_i,
      store_error_i,
      load_error_i
    };
  end else begin : g_free
    assign load_ready_pick = load_ready_i;
    assign load_end_pick = load_end_i;
    assign issue_end_pick = issue_end_i;
    assign pass_end_pick = pass_end_i;
    assign store_read_pick = store_read_i;
    assign store_last_pick = store_last_i;
    assign store_ready_pick = store_ready_i;
    assign store_end_pick = store_end_i;
    assign crr_end_pick = crr_end_i;
    assign crr_ready_pick = crr_ready_i;
    assign pts_ready_pick = dma_pts_ready_i;
    assign done_ready_pick = done_ready_i;
    assign ecc_fatal_pick = ecc_fatal_i;
    assign crr_overflow_pick = crr_overflow_i;
    assign store_error_pick = store_error_i;
    assign load_error_pick = load_error_i;
  end

  // Jobs accepted and completed
  id_t accepted_q;
  id_t completed_q;
  open_t open_q;
  logic job_valid;
  job_t job;
  // Ordinary jobs only, so every item carries a zero step
  step_job_t item;
  logic done_valid;
  job_done_t done;
  logic completion;

  assign job_valid  = job_valid_i && (32'(open_q) < JobSlots);
  assign item = '{step: '0, job: job};
  assign completion = done_valid && done_ready_pick;

  always_comb begin
    job = '0;
    job.queue = Directed ? 2'd0 : job_queue_i;
    job.sq_index = RingIdxWidth'(accepted_q);
    job.desc_error = Directed ? 1'b0 : job_desc_error_i;
    job.fetch_aborted = Directed ? 1'b0 : job_fetch_aborted_i;
    job.desc.opcode = Directed ? 8'(OpNttForward) : 8'(job_opcode_i);
    job.desc.flags = {7'b0, job_irq_i};
    job.desc.log_n = (job_large_i && !Directed) ? 8'(MaxLogN + 1) : 8'(MaxLogN);
    job.desc.digit_bits = (job.desc.opcode == 8'(OpIntMul)) ? 8'(MinDigitBits) : 8'd0;
    job.desc.tag = 32'(accepted_q);
    job.desc.a_addr = job_addr(accepted_q, job_far_i[0]);
    job.desc.a_len = OperandLenWidth'({job_a_words_i, 3'b000}) + OperandLenWidth'(8);
    job.desc.r_addr = job_addr(accepted_q, job_far_i[2]);
    if (two_operand(job.desc.opcode)) begin
      job.desc.b_addr = job_addr(accepted_q, job_far_i[1]);
      job.desc.b_len  = OperandLenWidth'({job_b_words_i, 3'b000}) + OperandLenWidth'(8);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      completed_q <= '0;
      open_q <= '0;
    end else begin
      if (job_valid) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (completion) begin
        completed_q <= completed_q + 1'b1;
      end
      open_q <= open_q + open_t'(job_valid) - open_t'(completion);
    end
  end

  // Device under test
  logic       [NumSpms-1:0] load_valid;
  logic       [NumSpms-1:0] load_ready;
  load_cmd_t  [NumSpms-1:0] load_cmd;
  logic       [NumSpms-1:0] load_abort;
  logic       [NumSpms-1:0] load_done;
  status_e    [NumSpms-1:0] load_status;
  logic       [NumSpms-1:0] pass_valid;
  logic       [NumSpms-1:0] pass_ready;
  pass_cmd_t  [NumSpms-1:0] pass_cmd;
  logic       [NumSpms-1:0] pass_abort;
  logic       [NumSpms-1:0] pass_done;
  logic                     store_valid;
  logic                     store_ready;
  store_cmd_t               store_cmd;
  logic                     store_abort;
  logic                     store_done;
  status_e                  store_status;
  logic                     crr_start;
  logic                     crr_done;
  logic                     crr_overflow;
  logic                     crr_ready;
  logic                     spm_st_issue;
  logic                     spm_st_valid;
  logic       [NumSpms-1:0] st_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  mk_seq #(
      .NumDatapaths(NumDatapaths),
      .CarrySupport(1'b1),
      .MaxLogN     (MaxLogN)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid),
      .job_i           (item),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready_pick),
      .done_o          (done),
      .abort_i         (abort_i),
      .load_valid_o    (load_valid),
      .load_ready_i    (load_ready),
      .load_cmd_o      (load_cmd),
      .load_plan_o     (),
      .load_abort_o    (load_abort),
      .load_done_i     (load_done),
      .load_status_i   (load_status),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_cmd_o      (pass_cmd),
      .pass_abort_o    (pass_abort),
      .pass_done_i     (pass_done),
      .store_valid_o   (store_valid),
      .store_ready_i   (store_ready),
      .store_cmd_o     (store_cmd),
      .store_runs_o    (),
      .store_abort_o   (store_abort),
      .store_done_i    (store_done),
      .store_status_i  (store_status),
      .crr_start_o     (crr_start),
      .crr_digit_bits_o(),
      .crr_log_n_o     (),
      .crr_out_bytes_o (),
      .crr_chain_o     (),
      .crr_more_o      (),
      .crr_done_i      (crr_done),
      .crr_overflow_i  (crr_overflow),
      .spm_st_issue_i  (spm_st_issue),
      .spm_st_valid_i  (spm_st_valid),
      .crr_in_ready_i  (crr_ready),
      .dma_pts_ready_i (pts_ready_pick),
      .crr_in_issue_o  (),
      .crr_in_valid_o  (),
      .dma_pts_issue_o (),
      .dma_pts_valid_o (),
      .st_ready_o      (st_ready),
      .st_spm_o        (),
      .ecc_fatal_i     (ecc_fatal_pick),
      .ecc_corrected_i ('0),
      .tw_flush_o      (),
      .dp_route_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Operand loads
  // A channel takes one command at a time and ends it in a later cycle
  // with any status. The DMA reports a load that saw its abort as ABORTED
  // unless an error came first, and the model leaves that choice free too.
  logic [NumSpms-1:0] load_busy_q;
  logic [NumSpms-1:0] load_take;

  for (genvar s = 0; s < NumSpms; s++) begin : g_load
    assign load_ready[s] = !load_busy_q[s] && load_ready_pick[s];
    assign load_take[s]  = load_valid[s] && load_ready[s];
    assign load_done[s]  = load_busy_q[s] && load_end_pick[s];

    always_comb begin
      unique case (load_error_pick[s])
        2'd1: load_status[s] = StReadError;
        2'd2: load_status[s] = StNoncanonical;
        2'd3: load_status[s] = StAborted;
        default: load_status[s] = StOk;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_busy_q[s] <= 1'b0;
      end else if (load_take[s]) begin
        load_busy_q[s] <= 1'b1;
      end else if (load_done[s]) begin
        load_busy_q[s] <= 1'b0;
      end
    end
  end

  // Address generators
  // Each has an issue slot and a completion slot as mk_agu does: a command
  // is taken while the issue slot is empty, moves on once the completion
  // slot is empty, and ends there in any later cycle. The ready is a register
  // that leaves the abort out, so it can be high beside an abort. An abort
  // ends the issue slot at once. Store reads come from the issue
  // slot of generator 0 while its consumer is ready, and the pass ends with
  // its last read.
  logic       [       NumSpms-1:0] a_active_q;
  logic       [       NumSpms-1:0] a_abort_q;
  pass_kind_e [       NumSpms-1:0] a_kind_q;
  logic       [       NumSpms-1:0] b_active_q;
  pass_kind_e [       NumSpms-1:0] b_kind_q;
  pass_kind_e [       NumSpms-1:0] done_kind_q;
  logic       [       NumSpms-1:0] done_q;
  logic       [       NumSpms-1:0] pass_take;
  logic       [       NumSpms-1:0] a_go;
  logic       [       NumSpms-1:0] a_stop;
  logic       [       NumSpms-1:0] a_finish;
  logic       [       NumSpms-1:0] b_finish;
  logic                            st_issue;
  logic                            st_issue_q;
  logic       [SpmReadLatency-1:0] st_pipe_q;

  assign st_issue = a_go[0] && !a_stop[0] && (a_kind_q[0] == KindStore) && store_read_pick &&
      st_ready[0];

  for (genvar s = 0; s < NumSpms; s++) begin : g_agu
    assign pass_ready[s] = !a_active_q[s];
    assign pass_take[s] = pass_valid[s] && pass_ready[s];
    assign a_go[s] = a_active_q[s] && !b_active_q[s];
    assign a_stop[s] = a_abort_q[s] || pass_abort[s];
    assign b_finish[s] = b_active_q[s] && pass_end_pick[s];
    assign pass_done[s] = done_q[s];

    if (s == 0) begin : g_store_end
      assign a_finish[s] = a_go[s] && (a_stop[s] ||
          ((a_kind_q[s] == KindStore) ? (st_issue && store_last_pick) : issue_end_pick[s]));
    end else begin : g_end
      assign a_finish[s] = a_go[s] && (a_stop[s] || issue_end_pick[s]);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_active_q[s] <= 1'b0;
        a_abort_q[s] <= 1'b0;
        a_kind_q[s] <= KindOther;
        b_active_q[s] <= 1'b0;
        b_kind_q[s] <= KindOther;
        done_kind_q[s] <= KindOther;
        done_q[s] <= 1'b0;
      end else begin
        if (pass_take[s]) begin
          a_active_q[s] <= 1'b1;
          a_abort_q[s]  <= 1'b0;
          a_kind_q[s]   <= pass_kind(pass_cmd[s]);
        end else if (a_finish[s]) begin
          a_active_q[s] <= 1'b0;
        end else if (pass_abort[s] && a_active_q[s]) begin
          a_abort_q[s] <= 1'b1;
        end

        if (a_finish[s]) begin
          b_active_q[s] <= 1'b1;
          b_kind_q[s]   <= a_kind_q[s];
        end else if (b_finish[s]) begin
          b_active_q[s] <= 1'b0;
        end

        done_q[s] <= b_finish[s];
        done_kind_q[s] <= b_kind_q[s];
      end
    end
  end

  // Store reads reach the sequencer a cycle after they issue and their
  // words SpmReadLatency cycles after that
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_issue_q <= 1'b0;
      st_pipe_q  <= '0;
    end else begin
      st_issue_q <= st_issue;
      st_pipe_q  <= {st_pipe_q[SpmReadLatency-2:0], st_issue_q};
    end
  end

  assign spm_st_issue = st_issue_q;
  assign spm_st_valid = st_pipe_q[SpmReadLatency-1];

  // Result store
  logic store_busy_q;
  logic store_take;

  assign store_ready = !store_busy_q && store_ready_pick;
  assign store_take  = store_valid && store_ready;
  assign store_done  = store_busy_q && store_end_pick;

  always_comb begin
    unique case (store_error_pick)
      2'd1: store_status = StWriteError;
      2'd2: store_status = StAborted;
      default: store_status = StOk;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q <= 1'b0;
    end else if (store_take) begin
      store_busy_q <= 1'b1;
    end else if (store_done) begin
      store_busy_q <= 1'b0;
    end
  end

  // Carry resolution
  // It runs from its start to its done, which comes only after the last
  // store read, and an abort of the store empties it without a done
  logic crr_active_q;
  logic crr_fed_q;

  assign crr_done = crr_active_q && crr_fed_q && crr_end_pick;
  assign crr_overflow = crr_done && crr_overflow_pick;
  assign crr_ready = crr_active_q && crr_ready_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crr_active_q <= 1'b0;
      crr_fed_q <= 1'b0;
    end else if (crr_start) begin
      crr_active_q <= 1'b1;
      crr_fed_q <= 1'b0;
    end else if (crr_done || store_abort) begin
      crr_active_q <= 1'b0;
    end else if (st_issue && store_last_pick) begin
      crr_fed_q <= 1'b1;
    end
  end

  // Phases seen per job
  // A scratchpad's holder is the job of its last load command. It lets go
  // when the store pass (scratchpad 0) or the last forward pass on
  // generator 1 (scratchpad 1) ends, or when it completes. A load command
  // that arrives while another job holds the scratchpad marks the holder,
  // and a marked job must not complete with a good status. A job that
  // fails lets go inside the sequencer, where the ports do not show it, so
  // a later load marks it, which is harmless because it never completes
  // good. The mark must go with the holder's completion because its number
  // comes back with a later job.
  logic [NumSpms-1:0] holder_valid_q;
  id_t [NumSpms-1:0] holder_q;
  logic [NumSpms-1:0][Ids-1:0] intruded_q;
  logic [Ids-1:0] needs_b_q;
  logic [NumSpms-1:0][Ids-1:0] loaded_q;
  logic [Ids-1:0] stored_q;
  logic [NumSpms-1:0] release_spm;
  id_t [NumSpms-1:0] load_id;
  id_t store_id;
  id_t done_id;

  assign release_spm[0] = done_q[0] && (done_kind_q[0] == KindStore);
  assign release_spm[1] = done_q[1] && (done_kind_q[1] == KindLastForward);
  assign store_id = addr_id(store_cmd.addr);
  assign done_id = id_t'(done.sq_index);

  for (genvar s = 0; s < NumSpms; s++) begin : g_holder
    assign load_id[s] = addr_id(load_cmd[s].addr);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        holder_valid_q[s] <= 1'b0;
        holder_q[s] <= '0;
        intruded_q[s] <= '0;
        loaded_q[s] <= '0;
      end else begin
        if (job_valid) begin
          intruded_q[s][accepted_q] <= 1'b0;
          loaded_q[s][accepted_q]   <= 1'b0;
        end
        if (load_take[s]) begin
          holder_valid_q[s] <= 1'b1;
          holder_q[s] <= load_id[s];
          loaded_q[s][load_id[s]] <= 1'b1;
          if (holder_valid_q[s] && (holder_q[s] != load_id[s])) begin
            intruded_q[s][holder_q[s]] <= 1'b1;
          end
        end else if (release_spm[s] || (completion && (done_id == holder_q[s]))) begin
          holder_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      needs_b_q <= '0;
      stored_q  <= '0;
    end else begin
      if (job_valid) begin
        needs_b_q[accepted_q] <= two_operand(job.desc.opcode);
        stored_q[accepted_q]  <= 1'b0;
      end
      if (store_take) begin
        stored_q[store_id] <= 1'b1;
      end
    end
  end

  // Checks as plain expressions
  logic completion_order;
  logic owner_alone;
  logic phases_seen;
  logic [NumSpms-1:0] offer_held;
  logic [NumSpms-1:0] offer_taken;
  logic [NumSpms-1:0] offer_apart;
  logic [NumSpms-1:0] offered_q;
  logic lockstep;
  logic [NumSpms-1:0] pass_legal;
  logic [NumSpms-1:0] held_q;
  pass_cmd_t [NumSpms-1:0] held_cmd_q;
  logic [NumSpms-1:0] lockstep_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_cmd_q <= '0;
      offered_q <= '0;
    end else begin
      held_q <= pass_valid & ~pass_ready;
      held_cmd_q <= pass_cmd;
      offered_q <= pass_valid;
    end
  end

  assign completion_order = !completion || ((open_q != '0) &&
      (done.sq_index == RingIdxWidth'(completed_q)));
  assign owner_alone = !completion || (done.status != StOk) ||
      (!intruded_q[0][done_id] && !intruded_q[1][done_id]);
  assign phases_seen = !completion || (done.status != StOk) ||
      (loaded_q[0][done_id] && (loaded_q[1][done_id] || !needs_b_q[done_id]) &&
       stored_q[done_id]);

  // A product's forward stages run on both generators at once, and with one
  // datapath only the fused last stage of operand B does
  for (genvar s = 0; s < NumSpms; s++) begin : g_offer
    assign offer_held[s] = !held_q[s] || (pass_valid[s] && (pass_cmd[s] == held_cmd_q[s]));
    assign offer_taken[s] = !pass_valid[s] || pass_ready[s];
    // The abort leaves a register, so one raised beside an offer shows a cycle later
    assign offer_apart[s] = !pass_abort[s] || !(pass_valid[s] || offered_q[s]);
    assign lockstep_pass[s] = (pass_cmd[s].op == AguStage) &&
        (pass_cmd[s].xform == XformMulForward) && ((NumDatapaths == 2) ||
        (pass_cmd[s].operand_b && (pass_cmd[s].stage == num_stages(
        pass_cmd[s].log_n
    ) - 1'b1)));
    assign pass_legal[s] = !pass_valid[s] || ((pass_cmd[s].op != AguIdle) &&
        (pass_cmd[s].log_n == log_n_t'(MaxLogN)) && ((s == 0) || (pass_cmd[s].op != AguStore)) &&
        ((pass_cmd[s].op != AguStage) || (pass_cmd[s].stage < num_stages(
        pass_cmd[s].log_n
    ))));
  end

  assign lockstep = ((pass_valid[0] && lockstep_pass[0]) || (pass_valid[1] && lockstep_pass[1]))
      ? (pass_valid == 2'b11) && (pass_cmd[0] == pass_cmd[1]) : 1'b1;

  assign completed_o = completion;
  assign completed_status_o = done.status;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  if (JobChecks) begin : g_job_checks
    always_comb begin
      if (rst_ni) begin
        CompletionOrder : assert (completion_order);
        OwnerAlone : assert (owner_alone);
        PhasesSeen : assert (phases_seen);
      end
    end
  end

  if (OfferChecks) begin : g_offer_checks
    always_comb begin
      if (rst_ni) begin
        OfferHeld0 : assert (offer_held[0]);
        OfferHeld1 : assert (offer_held[1]);
        PassLegal0 : assert (pass_legal[0]);
        PassLegal1 : assert (pass_legal[1]);
      end
    end
  end

  if (TimingChecks) begin : g_timing_checks
    always_comb begin
      if (rst_ni) begin
        OfferTaken0 : assert (offer_taken[0]);
        OfferTaken1 : assert (offer_taken[1]);
        OfferApart0 : assert (offer_apart[0]);
        OfferApart1 : assert (offer_apart[1]);
        Lockstep : assert (lockstep);
      end
    end
  end

  // Reachability
  logic last_done_q;
  logic last_good_q;
  logic aborted_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_done_q <= 1'b0;
      last_good_q <= 1'b0;
      aborted_seen_q <= 1'b0;
    end else begin
      last_done_q <= completion;
      if (completion) begin
        last_good_q <= (done.status == StOk);
        aborted_seen_q <= aborted_seen_q || (done.status == StAborted);
      end
    end
  end

  if (Directed) begin : g_deep_covers
    always @(posedge clk_i) begin
      if (rst_ni) begin
        cover (completion && (done.status == StOk));
        cover (completion && (done.status == StOk) && last_good_q);
        cover (completion && (done.status == StOk) && aborted_seen_q);
      end
    end
  end else begin : g_covers
    always @(posedge clk_i) begin
      if (rst_ni) begin
        cover (completion && (done.status == StAborted) && loaded_q[0][done_id]);
        cover (completion && last_done_q);
        cover (completion && (done.status == StReadError));
      end
    end
  end
`else
  int unsigned failures = 0;

  CompletionOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion |-> open_q != '0 && done.sq_index == RingIdxWidth'(completed_q))
  else begin
    failures++;
    $error("%m: completion of job %0d where job %0d of %0d open was next", $sampled(done.sq_index),
           $sampled(completed_q), $sampled(open_q));
  end

  OwnerAloneSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion && done.status == StOk |-> !intruded_q[0][done_id] && !intruded_q[1][done_id])
  else begin
    failures++;
    $error("%m: job %0d completed good after another job loaded its scratchpad", $sampled(done_id));
  end

  PhasesSeenSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion && done.status == StOk |-> loaded_q[0][done_id]
      && (loaded_q[1][done_id] || !needs_b_q[done_id]) && stored_q[done_id])
  else begin
    failures++;
    $error("%m: job %0d completed good without its loads or store", $sampled(done_id));
  end

  for (genvar s = 0; s < NumSpms; s++) begin : g_offer_check
    OfferHeldSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pass_valid[s] && !pass_ready[s] |=> pass_valid[s] && $stable(
        pass_cmd[s]
    ))
    else begin
      failures++;
      $error("%m: pass offer of generator %0d dropped or changed", s);
    end

    OfferTakenSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid[s] |-> pass_ready[s])
    else begin
      failures++;
      $error("%m: pass offer of generator %0d waits", s);
    end

    PassLegalSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_legal[s])
    else begin
      failures++;
      $error("%m: generator %0d offered op %0d stage %0d", s, pass_cmd[s].op, pass_cmd[s].stage);
    end

    OfferApartSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pass_valid[s] |-> !pass_abort[s] ##1 !pass_abort[s])
    else begin
      failures++;
      $error("%m: pass offer of generator %0d beside its abort", s);
    end
  end

  LockstepSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lockstep)
  else begin
    failures++;
    $error("%m: one half of a lockstep stage offered alone");
  end

  logic unused_checks;
  assign unused_checks = ^{completion_order, owner_alone, phases_seen, offer_held, offer_taken,
                           offer_apart};
`endif

  logic unused_outputs;
  assign unused_outputs = ^{load_abort, store_cmd.len, store_cmd.is_int, store_cmd.log_n,
                            done.tag, done.irq, done.ecc_count, done.queue};

endmodule
