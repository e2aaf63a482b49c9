// Digit unpacker of one scratchpad
//
// Every lane keeps a window of two beats, refilled one lane read per cycle from the gather
// buffer. Once every lane holds the bits of words j and j+1 (j even), we take one b-bit digit
// or 64-bit point per lane and word, and hand both words to the scratchpad in one cycle, word j
// on the slot of its bank parity. Lanes past the operand's end are filled with zero beats.
// A step whose bits span two beats would hold both window slots until it is taken, and the
// lane could not read ahead meanwhile, so one step earlier the lane keeps the rest of its head
// beat, the top 64 bits, in a carry register and frees the head slot.
// A linear load reads its beats in memory order and shifts each pair of neighbours by the
// operand's offset in its first beat as the second one returns, so that realigned beat r holds
// bytes 64r to 64r + 63 of the operand, cleared past its length. Beats past the operand's last
// one are zero and are not read. Every four realigned beats make the two words of one step: the
// first three wait in the windows of lanes 0 to 2, and the fourth goes straight into the output
// stage with them. A load through the datapath hands the two words of a step one per cycle, lower
// location first, on slot 0.

`include "mk_assert.svh"

module mk_dma_unpack
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 16,
    localparam int unsigned BeatCountWidth = MaxLogN - 5,
    localparam int unsigned RoundCountWidth = BeatCountWidth - 3,
    localparam int unsigned SlotAddrWidth = LaneIdxWidth + $clog2(MaxBurstBeats),
    localparam int unsigned LinearCountWidth = BeatCountWidth + LaneIdxWidth,
    localparam int unsigned LinearByteWidth = LinearCountWidth + AxiBeatBytesLog2
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane plan
    input logic                                                     plan_clear_i,
    input logic                                                     plan_start_i,
    input logic                                                     plan_is_int_i,
    input logic                                                     plan_narrow_i,
    input logic                                                     plan_linear_i,
    input logic                                                     plan_datapath_i,
    input logic        [   SplitLogWidth-1:0]                       plan_spread_i,
    input logic        [LinearCountWidth-1:0]                       plan_linear_beats_i,
    input logic        [ LinearByteWidth-1:0]                       plan_linear_bytes_i,
    input digit_bits_t                                              plan_digit_bits_i,
    input log_n_t                                                   plan_log_n_i,
    input logic        [ RoundCountWidth-1:0]                       plan_rounds_i,
    input logic        [           Lanes-1:0][AxiBeatBytesLog2-1:0] plan_offset_i,
    input logic        [           Lanes-1:0][AxiBeatBytesLog2-1:0] plan_end_offset_i,
    input logic        [           Lanes-1:0][  BeatCountWidth-1:0] plan_fetch_i,
    input logic                                                     halt_i,

    // Gather buffer
    output logic                     gather_req_o,
    output logic [RoundTagWidth-1:0] gather_round_o,
    output logic [SlotAddrWidth-1:0] gather_addr_o,
    input  logic                     gather_valid_i,
    input  logic [ AxiDataWidth-1:0] gather_data_i,
    input  logic                     arrive_valid_i,
    input  logic [ LaneIdxWidth-1:0] arrive_lane_i,
    output logic                     release_o,

    // Words to the scratchpad
    output logic  [LoadSlots-1:0] ld_valid_o,
    input  logic                  ld_ready_i,
    output loc_t  [LoadSlots-1:0] ld_index_o,
    output word_t [LoadSlots-1:0] ld_data_o,

    output logic finished_o,
    output logic noncanonical_o
);

  localparam int unsigned BeatBits = AxiDataWidth;
  localparam int unsigned ChunkBits = PointWidth;
  localparam int unsigned Chunks = 2 * BeatBits / ChunkBits;
  localparam int unsigned PosWidth = $clog2(BeatBits);
  localparam int unsigned PairWidth = LocWidth - 1;
  localparam int unsigned GatherCountWidth = $clog2(GatherCredits + 1);

  typedef logic [BeatBits-1:0] beat_t;

  logic run_q;
  logic finished_q;

  // Lane windows, in flops because every step reads all sixteen lanes at their own offsets
  beat_t [Lanes-1:0][1:0] window_q;
  logic [Lanes-1:0][1:0] fill_q;
  logic [Lanes-1:0] head_q, tail_q;
  logic [Lanes-1:0][PosWidth-1:0] pos_q;
  logic [Lanes-1:0][BeatCountWidth-1:0] requested_q, arrived_q;
  logic [Lanes-1:0][GatherCountWidth-1:0] inflight_q;
  logic [Lanes-1:0] fetch_left_q;
  logic [Lanes-1:0] carry_q;
  logic [Lanes-1:0][ChunkBits-1:0] carry_data_q;

  logic [Lanes-1:0] active;
  logic [Lanes-1:0] eligible, eligible_on_pop;
  logic [Lanes-1:0] zero_fill;
  logic [Lanes-1:0] lane_ready;
  logic [Lanes-1:0][PosWidth:0] reach, reach_ahead;
  logic [Lanes-1:0] frees, frees_early;
  logic [Lanes-1:0] pop;
  logic [Lanes-1:0][PosWidth-1:0] pos_next;

  // Linear reads: beat t of the operand is beat 16 * (t div 256) + t mod 16 of lane t[7:4]. Beat
  // t completes realigned beat t - 1, so a load takes 2^(log_n-3) + 1 beats, the ones past the
  // operand's last beat as zeros without a read. The beat that completes the last realigned beat
  // of a group of four waits until the output stage is empty or hands its words on, and lands
  // there as it returns, three or more cycles later. No other landing can come first, because
  // such beats are four apart and, with at most GatherCredits reads in flight, the one before has
  // returned before this one is requested. Only the request's valid waits on that, not the lane
  // it picks.
  localparam int unsigned RoundBeatBits = $clog2(MaxBurstBeats);
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned PointBytesLog2 = $clog2(PointWidth / 8);
  localparam int unsigned BeatPoints = BeatBytes >> PointBytesLog2;
  logic [LinearCountWidth-1:0] linear_requested_q, linear_returned_q;
  logic [LinearCountWidth-1:0] linear_total_q, linear_beats_q;
  logic [LinearCountWidth-1:0] realigned_q;
  logic [LaneIdxWidth-1:0] linear_lane;
  logic [Lanes-1:0] linear_pick;
  logic linear_fourth, linear_land, linear_zero, linear_room, zero_return_q;
  logic s2_valid_q;
  logic req_valid_q;
  logic linear_q, narrow_q;
  logic handed;
  logic delivered;
  logic gather_busy;

  assign linear_lane = linear_requested_q[RoundBeatBits+:LaneIdxWidth];
  assign linear_fourth = (linear_requested_q[1:0] == 2'd0) && (linear_requested_q != '0);
  assign linear_pick = Lanes'(1) << linear_lane;
  assign linear_room = !linear_fourth || !s2_valid_q || delivered;
  assign linear_zero = run_q && linear_q && !halt_i && !gather_busy && linear_room &&
      (linear_requested_q >= linear_beats_q) && (linear_requested_q != linear_total_q);

  logic step;
  logic enable;
  logic [PosWidth:0] step_bits_q;
  logic [PairWidth:0] pairs_total_q;
  logic [PairWidth:0] pairs_issued_q, pairs_done_q;
  logic [SplitLogWidth-1:0] spread_q;
  logic datapath_q;
  logic is_int_q;
  digit_bits_t digit_bits_q;
  logic [MaxDigitBits-1:0] digit_mask_q;
  logic [LinearByteWidth-1:0] linear_bytes_q;
  logic [AxiBeatBytesLog2-PointBytesLog2-1:0] linear_offset_q;
  logic [RoundCountWidth-1:0] rounds_q;

  // Plan fields held from the plan's start, so that every plan input reaches a register here
  // through a short cone and the wide lane logic starts from local registers. The load control
  // holds its plan outputs from the plan's start until the next command is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_bits_q <= '0;
      pairs_total_q <= '0;
      spread_q <= '0;
      datapath_q <= 1'b0;
      linear_q <= 1'b0;
      narrow_q <= 1'b0;
      is_int_q <= 1'b0;
      digit_bits_q <= '0;
      digit_mask_q <= '0;
      linear_total_q <= '0;
      linear_beats_q <= '0;
      linear_bytes_q <= '0;
      linear_offset_q <= '0;
      rounds_q <= '0;
    end else if (plan_start_i) begin
      step_bits_q <= plan_is_int_i ? (PosWidth + 1)'(plan_digit_bits_i) << 1
                                   : (PosWidth + 1)'(2 * PointWidth);
      pairs_total_q <= (PairWidth + 1)'(1) << (plan_log_n_i - log_n_t'(5));
      spread_q <= plan_spread_i;
      datapath_q <= plan_datapath_i;
      linear_q <= plan_linear_i;
      narrow_q <= plan_narrow_i;
      is_int_q <= plan_is_int_i;
      digit_bits_q <= plan_digit_bits_i;
      digit_mask_q <= MaxDigitBits'((1 << plan_digit_bits_i) - 1);
      linear_total_q <= (LinearCountWidth'(1) << (plan_log_n_i - log_n_t'(3))) + 1'b1;
      linear_beats_q <= plan_linear_beats_i;
      linear_bytes_q <= plan_linear_bytes_i;
      linear_offset_q <= plan_offset_i[0][AxiBeatBytesLog2-1:PointBytesLog2];
      rounds_q <= plan_rounds_i;
    end
  end

  function automatic logic [1:0] fill_count(input logic [1:0] fill);
    return 2'(fill[0]) + 2'(fill[1]);
  endfunction

  // Head slot release. A step frees the head slot once it leaves the head beat, or early, once
  // the step after it would span into the next beat. A lane in carry has freed its slot already.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      reach[l] = (PosWidth + 1)'(pos_q[l]) + step_bits_q;
      reach_ahead[l] = (PosWidth + 1)'(pos_q[l]) + (step_bits_q << 1);
      frees[l] = !carry_q[l] && (reach_ahead[l] > (PosWidth + 1)'(BeatBits));
      frees_early[l] = frees[l] && !reach[l][PosWidth];
    end
  end

  // Lane state. A linear lane keeps nothing in its window and is read every cycle, with up to
  // GatherCredits beats in flight.
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      logic [1:0] held;
      held = fill_count(fill_q[l]);
      active[l] = !narrow_q || (l < Lanes / 2);
      eligible[l] = run_q && active[l] && (linear_q || (held + inflight_q[l] < 2'd2)) &&
          fetch_left_q[l] && (requested_q[l] < arrived_q[l]) &&
          (!linear_q || linear_pick[l]);
      zero_fill[l] = run_q && active[l] && !fetch_left_q[l] && (inflight_q[l] == '0) &&
          (held < 2'd2) && !linear_q;
      eligible_on_pop[l] = run_q && active[l] && !linear_q && (held + inflight_q[l] == 2'd2) &&
          frees[l] && fetch_left_q[l] && (requested_q[l] < arrived_q[l]);
      lane_ready[l] = !active[l] || (fill_q[l][head_q[l]] &&
          (carry_q[l] || reach[l] <= (PosWidth + 1)'(BeatBits) || fill_q[l][!head_q[l]]));
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      pop[l] = step && active[l] && frees[l];
      pos_next[l] = reach[l][PosWidth-1:0];
    end
  end

  // Lane reads, round robin. A lane whose full window the next step frees may ask for its next
  // beat in the cycle of that step, when no other lane can read, because the beat lands two
  // cycles later at the earliest. Without that, a load whose steps span two beats would lose the
  // cycle of the registered request on every beat.
  logic [LaneIdxWidth-1:0] rr_q;
  logic [LaneIdxWidth-1:0] pick, plain_pick, pop_pick;
  logic pick_valid, plain_valid, pop_valid;

  function automatic logic [LaneIdxWidth:0] rr_pick(input logic [Lanes-1:0] candidates,
                                                    input logic [LaneIdxWidth-1:0] first);
    logic [Lanes-1:0] upper;
    logic [LaneIdxWidth-1:0] lane;
    logic found;
    upper = candidates & ~((Lanes'(1) << first) - Lanes'(1));
    lane  = '0;
    found = 1'b0;
    for (int unsigned l = Lanes; l > 0; l--) begin
      if (candidates[l-1]) begin
        lane  = LaneIdxWidth'(l - 1);
        found = 1'b1;
      end
    end
    for (int unsigned l = Lanes; l > 0; l--) begin
      if (upper[l-1]) begin
        lane = LaneIdxWidth'(l - 1);
      end
    end
    return {found, lane};
  endfunction

  assign {plain_valid, plain_pick} = rr_pick(eligible, rr_q);
  assign {pop_valid, pop_pick} = rr_pick(eligible_on_pop, rr_q);
  assign pick_valid = plain_valid || (pop_valid && step);
  assign pick = plain_valid ? plain_pick : pop_pick;

  // Round tag and place in the slot, as the issue side laid the round out
  // verilator lint_off UNUSEDSIGNAL  // the beats above a round's tag pick no slot
  logic [BeatCountWidth-1:0] pick_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic [ RoundTagWidth-1:0] pick_round;
  logic [ SlotAddrWidth-1:0] pick_addr;

  assign pick_beat  = requested_q[pick];
  assign pick_round = narrow_q ? pick_beat[6:5] : pick_beat[5:4];
  assign pick_addr  = narrow_q ? {pick[LaneIdxWidth-2:0], pick_beat[4:0]} : {pick, pick_beat[3:0]};

  // Lane read requests go to the read path on credits, one per request that the read path may
  // hold. A request is counted against its lane when it is loaded, and the load takes a credit,
  // or the one that a gather return brings back in the same cycle. The request leaves the next
  // cycle and is never held or withdrawn, so a halt only stops new ones.
  logic req_load;
  logic [GatherCountWidth-1:0] credits_q;
  logic [LaneIdxWidth-1:0] req_lane_q;
  logic [RoundTagWidth-1:0] req_round_q;
  logic [SlotAddrWidth-1:0] req_addr_q;

  logic req_credit, linear_load;

  assign req_credit = !halt_i && ((credits_q != '0) || gather_valid_i);
  assign req_load = pick_valid && (!linear_q || linear_room) && req_credit;
  // A linear load never steps, so its read count takes the plain pick alone and keeps the lanes'
  // step out of its cone
  assign linear_load = linear_q && plain_valid && linear_room && req_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      credits_q   <= GatherCountWidth'(GatherCredits);
    end else begin
      req_valid_q <= req_load;
      credits_q   <= credits_q - GatherCountWidth'(req_load) + GatherCountWidth'(gather_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_lane_q  <= pick;
      req_round_q <= pick_round;
      req_addr_q  <= pick_addr;
    end
  end

  assign gather_req_o   = req_valid_q;
  assign gather_round_o = req_round_q;
  assign gather_addr_o  = req_addr_q;

  // Lanes with beats left to read, set for the next request count so that the plan's fetch
  // counts reach the request registers through a register of their own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_left_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (plan_clear_i) begin
          fetch_left_q[l] <= (plan_fetch_i[l] != '0);
        end else if (req_load && pick == LaneIdxWidth'(l)) begin
          fetch_left_q[l] <= (requested_q[l] + 1'b1 < plan_fetch_i[l]);
        end else begin
          fetch_left_q[l] <= (requested_q[l] < plan_fetch_i[l]);
        end
      end
    end
  end

  // Returned beats, with the operand's tail bytes cleared. Each request sent keeps its lane,
  // round and first byte to clear until its beat returns, in request order. The first byte to
  // clear is taken from the lane's end offset when the request left the lane no beats to fetch,
  // and zero clears nothing. Returns that find the unpacker stopped belong to an ended load and
  // are dropped.
  typedef struct packed {
    logic [LaneIdxWidth-1:0]     lane;
    logic [RoundTagWidth-1:0]    round;
    logic [AxiBeatBytesLog2-1:0] cut;
  } pending_t;

  pending_t [GatherCredits-1:0] pending_q;
  logic [GatherCountWidth-1:0] pending_count_q;
  pending_t pending_in;
  logic [LaneIdxWidth-1:0] return_lane;
  logic [AxiBeatBytesLog2-1:0] return_cut;
  logic return_valid;
  beat_t return_data;

  assign pending_in = '{
          lane: req_lane_q,
          round: req_round_q,
          cut: fetch_left_q[req_lane_q] ? '0 : plan_end_offset_i[req_lane_q]
      };
  assign return_lane = pending_q[0].lane;
  assign return_cut = pending_q[0].cut;
  assign return_valid = gather_valid_i && run_q;
  assign gather_busy = req_valid_q || (pending_count_q != '0);

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < GatherCredits; e++) begin
      if (gather_valid_i && pending_count_q > GatherCountWidth'(e + 1)) begin
        if (e + 1 < GatherCredits) begin
          pending_q[e] <= pending_q[e+1];
        end
      end else if (req_valid_q && GatherCountWidth'(e) ==
                   pending_count_q - GatherCountWidth'(gather_valid_i)) begin
        pending_q[e] <= pending_in;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q <= '0;
    end else begin
      pending_count_q <= pending_count_q + GatherCountWidth'(req_valid_q) -
          GatherCountWidth'(gather_valid_i);
    end
  end

  always_comb begin
    return_data = gather_data_i;
    if (return_cut != '0 && !linear_q) begin
      for (int unsigned b = 0; b < AxiStrbWidth; b++) begin
        if (AxiBeatBytesLog2'(b) >= return_cut) begin
          return_data[8*b+:8] = '0;
        end
      end
    end
  end

  // Window control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      pos_q <= '0;
      requested_q <= '0;
      arrived_q <= '0;
      inflight_q <= '0;
      carry_q <= '0;
      rr_q <= '0;
    end else if (plan_clear_i) begin
      fill_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      requested_q <= '0;
      arrived_q <= '0;
      inflight_q <= '0;
      carry_q <= '0;
      rr_q <= '0;
    end else begin
      if (plan_start_i) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          pos_q[l] <= {plan_offset_i[l], 3'd0};
        end
      end
      if (req_load) begin
        rr_q <= pick + 1'b1;
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        logic taken, returned, pushed;
        taken    = req_load && (pick == LaneIdxWidth'(l));
        returned = return_valid && (return_lane == LaneIdxWidth'(l));
        pushed   = (returned && !linear_q) || zero_fill[l];
        if (arrive_valid_i && arrive_lane_i == LaneIdxWidth'(l)) begin
          arrived_q[l] <= arrived_q[l] + 1'b1;
        end
        if (taken) begin
          requested_q[l] <= requested_q[l] + 1'b1;
        end
        inflight_q[l] <= inflight_q[l] + GatherCountWidth'(taken) - GatherCountWidth'(returned);
        if (step && active[l]) begin
          pos_q[l]   <= pos_next[l];
          carry_q[l] <= frees_early[l];
        end
        if (pushed) begin
          fill_q[l][tail_q[l]] <= 1'b1;
          tail_q[l] <= !tail_q[l];
        end
        if (pop[l]) begin
          fill_q[l][head_q[l]] <= 1'b0;
          head_q[l] <= !head_q[l];
        end
      end
    end
  end

  // Head beat's top chunk, loaded whenever out of carry so that its enable is a register
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (!carry_q[l]) begin
        carry_data_q[l] <= window_q[l][head_q[l]][BeatBits-ChunkBits+:ChunkBits];
      end
    end
  end

  // Linear beats shifted by the operand's offset, and cleared from its length on
  logic linear_return;
  beat_t linear_beat_data, previous_q;
  logic [2*BeatBits-1:0] linear_pair;
  beat_t realigned;
  logic realigned_valid;
  logic [LinearCountWidth-1:0] linear_full_beats;
  logic [AxiBeatBytesLog2-1:0] linear_tail_bytes;
  logic [LinearCountWidth-1:0] realign_index;

  assign linear_return = linear_q && (return_valid || zero_return_q);
  assign linear_beat_data = return_valid ? gather_data_i : '0;
  assign linear_pair = {linear_beat_data, previous_q};
  assign {linear_full_beats, linear_tail_bytes} = linear_bytes_q;
  assign realign_index = linear_returned_q - 1'b1;
  assign realigned_valid = linear_return && (linear_returned_q != '0);

  always_comb begin
    realigned = '0;
    for (int unsigned k = 0; k < BeatPoints; k++) begin
      if (linear_offset_q == (AxiBeatBytesLog2 - PointBytesLog2)'(k)) begin
        realigned = linear_pair[k*PointWidth+:BeatBits];
      end
    end
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if (realign_index > linear_full_beats ||
          (realign_index == linear_full_beats && AxiBeatBytesLog2'(b) >= linear_tail_bytes)) begin
        realigned[8*b+:8] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (linear_return) begin
      previous_q <= linear_beat_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_return_q <= 1'b0;
    end else if (plan_clear_i) begin
      zero_return_q <= 1'b0;
    end else begin
      zero_return_q <= linear_zero;
    end
  end

  // Realigned beat k of a group, k below 3, waits in the first window slot of lane k
  logic [1:0] linear_beat;

  assign linear_beat = realigned_q[1:0];
  assign linear_land = realigned_valid && (linear_beat == 2'd3);

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (linear_q) begin
        if (realigned_valid && l < 3 && linear_beat == 2'(l)) begin
          window_q[l][0] <= realigned;
        end
      end else if (return_valid && return_lane == LaneIdxWidth'(l)) begin
        window_q[l][tail_q[l]] <= return_data;
      end else if (zero_fill[l]) begin
        window_q[l][tail_q[l]] <= '0;
      end
    end
  end

  // Round release once every lane has read its last beat of the oldest round. The beats then sit
  // in the lane windows, so the slot is not held while a digit or point that spans into the next
  // round waits for that round to arrive. A request of that round still waiting for its grant
  // holds the release, and a halt stops it, because the load's end frees its slots in the read
  // path a cycle before the registered release would arrive.
  logic [RoundCountWidth-1:0] head_round_q;
  logic [BeatCountWidth:0] round_end_q;
  logic [BeatCountWidth:0] round_beats, first_round_beats;
  logic round_left;
  logic head_pending;
  logic release_q;

  assign first_round_beats = (BeatCountWidth + 1)'(1) << (plan_narrow_i ? 5 : 4);
  assign round_beats = (BeatCountWidth + 1)'(1) << (narrow_q ? 5 : 4);
  // A read of the head round that is still on its way to the gather buffer holds the release
  always_comb begin
    head_pending = req_valid_q && (req_round_q == head_round_q[RoundTagWidth-1:0]);
    for (int unsigned e = 0; e < GatherCredits; e++) begin
      if (GatherCountWidth'(e) < pending_count_q &&
          pending_q[e].round == head_round_q[RoundTagWidth-1:0]) begin
        head_pending = 1'b1;
      end
    end
  end

  // A lane is done with the head round once its requests reach the round's end or its fetch
  // count, both kept in registers
  always_comb begin
    round_left = run_q && !halt_i && !head_pending && (head_round_q < rounds_q);
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (fetch_left_q[l] && (BeatCountWidth + 1)'(requested_q[l]) < round_end_q) begin
        round_left = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_round_q <= '0;
      round_end_q <= '0;
      release_q <= 1'b0;
    end else if (plan_clear_i) begin
      head_round_q <= '0;
      round_end_q <= '0;
      release_q <= 1'b0;
    end else begin
      release_q <= round_left;
      if (plan_start_i) begin
        round_end_q <= first_round_beats;
      end
      if (round_left) begin
        head_round_q <= head_round_q + 1'b1;
        round_end_q  <= round_end_q + round_beats;
      end
    end
  end

  assign release_o = release_q;

  // Pair issue and the two-stage extract pipeline
  logic s1_valid_q, s2_bad_q;
  logic [PairWidth-1:0] s1_pair_q;
  logic [Lanes-1:0][2*ChunkBits-1:0] s1_bits_q;
  logic [Lanes-1:0][5:0] s1_shift_q;
  word_t [1:0] s2_word;
  logic s2_bad;

  // One word per cycle through the datapath: the pair leaves after its second word
  logic s2_half_q;
  logic s2_last;

  assign s2_last = !datapath_q || s2_half_q;
  assign enable = !s2_valid_q || (ld_ready_i && !s2_bad_q && s2_last);
  assign step   = run_q && !halt_i && enable && (pairs_issued_q != pairs_total_q) && (&lane_ready) &&
      !linear_q;


  // Integer chunk loads read their 8 data lanes as lanes 0 to 7, and word lane l takes its
  // digits from lane source[l]: l = 2g from lane g at N2 = 2, l = 4g + n2 from lane 2g + n2 at
  // N2 = 4, n2 < 2. The other lanes of such a word stay zero.
  logic [Lanes-1:0][2*ChunkBits-1:0] lane_bits;
  logic [Lanes-1:0][5:0] lane_shift;
  logic [Lanes-1:0][LaneIdxWidth-1:0] source;
  logic [Lanes-1:0] word_data;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      logic [LaneIdxWidth-1:0] chunk, next_chunk;
      logic [Chunks-1:0][ChunkBits-1:0] chunks;
      chunks = window_q[l];
      chunk = {head_q[l], pos_q[l][PosWidth-1:6]};
      next_chunk = carry_q[l] ? {head_q[l], (PosWidth - 6)'(0)} : chunk + 1'b1;
      lane_bits[l] = {chunks[next_chunk], carry_q[l] ? carry_data_q[l] : chunks[chunk]};
      lane_shift[l] = pos_q[l][5:0];
      unique case (spread_q)
        2'd1: begin
          word_data[l] = (l % 2 == 0);
          source[l] = LaneIdxWidth'(l / 2);
        end
        2'd2: begin
          word_data[l] = (l % 4 < 2);
          source[l] = LaneIdxWidth'(l / 4 * 2 + l % 2);
        end
        default: begin
          word_data[l] = active[l];
          source[l] = LaneIdxWidth'(l);
        end
      endcase
    end
  end

  // The lane bits load whenever the stage advances, step or not, because the lane-ready cone
  // behind step is too deep for this fan-out. Without a step s1_valid_q falls and they are unused.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (enable) begin
        s1_bits_q[l]  <= lane_bits[source[l]];
        s1_shift_q[l] <= lane_shift[source[l]];
      end
    end
    if (step) begin
      s1_pair_q <= pairs_issued_q[PairWidth-1:0];
    end
  end

  always_comb begin
    s2_word = '0;
    s2_bad  = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      // verilator lint_off UNUSEDSIGNAL  // two digits never reach past 2 * MaxDigitBits
      logic [2*ChunkBits-1:0] aligned;
      logic [2*MaxDigitBits-1:0] upper;
      // verilator lint_on UNUSEDSIGNAL
      aligned = '0;
      upper   = '0;
      if (is_int_q) begin
        if (word_data[l]) begin
          aligned = s1_bits_q[l] >> s1_shift_q[l];
          upper = (2 * MaxDigitBits)'(aligned) >> digit_bits_q;
          s2_word[0][l] = PointWidth'(aligned[MaxDigitBits-1:0] & digit_mask_q);
          s2_word[1][l] = PointWidth'(upper[MaxDigitBits-1:0] & digit_mask_q);
        end
      end else begin
        s2_word[0][l] = s1_bits_q[l][ChunkBits-1:0];
        s2_word[1][l] = s1_bits_q[l][2*ChunkBits-1:ChunkBits];
        // Linear words: beats 0 and 1 of the group make word 0, beats 2 and 3 word 1
        if (linear_q) begin
          s2_word[0][l] = window_q[l/(Lanes/2)][0][(l%(Lanes/2))*ChunkBits+:ChunkBits];
          s2_word[1][l] = (l < Lanes / 2) ? window_q[2][0][l*ChunkBits+:ChunkBits]
                        : realigned[(l-Lanes/2)*ChunkBits+:ChunkBits];
        end
        if (!canonical(s2_word[0][l]) || !canonical(s2_word[1][l])) begin
          s2_bad = 1'b1;
        end
      end
    end
  end

  // Output stage
  // The second stage is also the load port. Its words are stored on the slot of their bank
  // parity, so the ports leave registers. A load through the datapath keeps word j + 1 on slot
  // 1 and moves it to slot 0 once word j is taken.
  logic s2_load;
  logic [PairWidth-1:0] s2_pair;
  logic s2_swap;
  word_t [LoadSlots-1:0] slot_data_q;
  loc_t [LoadSlots-1:0] slot_index_q;
  logic [LoadSlots-1:0] offer_q;
  logic s2_valid_d, s2_bad_d;

  assign s2_load = (enable && s1_valid_q) || linear_land;
  assign s2_pair = linear_land ? PairWidth'(realigned_q >> 2) : s1_pair_q;
  assign s2_swap = !datapath_q && (^s2_pair);

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      slot_data_q[s2_swap]   <= s2_word[0];
      slot_data_q[!s2_swap]  <= s2_word[1];
      slot_index_q[s2_swap]  <= loc_t'({s2_pair, 1'b0});
      slot_index_q[!s2_swap] <= loc_t'({s2_pair, 1'b1});
    end else if (handed && datapath_q && !s2_half_q) begin
      slot_data_q[0]  <= slot_data_q[1];
      slot_index_q[0] <= slot_index_q[1];
    end
  end

  // The offer is set from the stage's next valid and bad flags and sees a halt a cycle late. The
  // words on offer in the halt's first cycle may still be taken. They belong to the halted load,
  // and the sequencer aborts its pass with it.
  always_comb begin
    s2_valid_d = s2_valid_q;
    s2_bad_d   = s2_bad_q;
    if (enable) begin
      s2_valid_d = s1_valid_q;
      s2_bad_d   = s1_valid_q && s2_bad;
    end
    if (linear_land) begin
      s2_valid_d = 1'b1;
      s2_bad_d   = s2_bad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else if (plan_clear_i) begin
      offer_q <= '0;
    end else begin
      offer_q[0] <= s2_valid_d && !s2_bad_d && !halt_i;
      offer_q[1] <= s2_valid_d && !s2_bad_d && !halt_i && !datapath_q;
    end
  end

  assign handed = offer_q[0] && ld_ready_i;
  assign delivered = handed && s2_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      finished_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_bad_q <= 1'b0;
      s2_half_q <= 1'b0;
      pairs_issued_q <= '0;
      pairs_done_q <= '0;
      linear_requested_q <= '0;
      linear_returned_q <= '0;
      realigned_q <= '0;
    end else if (plan_clear_i) begin
      run_q <= 1'b0;
      finished_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_bad_q <= 1'b0;
      s2_half_q <= 1'b0;
      pairs_issued_q <= '0;
      pairs_done_q <= '0;
      linear_requested_q <= '0;
      linear_returned_q <= '0;
      realigned_q <= '0;
    end else begin
      if (plan_start_i) begin
        run_q <= 1'b1;
      end else if (halt_i || finished_q) begin
        run_q <= 1'b0;
      end
      if (enable) begin
        s1_valid_q <= step;
      end
      s2_valid_q <= s2_valid_d;
      s2_bad_q   <= s2_bad_d;
      if (step || linear_land) begin
        pairs_issued_q <= pairs_issued_q + 1'b1;
      end
      if (linear_load || linear_zero) begin
        linear_requested_q <= linear_requested_q + 1'b1;
      end
      if (linear_return) begin
        linear_returned_q <= linear_returned_q + 1'b1;
      end
      if (realigned_valid) begin
        realigned_q <= realigned_q + 1'b1;
      end
      if (handed && datapath_q) begin
        s2_half_q <= !s2_half_q;
      end else if (enable) begin
        s2_half_q <= 1'b0;
      end
      if (delivered) begin
        pairs_done_q <= pairs_done_q + 1'b1;
        if (pairs_done_q + 1'b1 == pairs_total_q) begin
          finished_q <= 1'b1;
        end
      end
    end
  end

  assign ld_valid_o = offer_q;
  assign ld_index_o = slot_index_q;
  assign ld_data_o  = slot_data_q;

  // The noncanonical flag is a copy of the stage's valid and bad flags
  logic noncanonical_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noncanonical_q <= 1'b0;
    end else if (plan_clear_i) begin
      noncanonical_q <= 1'b0;
    end else begin
      noncanonical_q <= s2_valid_d && s2_bad_d;
    end
  end

  assign finished_o = finished_q;
  assign noncanonical_o = noncanonical_q;

  // Assertions
  for (genvar l = 0; l < Lanes; l++) begin : g_lane_checks
    `MK_ASSERT(InflightBound, 32'(fill_count(fill_q[l]
               )) + 32'(inflight_q[l]) <= (linear_q ? GatherCredits : 2), clk_i, rst_ni)
    `MK_ASSERT(NoPushIntoFull,
               return_valid && return_lane == LaneIdxWidth'(l) |-> !fill_q[l][tail_q[l]], clk_i,
               rst_ni)
    `MK_ASSERT(ArrivedWithinFetch, arrived_q[l] <= plan_fetch_i[l] || !run_q, clk_i, rst_ni)
    `MK_ASSERT(RequestedWithinArrived, requested_q[l] <= arrived_q[l], clk_i, rst_ni)
    `MK_ASSERT(FetchLeftTracks, run_q |-> fetch_left_q[l] == (requested_q[l] < plan_fetch_i[l]),
               clk_i, rst_ni)
    // A carry holds the rest of the head beat, which lies in its top chunk, and the next step
    // leaves it
    `MK_ASSERT(CarryTopChunk, pop[l] && frees_early[l] |-> &reach[l][PosWidth-1:6], clk_i, rst_ni)
    `MK_ASSERT(CarryCrosses, run_q && carry_q[l] |-> reach[l][PosWidth] && !frees[l], clk_i, rst_ni)
    `MK_ASSERT(CarryOneStep, step && carry_q[l] |=> !carry_q[l], clk_i, rst_ni)
  end
  // A halted load withdraws the words on offer, and the load path drops them with the load
  `MK_ASSERT(LoadWordsHold, ld_valid_o[0] && !ld_ready_i |=> $past(halt_i)
                            || (ld_valid_o[0] && $stable({ld_index_o, ld_data_o})), clk_i, rst_ni)
  `MK_ASSERT(OfferIsStage, ld_valid_o[0] |-> s2_valid_q && !s2_bad_q, clk_i, rst_ni)
  `MK_ASSERT(OfferAfterHalt, ld_valid_o[0] |-> !$past(halt_i), clk_i, rst_ni)
  `MK_ASSERT(DatapathSecondWord,
             ld_valid_o[0] && plan_datapath_i |-> ld_index_o[0][0] == s2_half_q, clk_i, rst_ni)
  `MK_ASSERT(SlotParity,
             ld_valid_o[0] && !plan_datapath_i |-> !(^ld_index_o[0]) && (^ld_index_o[1]), clk_i,
             rst_ni)
  `MK_ASSERT(SlotsTogether, ld_valid_o[1] |-> ld_valid_o[0], clk_i, rst_ni)
  `MK_ASSERT(DatapathOneSlot, plan_datapath_i |-> !ld_valid_o[1], clk_i, rst_ni)
  `MK_ASSERT(SpreadNarrow, plan_spread_i != '0 |-> plan_narrow_i && plan_is_int_i, clk_i, rst_ni)
  // The clear arrives a cycle after the next command has changed the plan, so a halted load's
  // stage may still show its half in that cycle
  `MK_ASSERT(DatapathHalfHeld, s2_half_q |-> s2_valid_q && (plan_datapath_i || plan_clear_i),
             clk_i, rst_ni)
  `MK_ASSERT(PairsInRange,
             run_q |-> pairs_done_q <= pairs_issued_q && pairs_issued_q <= pairs_total_q, clk_i,
             rst_ni)
  `MK_ASSERT(
      RoundEndTracks,
      run_q |-> round_end_q == (BeatCountWidth + 1)'(head_round_q + 1'b1) << (plan_narrow_i ? 5 : 4),
      clk_i, rst_ni)
  `MK_ASSERT(NoncanonicalIsStage, noncanonical_o == (s2_valid_q && s2_bad_q), clk_i, rst_ni)
  `MK_ASSERT(LinearLandsEmpty, linear_land |-> !s2_valid_q, clk_i, rst_ni)
  `MK_ASSERT(LinearZeroAlone, linear_zero |-> !req_load && !gather_req_o, clk_i, rst_ni)
  `MK_ASSERT(LinearReturnsOne, !(gather_valid_i && zero_return_q), clk_i, rst_ni)
  `MK_ASSERT(LinearWithinTotal, linear_q |-> linear_requested_q <= linear_total_q, clk_i, rst_ni)
  `MK_ASSERT(LinearInOrder, plan_linear_i && req_load |-> pick == linear_lane, clk_i, rst_ni)
  `MK_ASSERT(LinearLoadIsRequest, linear_q |-> linear_load == req_load, clk_i, rst_ni)
  // Gather credits: every request sent returns exactly one gather valid, and the credits, the
  // request register and the requests awaiting their beat always add up to the pool
  `MK_ASSERT(GatherCreditsKept,
             32'(credits_q) + 32'(req_valid_q) + 32'(pending_count_q) == GatherCredits, clk_i,
             rst_ni)
  `MK_ASSERT(ReturnMatchesRequest, gather_valid_i |-> pending_count_q != '0, clk_i, rst_ni)
  `MK_ASSERT(RequestOnCredit, req_load |-> credits_q != '0 || gather_valid_i, clk_i, rst_ni)
  `MK_ASSERT(ReturnCutAtLaneEnd, return_valid && return_cut != '0 |-> !fetch_left_q[return_lane],
             clk_i, rst_ni)

  // Held plan fields
  `MK_ASSERT(IsIntHeld, run_q |-> is_int_q == plan_is_int_i, clk_i, rst_ni)
  `MK_ASSERT(NarrowHeld, run_q |-> narrow_q == plan_narrow_i, clk_i, rst_ni)
  `MK_ASSERT(LinearHeld, run_q |-> linear_q == plan_linear_i, clk_i, rst_ni)
  `MK_ASSERT(DatapathHeld, run_q |-> datapath_q == plan_datapath_i, clk_i, rst_ni)
  `MK_ASSERT(SpreadHeld, run_q |-> spread_q == plan_spread_i, clk_i, rst_ni)
  `MK_ASSERT(DigitBitsHeld, run_q |-> digit_bits_q == plan_digit_bits_i, clk_i, rst_ni)
  `MK_ASSERT(LinearBeatsHeld, run_q |-> linear_beats_q == plan_linear_beats_i, clk_i, rst_ni)
  `MK_ASSERT(LinearBytesHeld, run_q |-> linear_bytes_q == plan_linear_bytes_i, clk_i, rst_ni)
  `MK_ASSERT(RoundsHeld, run_q |-> rounds_q == plan_rounds_i, clk_i, rst_ni)
  `MK_ASSERT(LinearOffsetHeld,
             run_q |-> linear_offset_q == plan_offset_i[0][AxiBeatBytesLog2-1:PointBytesLog2],
             clk_i, rst_ni)
  `MK_ASSERT(LogNStable, run_q |-> $stable(plan_log_n_i), clk_i, rst_ni)
  `MK_ASSERT(OffsetsStable, run_q |-> $stable({plan_offset_i, plan_end_offset_i}), clk_i, rst_ni)
  `MK_ASSERT(FetchStable, run_q |-> $stable(plan_fetch_i), clk_i, rst_ni)

endmodule
