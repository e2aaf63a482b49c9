// Sequencer: the in-order job table and the phases of every job.
// Jobs enter the table in acceptance order, get their checks, and then pass
// load, forward, inverse, store and complete, each phase taking jobs in table
// order. A scratchpad is owned by one job at a time (scratchpad 0 from the A
// load to the last store read, scratchpad 1 from the B load to the end of the
// forward phase), so the next job's B load runs under the previous inverse.
// With one datapath, A's forward stages run first, then B's on scratchpad 1,
// whose last stage is fused with the product, and twisted loads wait for the
// datapath to be free. The steps of a large job are items of the table too.
// A sub-job is an ordinary job whose passes carry the large job's factors,
// and a chunk step is run by the chunk engine once it is the oldest item,
// while the phases above wait at it.
`include "mk_assert.svh"

module mk_seq
  import mk_pkg::*;
  import mk_seq_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter bit CarrySupport = 1'b1,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned StSpmCopies = 5,
    localparam int unsigned NumSpms = 2
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Jobs from the queues
    input  logic                                                    job_valid_i,
    input  step_job_t                                               job_i,
    output logic                                                    done_valid_o,
    input  logic                                                    done_ready_i,
    output job_done_t                                               done_o,
    input  logic        [     NumQueues-1:0]                        abort_i,
    // Operand loads
    output logic        [       NumSpms-1:0]                        load_valid_o,
    input  logic        [       NumSpms-1:0]                        load_ready_i,
    output load_cmd_t   [       NumSpms-1:0]                        load_cmd_o,
    output load_plan_t  [       NumSpms-1:0]                        load_plan_o,
    output logic        [       NumSpms-1:0]                        load_abort_o,
    input  logic        [       NumSpms-1:0]                        load_done_i,
    input  status_e     [       NumSpms-1:0]                        load_status_i,
    // Address generator passes, one per scratchpad
    output logic        [       NumSpms-1:0]                        pass_valid_o,
    input  logic        [       NumSpms-1:0]                        pass_ready_i,
    output pass_cmd_t   [       NumSpms-1:0]                        pass_cmd_o,
    output logic        [       NumSpms-1:0]                        pass_abort_o,
    input  logic        [       NumSpms-1:0]                        pass_done_i,
    // Result store
    output logic                                                    store_valid_o,
    input  logic                                                    store_ready_i,
    output store_cmd_t                                              store_cmd_o,
    output chunk_plan_t                                             store_runs_o,
    output logic                                                    store_abort_o,
    input  logic                                                    store_done_i,
    input  status_e                                                 store_status_i,
    // Carry resolution
    output logic                                                    crr_start_o,
    output digit_bits_t                                             crr_digit_bits_o,
    output log_n_t                                                  crr_log_n_o,
    output logic        [ResultLenWidth-1:0]                        crr_out_bytes_o,
    output logic                                                    crr_chain_o,
    output logic                                                    crr_more_o,
    output logic                                                    crr_abort_o,
    input  logic                                                    crr_done_i,
    input  logic                                                    crr_overflow_i,
    // Store reads of scratchpad st_spm_o to carry resolution or straight to the DMA
    output logic        [   StSpmCopies-1:0]                        st_spm_o,
    input  logic                                                    spm_st_issue_i,
    input  logic                                                    spm_st_valid_i,
    input  logic                                                    crr_in_ready_i,
    input  logic                                                    dma_pts_ready_i,
    output logic                                                    crr_in_issue_o,
    output logic                                                    crr_in_valid_o,
    output logic                                                    dma_pts_issue_o,
    output logic                                                    dma_pts_valid_o,
    output logic        [       NumSpms-1:0]                        st_ready_o,
    // Scratchpad errors, aligned with read data
    input  logic        [       NumSpms-1:0]                        ecc_fatal_i,
    input  logic        [       NumSpms-1:0][EccWordCountWidth-1:0] ecc_corrected_i,
    // Twiddle generator
    output logic                                                    tw_flush_o,
    // Scratchpad of datapath 0, one copy per group of its receivers
    output dp_route_e   [ DpRouteCopies-1:0]                        dp_route_o
);

  // Copies of the job at each load pointer and at the compute pointer
  localparam int unsigned PassJobCopies = NumSpms + 1;
  localparam int unsigned ComputeCopy = NumSpms;
  localparam bit Solo = (NumDatapaths == 1);

  // Checks
  logic    chk_valid;
  job_t    chk_job;
  status_e chk_status;
  logic [EndWidth-1:0] chk_a_end, chk_b_end, chk_r_end;
  logic step_valid_q;
  step_t step_in_q, chk_step;

  // Chunk engine
  logic chunk_active, chunk_done, chunk_waiting, chunk_start, chunk_skip;
  logic [NumSpms-1:0] chunk_load_valid, chunk_load_abort;
  logic [NumSpms-1:0] chunk_load_valid_next, chunk_load_abort_next, chunk_load_issue;
  load_cmd_t  chunk_load_cmd;
  load_plan_t chunk_load_plan;
  logic [NumSpms-1:0] chunk_pass_offer, chunk_pass_grant, chunk_pass_taken, chunk_pass_abort;
  pass_cmd_t [NumSpms-1:0] chunk_pass_cmd;
  logic chunk_store_valid, chunk_store_abort;
  store_cmd_t  chunk_store_cmd;
  chunk_plan_t chunk_store_runs;
  logic chunk_crr_start, chunk_crr_chain, chunk_crr_more, chunk_crr_last;
  digit_bits_t chunk_crr_digit_bits;
  log_n_t chunk_crr_log_n;
  logic [ResultLenWidth-1:0] chunk_crr_out_bytes;
  logic chunk_st_spm, chunk_st_int, chunk_route_turn, chunk_route_spm;
  logic chunk_tw_flush, chunk_tw_flush_next;
  logic st_reads_idle;
  logic [JobSlots-1:0] slot_ok_next;

  mk_seq_check #(
      .CarrySupport(CarrySupport),
      .MaxLogN     (MaxLogN),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(job_valid_i),
      .job_i      (job_i.job),
      .job_valid_o(chk_valid),
      .job_o      (chk_job),
      .status_o   (chk_status),
      .a_end_o    (chk_a_end),
      .b_end_o    (chk_b_end),
      .r_end_o    (chk_r_end)
  );

  // The step travels beside the job through the checks' first two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      step_in_q <= job_i.step;
    end
    if (step_valid_q) begin
      chk_step <= step_in_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Job table
  slot_t   [JobSlots-1:0] slots;
  status_e [JobSlots-1:0] slot_status;
  logic    [JobSlots-1:0] slot_valid;
  logic [JobSlots-1:0] slot_load_a_done, slot_load_b_done, slot_compute_done, slot_store_done;
  logic [JobSlots-1:0] slot_chunk_done;
  slot_idx_t head_ptr;
  slot_idx_t compute_ptr_q;
  logic [JobSlots-1:0] hazard_a, hazard_b;
  logic alloc;
  logic [JobSlots-1:0] store_done_set;
  logic [JobSlots-1:0] writes_open;

  assign alloc = chk_valid;

  function automatic logic is_two_operand(input opcode_e opcode);
    return (opcode == OpIntMul) || (opcode == OpPolyCyclic) || (opcode == OpPolyNegacyclic);
  endfunction

  // ---------------------------------------------------------------------------
  // Phase engines
  // Scratchpad ownership
  logic spm0_busy_q, spm1_busy_q;
  logic spm0_release, spm1_release;
  logic [JobSlots-1:0] slot_loaded_a, slot_loaded_b;

  // Load phases, index 0 loads A into scratchpad 0, index 1 loads B into scratchpad 1
  logic [NumSpms-1:0] load_idle, load_run, load_pass_sent, load_step;
  logic [NumSpms-1:0] load_ord_valid, load_ord_abort, load_job_ok, load_job_ok_next;
  logic [NumSpms-1:0] load_ord_valid_next, load_ord_abort_next;
  logic [NumSpms-1:0] load_pass_pending, load_pass_taken;
  slot_idx_t [NumSpms-1:0] load_ptr;
  logic [NumSpms-1:0] load_done_set;
  logic [NumSpms-1:0] load_needed, load_ready_to_start;
  logic [NumSpms-1:0] load_twist;
  logic load_a_can_start;
  logic dp_free_a, dp_free_b;
  logic [NumSpms-1:0] load_fail;
  status_e [NumSpms-1:0] load_fail_status;

  // ---------------------------------------------------------------------------
  // Loads
  logic [NumSpms-1:0] load_ptr_advance;
  logic [NumSpms-1:0] load_start;

  assign load_start = load_idle & load_ready_to_start;

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      automatic slot_idx_t e = load_ptr[s];
      automatic
      logic
      has_job = slot_valid[e] && ((s == 0) ? !slot_load_a_done[e] : !slot_load_b_done[e]);
      load_needed[s] = has_job && (slot_status[e] == StOk) && !slots[e].chunk &&
          ((s == 0) || is_two_operand(slots[e].opcode));
      load_twist[s] = slots[e].opcode == OpPolyNegacyclic;
      // A job that needs no load here passes straight on, a chunk step once it has run
      load_ptr_advance[s] = has_job && !load_needed[s] && load_idle[s] &&
          (!slots[e].chunk || slot_chunk_done[e]);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      load_fail[s] = load_done_i[s] && (load_status_i[s] != StOk);
      load_fail_status[s] = load_status_i[s];
    end
  end

  for (genvar s = 0; s < NumSpms; s++) begin : g_load
    assign load_job_ok[s] = slot_status[load_ptr[s]] == StOk;
    assign load_job_ok_next[s] = slot_ok_next[load_ptr[s]];

    mk_seq_load u_load (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ptr_o            (load_ptr[s]),
        .start_i          (load_idle[s] && load_ready_to_start[s]),
        .skip_i           (load_ptr_advance[s]),
        .job_ok_i         (load_job_ok[s]),
        .job_ok_next_i    (load_job_ok_next[s]),
        .idle_o           (load_idle[s]),
        .run_o            (load_run[s]),
        .done_o           (load_done_set[s]),
        .step_o           (load_step[s]),
        .load_valid_o     (load_ord_valid[s]),
        .load_valid_next_o(load_ord_valid_next[s]),
        .load_ready_i     (load_ready_i[s]),
        .load_abort_o     (load_ord_abort[s]),
        .load_abort_next_o(load_ord_abort_next[s]),
        .load_done_i      (load_done_i[s]),
        .load_fail_i      (load_fail[s]),
        .pass_sent_o      (load_pass_sent[s]),
        .pass_pending_i   (load_pass_pending[s]),
        .pass_taken_i     (load_pass_taken[s]),
        .pass_done_i      (pass_done_i[s])
    );
  end

  // Load ports
  // Command, valid and abort leave from registers. An ordinary load's command
  // follows the job at the pointer while the load is idle and holds from its
  // start, a cycle before it is offered. A chunk load's command is taken as
  // the chunk engine issues it. Valid and abort load their next values, so
  // they rise and fall in the same cycles as the load states behind them.
  logic [NumSpms-1:0] load_valid_q, load_abort_q;
  load_cmd_t  [NumSpms-1:0] load_cmd_q;
  load_plan_t [NumSpms-1:0] load_plan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
      load_abort_q <= '0;
      load_cmd_q   <= '0;
      load_plan_q  <= '0;
    end else begin
      load_valid_q <= load_ord_valid_next | chunk_load_valid_next;
      load_abort_q <= load_ord_abort_next | chunk_load_abort_next;
      for (int s = 0; s < NumSpms; s++) begin
        // verilator lint_off UNUSEDSIGNAL
        automatic slot_t job = slots[load_ptr[s]];
        // verilator lint_on UNUSEDSIGNAL
        if (chunk_load_issue[s]) begin
          load_cmd_q[s]  <= chunk_load_cmd;
          load_plan_q[s] <= chunk_load_plan;
        end else if (load_idle[s] && !chunk_active) begin
          load_cmd_q[s].addr <= (s == 0) ? job.a_addr : job.b_addr;
          load_cmd_q[s].len <= (s == 0) ? job.a_len : job.b_len;
          load_cmd_q[s].is_int <= job.opcode == OpIntMul;
          load_cmd_q[s].digit_bits <= job.digit_bits;
          load_cmd_q[s].log_n <= job.log_n;
          load_cmd_q[s].twist <= job.opcode == OpPolyNegacyclic;
          load_plan_q[s] <= '0;
        end
      end
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_abort_o = load_abort_q;
  assign load_cmd_o   = load_cmd_q;
  assign load_plan_o  = load_plan_q;

  // ---------------------------------------------------------------------------
  // Forward and inverse phases
  // Copies of the opcode and size at the load and compute pointers
  pass_job_t [PassJobCopies-1:0] pass_jobs;

  logic comp_has_job, comp_ready, comp_skip, comp_start;
  logic comp_failed;
  logic comp_active, comp_finish, comp_flush, comp_flush_next;
  logic comp_issue;
  logic [NumSpms-1:0] comp_room;
  logic [NumSpms-1:0] comp_use;
  logic [StageIdxWidth-1:0] comp_stage;
  xform_e comp_xform;
  logic comp_operand_b;
  logic [NumSpms-1:0] comp_abort;
  logic comp_spm1_release;
  dp_route_e comp_route;
  dp_route_e dp_route_q, dp_route_d;

  assign comp_has_job = slot_valid[compute_ptr_q] && !slot_compute_done[compute_ptr_q] &&
      slot_load_a_done[compute_ptr_q] && slot_load_b_done[compute_ptr_q];
  assign comp_skip = comp_has_job &&
      ((slot_status[compute_ptr_q] != StOk) || slots[compute_ptr_q].chunk);
  assign comp_ready = comp_has_job && (slot_status[compute_ptr_q] == StOk) &&
      !slots[compute_ptr_q].chunk;
  assign comp_failed = slot_status[compute_ptr_q] != StOk;

  mk_seq_xform #(
      .NumDatapaths(NumDatapaths)
  ) u_xform (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (comp_start && !comp_active),
      .failed_i      (comp_failed),
      .opcode_i      (pass_jobs[ComputeCopy].opcode),
      .log_n_i       (pass_jobs[ComputeCopy].log_n),
      .route_i       (dp_route_q),
      .room_i        (comp_room),
      .pass_done_i   (pass_done_i),
      .issue_o       (comp_issue),
      .use_o         (comp_use),
      .stage_o       (comp_stage),
      .xform_o       (comp_xform),
      .operand_b_o   (comp_operand_b),
      .route_o       (comp_route),
      .abort_o       (comp_abort),
      .active_o      (comp_active),
      .finish_o      (comp_finish),
      .flush_o       (comp_flush),
      .flush_next_o  (comp_flush_next),
      .spm1_release_o(comp_spm1_release)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compute_ptr_q <= '0;
    end else if (comp_finish || (!comp_active && comp_skip)) begin
      compute_ptr_q <= compute_ptr_q + 1'b1;
    end
  end

  // Pointers that the job copies follow
  slot_idx_t [PassJobCopies-1:0] pass_ptr;
  logic [PassJobCopies-1:0] pass_step;

  assign pass_ptr  = {compute_ptr_q, load_ptr[1], load_ptr[0]};
  assign pass_step = {comp_finish || (!comp_active && comp_skip), load_step[1], load_step[0]};

  // One datapath: a twisted load sends its words through datapath 0, so it
  // neither starts nor runs beside a compute pass or the other twisted load
  logic [NumSpms-1:0] dp_load_busy;
  logic dp_quiet;
  logic [NumSpms-1:0] twist_issue;

  for (genvar s = 0; s < NumSpms; s++) begin : g_dp_load
    assign dp_load_busy[s] = Solo && !load_idle[s] && load_twist[s];
    assign twist_issue[s]  = dp_load_busy[s] && load_pass_taken[s];
  end

  assign comp_start = comp_ready && (dp_load_busy == '0);
  assign dp_quiet = !comp_active && !comp_start;
  assign load_a_can_start = load_needed[0] && load_idle[0] && !spm0_busy_q &&
      !hazard_a[load_ptr[0]];
  assign dp_free_a = !Solo || !load_twist[0] || (dp_quiet && !dp_load_busy[1]);
  assign dp_free_b = !Solo || !load_twist[1] ||
      (dp_quiet && !dp_load_busy[0] && !(load_a_can_start && load_twist[0]));

  always_comb begin
    for (int s = 0; s < NumSpms; s++) begin
      automatic slot_idx_t e = load_ptr[s];
      load_ready_to_start[s] = load_needed[s] && ((s == 0) ? !spm0_busy_q : !spm1_busy_q) &&
          ((s == 0) ? !hazard_a[e] : !hazard_b[e]) && ((s == 0) ? dp_free_a : dp_free_b);
    end
  end

  // Datapath 0 follows the last pass that was given to it
  // A chunk step turns it for each chunk load and leaves it on scratchpad 0,
  // where ordinary jobs of the two-datapath build keep it.
  always_comb begin
    dp_route_d = dp_route_q;
    if (chunk_route_turn) begin
      dp_route_d = chunk_route_spm ? RouteSpm1 : RouteSpm0;
    end else if (chunk_done) begin
      dp_route_d = RouteSpm0;
    end else if (Solo && comp_issue) begin
      dp_route_d = comp_route;
    end else if (Solo && twist_issue[0]) begin
      dp_route_d = RouteSpm0;
    end else if (Solo && twist_issue[1]) begin
      dp_route_d = RouteSpm1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_route_q <= RouteSpm0;
    end else begin
      dp_route_q <= dp_route_d;
    end
  end

  // Route copies
  // Each copy drives its own group of receivers, so no single register
  // carries the route's whole load. They must not be merged.
  for (genvar c = 0; c < DpRouteCopies; c++) begin : g_route_copy
    (* keep *) dp_route_e copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= RouteSpm0;
      end else begin
        copy_q <= dp_route_d;
      end
    end

    assign dp_route_o[c] = copy_q;
  end

  // Twiddle flush
  // The flush register loads from the phases' next state, so it rises in the
  // same cycle as their flush states.
  logic tw_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_flush_q <= 1'b0;
    end else begin
      tw_flush_q <= comp_flush_next || chunk_tw_flush_next;
    end
  end

  assign tw_flush_o = tw_flush_q;

  // ---------------------------------------------------------------------------
  // Store
  // verilator lint_off UNUSEDSIGNAL
  slot_t store_job;
  // verilator lint_on UNUSEDSIGNAL
  slot_idx_t store_ptr;
  logic store_active;
  logic store_pass_open, store_pass_pending, store_pass_taken;
  logic store_pass_abort;
  logic ord_store_valid, ord_store_abort, ord_crr_start;
  store_cmd_t ord_store_cmd;
  digit_bits_t ord_crr_digit_bits;
  log_n_t ord_crr_log_n;
  logic [ResultLenWidth-1:0] ord_crr_out_bytes;

  assign store_job = slots[store_ptr];

  mk_seq_store #(
      .NumSpms    (NumSpms),
      .StSpmCopies(StSpmCopies)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ptr_o           (store_ptr),
      .job_valid_i     (slot_valid[store_ptr]),
      .job_computed_i  (slot_compute_done[store_ptr]),
      .job_stored_i    (slot_store_done[store_ptr]),
      .job_status_i    (slot_status[store_ptr]),
      .job_loaded_a_i  (slot_loaded_a[store_ptr]),
      .job_chunk_i     (store_job.chunk),
      .job_opcode_i    (store_job.opcode),
      .job_log_n_i     (store_job.log_n),
      .job_digit_bits_i(store_job.digit_bits),
      .job_r_addr_i    (store_job.r_addr),
      .job_r_len_i     (store_job.r_len),
      .done_set_o      (store_done_set),
      .writes_open_o   (writes_open),
      .active_o        (store_active),
      .pass_open_o     (store_pass_open),
      .pass_pending_i  (store_pass_pending),
      .pass_taken_i    (store_pass_taken),
      .pass_done_i     (pass_done_i[0]),
      .pass_abort_o    (store_pass_abort),
      .spm0_release_o  (spm0_release),
      .store_valid_o   (ord_store_valid),
      .store_ready_i   (store_ready_i),
      .store_cmd_o     (ord_store_cmd),
      .store_abort_o   (ord_store_abort),
      .store_done_i    (store_done_i),
      .crr_start_o     (ord_crr_start),
      .crr_digit_bits_o(ord_crr_digit_bits),
      .crr_log_n_o     (ord_crr_log_n),
      .crr_out_bytes_o (ord_crr_out_bytes),
      .crr_done_i      (crr_done_i),
      .spm_st_issue_i  (spm_st_issue_i),
      .spm_st_valid_i  (spm_st_valid_i),
      .crr_in_ready_i  (crr_in_ready_i),
      .dma_pts_ready_i (dma_pts_ready_i),
      .crr_in_issue_o  (crr_in_issue_o),
      .crr_in_valid_o  (crr_in_valid_o),
      .dma_pts_issue_o (dma_pts_issue_o),
      .dma_pts_valid_o (dma_pts_valid_o),
      .st_ready_o      (st_ready_o),
      .st_spm_o        (st_spm_o),
      .chunk_active_i  (chunk_active),
      .chunk_int_i     (chunk_st_int),
      .chunk_spm_i     (chunk_st_spm),
      .reads_idle_o    (st_reads_idle)
  );

  // Store and carry resolution of the chunk engine, whose outputs are flops
  // and which runs alone, so a registered select is all they add
  assign store_valid_o = ord_store_valid || chunk_store_valid;
  assign store_cmd_o   = chunk_active ? chunk_store_cmd : ord_store_cmd;
  assign store_runs_o  = chunk_active ? chunk_store_runs : '0;

  // Carry resolution's start and job
  // They leave from one register stage, so the start and its job stay
  // together a cycle later than the store handshake.
  logic crr_start_d, crr_start_q, crr_chain_q, crr_more_q;
  digit_bits_t crr_digit_bits_q;
  log_n_t crr_log_n_q;
  logic [ResultLenWidth-1:0] crr_out_bytes_q;

  assign crr_start_d = ord_crr_start || chunk_crr_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crr_start_q <= 1'b0;
      crr_chain_q <= 1'b0;
      crr_more_q <= 1'b0;
      crr_digit_bits_q <= digit_bits_t'(MinDigitBits);
      crr_log_n_q <= log_n_t'(MinLogN);
      crr_out_bytes_q <= '0;
    end else begin
      crr_start_q <= crr_start_d;
      if (crr_start_d) begin
        crr_chain_q <= chunk_crr_chain;
        crr_more_q <= chunk_crr_more;
        crr_digit_bits_q <= chunk_active ? chunk_crr_digit_bits : ord_crr_digit_bits;
        crr_log_n_q <= chunk_active ? chunk_crr_log_n : ord_crr_log_n;
        crr_out_bytes_q <= chunk_active ? chunk_crr_out_bytes : ord_crr_out_bytes;
      end
    end
  end

  assign crr_start_o = crr_start_q;
  assign crr_chain_o = crr_chain_q;
  assign crr_more_o = crr_more_q;
  assign crr_digit_bits_o = crr_digit_bits_q;
  assign crr_log_n_o = crr_log_n_q;
  assign crr_out_bytes_o = crr_out_bytes_q;

  // Store abort, one register for the DMA and one for carry resolution
  // The abort waits while a start is at carry resolution's port or a store
  // command at the DMA's, so no work is offered while its abort is raised.
  // The DMA takes a command in the cycle it is offered, and the store and
  // the chunk engine hold their aborts until they have drained, so the wait
  // loses none.
  logic store_abort_d;
  (* keep *)logic store_abort_q;
  (* keep *)logic crr_abort_q;

  assign store_abort_d = (ord_store_abort || chunk_store_abort) && !crr_start_q && !store_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_abort_q <= 1'b0;
      crr_abort_q   <= 1'b0;
    end else begin
      store_abort_q <= store_abort_d;
      crr_abort_q   <= store_abort_d;
    end
  end

  assign store_abort_o = store_abort_q;
  assign crr_abort_o   = crr_abort_q;

  `MK_ASSERT(CrrStartChainOnlyInChunk,
             crr_start_d && !chunk_active |-> !chunk_crr_chain && !chunk_crr_more, clk_i, rst_ni)
  `MK_ASSERT(CrrStartNotInAbort, crr_start_o |-> !crr_abort_o && !store_abort_d, clk_i, rst_ni)
  `MK_ASSERT(StoreValidNotInAbort, store_valid_o |-> !store_abort_o && !store_abort_d, clk_i,
             rst_ni)
  `MK_ASSERT(StoreValidTakenAtOnce, store_valid_o |-> store_ready_i, clk_i, rst_ni)
  `MK_ASSERT(
      StoreAbortHeldOverStart,
      (ord_store_abort || chunk_store_abort) && (crr_start_q || store_valid_o) |=> ord_store_abort || chunk_store_abort,
      clk_i, rst_ni)
  `MK_ASSERT(StoreAbortCopiesAgree, store_abort_q == crr_abort_q, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Chunk steps, each run alone once it is the oldest item
  // verilator lint_off UNUSEDSIGNAL
  slot_t head_job;
  // verilator lint_on UNUSEDSIGNAL

  assign head_job = slots[head_ptr];
  assign chunk_waiting = slot_valid[head_ptr] && head_job.chunk && !slot_chunk_done[head_ptr] &&
      !chunk_active;
  // The start takes the registered status, because it loads the whole step
  // into the engine. A step that fails in that cycle drains at once.
  assign chunk_start = chunk_waiting && (slot_status[head_ptr] == StOk);
  assign chunk_skip = chunk_waiting && (slot_status[head_ptr] != StOk);

  mk_seq_chunk #(
      .MaxLogN(MaxLogN)
  ) u_chunk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (chunk_start),
      .kind_i          (head_job.kind),
      .negacyclic_i    (head_job.negacyclic),
      .big_log_n_i     (head_job.big_log_n),
      .is_int_i        (head_job.opcode == OpIntMul),
      .digit_bits_i    (head_job.digit_bits),
      .src_addr_i      (head_job.a_addr),
      .src_len_i       (head_job.a_len),
      .dst_addr_i      (head_job.r_addr),
      .out_bytes_i     (head_job.r_len),
      .ok_i            (slot_ok_next[head_ptr]),
      .failed_i        (slot_status[head_ptr] != StOk),
      .active_o        (chunk_active),
      .done_o          (chunk_done),
      .load_valid_o    (chunk_load_valid),
      .ld_valid_next_o (chunk_load_valid_next),
      .load_ready_i    (load_ready_i),
      .ld_issue_o      (chunk_load_issue),
      .load_cmd_o      (chunk_load_cmd),
      .load_plan_o     (chunk_load_plan),
      .load_abort_o    (chunk_load_abort),
      .ld_abort_next_o (chunk_load_abort_next),
      .load_done_i     (load_done_i),
      .pass_offer_o    (chunk_pass_offer),
      .pass_cmd_o      (chunk_pass_cmd),
      .pass_grant_i    (chunk_pass_grant),
      .pass_taken_i    (chunk_pass_taken),
      .pass_abort_o    (chunk_pass_abort),
      .pass_done_i     (pass_done_i),
      .store_valid_o   (chunk_store_valid),
      .store_ready_i   (store_ready_i),
      .store_cmd_o     (chunk_store_cmd),
      .store_runs_o    (chunk_store_runs),
      .store_abort_o   (chunk_store_abort),
      .store_done_i    (store_done_i),
      .crr_start_o     (chunk_crr_start),
      .crr_chain_o     (chunk_crr_chain),
      .crr_more_o      (chunk_crr_more),
      .crr_last_o      (chunk_crr_last),
      .crr_digit_bits_o(chunk_crr_digit_bits),
      .crr_log_n_o     (chunk_crr_log_n),
      .crr_out_bytes_o (chunk_crr_out_bytes),
      .crr_done_i      (crr_done_i),
      .reads_idle_i    (st_reads_idle),
      .st_spm_o        (chunk_st_spm),
      .st_int_o        (chunk_st_int),
      .route_turn_o    (chunk_route_turn),
      .route_spm_o     (chunk_route_spm),
      .tw_flush_o      (chunk_tw_flush),
      .tw_flush_next_o (chunk_tw_flush_next)
  );


  // ---------------------------------------------------------------------------
  // Scratchpad ownership: 0 from the A load to the store's last read, 1 from the
  // B load to the end of the forward phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spm0_busy_q <= 1'b0;
      spm1_busy_q <= 1'b0;
    end else begin
      if (load_idle[0] && load_ready_to_start[0]) begin
        spm0_busy_q <= 1'b1;
      end else if (spm0_release) begin
        spm0_busy_q <= 1'b0;
      end
      if (load_idle[1] && load_ready_to_start[1]) begin
        spm1_busy_q <= 1'b1;
      end else if (spm1_release) begin
        spm1_busy_q <= 1'b0;
      end
    end
  end

  assign spm1_release = comp_spm1_release ||
      (!comp_active && comp_skip && slot_loaded_b[compute_ptr_q]);

  // ---------------------------------------------------------------------------
  // Pass commands: loads, stages and the store share the address generators
  // An offer is made only while its job's status is good now and after this
  // edge, so a pass is never taken after its job has failed or been aborted.
  logic [NumSpms-1:0] load_pass_open;
  logic [NumSpms-1:0] load_offer;
  logic store_offer;
  logic [NumSpms-1:0] stage_room;
  logic [NumSpms-1:0] stage_taken;
  opcode_e [NumSpms-1:0] load_opcode;
  log_n_t [NumSpms-1:0] load_log_n;
  pass_large_t [NumSpms-1:0] load_large;

  for (genvar s = 0; s < NumSpms; s++) begin : g_load_pass
    assign load_pass_open[s] = load_run[s] && !load_pass_sent[s] && !load_pass_pending[s];
    assign load_offer[s] = load_pass_open[s] && slot_ok_next[load_ptr[s]];
    assign load_opcode[s] = pass_jobs[s].opcode;
    assign load_log_n[s] = pass_jobs[s].log_n;
    assign load_large[s] = pass_jobs[s].large_job;
  end

  assign store_offer = store_pass_open && slot_ok_next[store_ptr];
  assign comp_room   = stage_room & {NumSpms{slot_ok_next[compute_ptr_q]}};

  mk_seq_pass #(
      .NumDatapaths(NumDatapaths)
  ) u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_offer_i     (load_offer),
      .load_opcode_i    (load_opcode),
      .load_log_n_i     (load_log_n),
      .load_large_i     (load_large),
      .load_pending_o   (load_pass_pending),
      .load_taken_o     (load_pass_taken),
      .stage_room_o     (stage_room),
      .stage_issue_i    (comp_issue),
      .stage_use_i      (comp_use),
      .stage_opcode_i   (pass_jobs[ComputeCopy].opcode),
      .stage_log_n_i    (pass_jobs[ComputeCopy].log_n),
      .stage_large_i    (pass_jobs[ComputeCopy].large_job),
      .stage_i          (comp_stage),
      .stage_xform_i    (comp_xform),
      .stage_operand_b_i(comp_operand_b),
      .stage_taken_o    (stage_taken),
      .store_offer_i    (store_offer),
      .store_opcode_i   (store_job.opcode),
      .store_log_n_i    (store_job.log_n),
      .store_large_i    (store_job.large_job),
      .store_pending_o  (store_pass_pending),
      .store_taken_o    (store_pass_taken),
      .chunk_offer_i    (chunk_pass_offer),
      .chunk_cmd_i      (chunk_pass_cmd),
      .chunk_grant_o    (chunk_pass_grant),
      .chunk_taken_o    (chunk_pass_taken),
      .pass_valid_o     (pass_valid_o),
      .pass_ready_i     (pass_ready_i),
      .pass_cmd_o       (pass_cmd_o)
  );

  // Aborts of taken passes
  // The abort leaves from a register, so a generator sees it a cycle after
  // the phase that raised it. The phases free a generator only on the
  // aborted pass's done and offer its next pass two cycles later at the
  // earliest, so the late abort meets only the passes it was raised for.
  logic [NumSpms-1:0] pass_abort, pass_abort_q;

  always_comb begin
    pass_abort = comp_abort | chunk_pass_abort;
    for (int s = 0; s < NumSpms; s++) begin
      if (!load_idle[s] && load_pass_sent[s] && load_ord_abort[s]) begin
        pass_abort[s] = 1'b1;
      end
    end
    if (store_pass_abort) begin
      pass_abort[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_abort_q <= '0;
    end else begin
      pass_abort_q <= pass_abort;
    end
  end

  assign pass_abort_o = pass_abort_q;

  // ---------------------------------------------------------------------------
  // Job table, its records and completions
  mk_seq_table #(
      .MaxLogN(MaxLogN)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (alloc),
      .job_i             (chk_job),
      .step_i            (chk_step),
      .status_i          (chk_status),
      .a_end_i           (chk_a_end),
      .b_end_i           (chk_b_end),
      .r_end_i           (chk_r_end),
      .abort_i           (abort_i),
      .load_start_i      (load_start),
      .load_idle_i       (load_idle),
      .load_fail_i       (load_fail),
      .load_fail_status_i(load_fail_status),
      .compute_ptr_i     (compute_ptr_q),
      .comp_active_i     (comp_active),
      .store_ptr_i       (store_ptr),
      .store_active_i    (store_active),
      .chunk_active_i    (chunk_active),
      .chunk_crr_last_i  (chunk_crr_last),
      .ecc_fatal_i       (ecc_fatal_i),
      .ecc_corrected_i   (ecc_corrected_i),
      .store_done_i      (store_done_i),
      .store_status_i    (store_status_i),
      .crr_done_i        (crr_done_i),
      .crr_overflow_i    (crr_overflow_i),
      .pass_ptr_i        (pass_ptr),
      .pass_step_i       (pass_step),
      .load_done_set_i   (load_done_set),
      .load_ptr_i        (load_ptr),
      .compute_step_i    (comp_finish || (!comp_active && comp_skip)),
      .store_done_set_i  (store_done_set),
      .chunk_finish_i    (chunk_done || chunk_skip),
      .writes_open_i     (writes_open),
      .slot_o            (slots),
      .status_o          (slot_status),
      .valid_o           (slot_valid),
      .load_a_done_o     (slot_load_a_done),
      .load_b_done_o     (slot_load_b_done),
      .compute_done_o    (slot_compute_done),
      .store_done_o      (slot_store_done),
      .chunk_done_o      (slot_chunk_done),
      .head_o            (head_ptr),
      .ok_next_o         (slot_ok_next),
      .loaded_a_o        (slot_loaded_a),
      .loaded_b_o        (slot_loaded_b),
      .pass_job_o        (pass_jobs),
      .hazard_a_o        (hazard_a),
      .hazard_b_o        (hazard_b),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_o            (done_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  `MK_ASSERT(LoadPassAloneA,
             !(load_pass_open[0] && (store_pass_open || (comp_issue && comp_use[0]))), clk_i,
             rst_ni)
  `MK_ASSERT(LoadPassAloneB, !(load_pass_open[1] && comp_issue && comp_use[1]), clk_i, rst_ni)
  for (genvar p = 0; p < PassJobCopies; p++) begin : g_pass_job_check
    `MK_ASSERT(PassJobKept,
               slot_valid[pass_ptr[p]] |-> pass_jobs[p].opcode == slots[pass_ptr[p]].opcode
               && pass_jobs[p].log_n == slots[pass_ptr[p]].log_n,
               clk_i, rst_ni)
  end
  `MK_ASSERT(StorePassAlone, !(store_pass_open && comp_issue && comp_use[0]), clk_i, rst_ni)
  `MK_ASSERT(StageTakenWhileGood,
             (stage_taken != '0) |-> comp_active && slot_status[compute_ptr_q] == StOk, clk_i,
             rst_ni)
  for (genvar s = 0; s < NumSpms; s++) begin : g_load_taken_check
    `MK_ASSERT(LoadTakenWhileGood,
               load_pass_taken[s] |-> load_run[s] && slot_status[load_ptr[s]] == StOk, clk_i,
               rst_ni)
  end
  `MK_ASSERT(LoadAndStagePassApart, !(load_valid_o[1] && comp_issue && comp_use[1]), clk_i, rst_ni)
  `MK_ASSERT(DatapathOneUser, !(comp_issue && (twist_issue != '0)) && (twist_issue != '1), clk_i,
             rst_ni)
  `MK_ASSERT(DatapathFreeForTwist, (dp_load_busy != '0) |-> !comp_active && dp_load_busy != '1,
             clk_i, rst_ni)
  `MK_ASSERT(OneComputeUser, comp_active |-> slot_valid[compute_ptr_q], clk_i, rst_ni)
  // Load ports against the load states behind them
  for (genvar s = 0; s < NumSpms; s++) begin : g_load_port_check
    `MK_ASSERT(LoadPortValid, load_valid_o[s] == (load_ord_valid[s] || chunk_load_valid[s]), clk_i,
               rst_ni)
    `MK_ASSERT(LoadSourcesApart, !(load_ord_valid[s] && chunk_load_valid[s]), clk_i, rst_ni)
    `MK_ASSERT(LoadPortAbortChunk, chunk_active |-> load_abort_o[s] == chunk_load_abort[s], clk_i,
               rst_ni)
    `MK_ASSERT(LoadPortAbortStatus, !load_idle[s] && !load_job_ok[s] |-> load_abort_o[s], clk_i,
               rst_ni)
    // The load control sees no new command beside an abort, nor while one is
    // being raised, but for the command that the abort is raised for
    `MK_ASSERT(LoadValidApartFromAbort, !(load_valid_o[s] && load_abort_o[s]), clk_i, rst_ni)
    // An offer holds until taken, or drops beside the abort of its job
    `MK_ASSERT(LoadPortHeld,
               load_valid_o[s] && !load_ready_i[s] |=> load_abort_o[s]
               || (load_valid_o[s] && $stable(
                   load_cmd_o[s]
               ) && $stable(
                   load_plan_o[s]
               )),
               clk_i, rst_ni)
  end
  `MK_ASSERT(TwiddleFlushInStep, tw_flush_o == (comp_flush || chunk_tw_flush), clk_i, rst_ni)
  // A pass is offered only while no abort of its generator is raised or on
  // its way, so the registered abort never reaches a pass taken after it
  for (genvar s = 0; s < NumSpms; s++) begin : g_abort_check
    `MK_ASSERT(OfferApartFromAbort, pass_valid_o[s] |-> !pass_abort[s] && !pass_abort_q[s], clk_i,
               rst_ni)
  end

endmodule
