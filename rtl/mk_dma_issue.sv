// Load control of one scratchpad: lane plan, read bursts in rounds, and the load status
//
// A load is cut into 16 lanes (8 for integers) of N/16 points each. We first walk the lanes
// once to find each lane's first beat, beat count and byte offsets, then issue the reads in
// rounds, one round slot of the gather buffer per round. A point round is 16 beats of each of
// the 16 lanes. An integer load has 8 lanes, so its rounds are 32 beats deep to fill the slot.
// Errors, noncanonical points and aborts stop the issue, and the load ends once its reads have
// drained. Chunk loads of a large job place their lanes by the chunk plan, and a linear load
// reads round r of lane l from beat 256r + 16l of the operand. The plan's order picks which
// stride steps inside a group of lanes and which lanes stay zero. An integer chunk load has data
// only on the 8 lanes of segments below N2/2, so we walk just those, as the integer rounds'
// lanes 0 to 7, and the unpacker spreads them back to their word lanes.

`include "mk_assert.svh"

module mk_dma_issue
  import mk_pkg::*;
#(
    parameter int unsigned AxiAddrWidth = 48,
    parameter int unsigned MaxLogN = 16,
    localparam int unsigned BeatAddrWidth = AxiAddrWidth - AxiBeatBytesLog2,
    localparam int unsigned BeatCountWidth = MaxLogN - 5,
    localparam int unsigned RoundCountWidth = BeatCountWidth - 3,
    localparam int unsigned SlotAddrWidth = LaneIdxWidth + $clog2(MaxBurstBeats),
    localparam int unsigned LinearCountWidth = BeatCountWidth + LaneIdxWidth,
    localparam int unsigned LinearByteWidth = LinearCountWidth + AxiBeatBytesLog2
) (
    input logic clk_i,
    input logic rst_ni,

    // Load command
    input  logic       load_valid_i,
    output logic       load_ready_o,
    input  load_cmd_t  load_cmd_i,
    input  load_plan_t load_plan_i,
    input  logic       load_abort_i,
    output logic       load_done_o,
    output status_e    load_status_o,

    // Lane plan for the unpacker
    output logic                                                     plan_clear_o,
    output logic                                                     plan_start_o,
    output logic                                                     plan_is_int_o,
    output logic                                                     plan_narrow_o,
    output logic                                                     plan_linear_o,
    output logic                                                     plan_datapath_o,
    output logic        [   SplitLogWidth-1:0]                       plan_spread_o,
    output logic        [LinearCountWidth-1:0]                       plan_linear_beats_o,
    output logic        [ LinearByteWidth-1:0]                       plan_linear_bytes_o,
    output digit_bits_t                                              plan_digit_bits_o,
    output log_n_t                                                   plan_log_n_o,
    output logic        [ RoundCountWidth-1:0]                       plan_rounds_o,
    output logic        [           Lanes-1:0][AxiBeatBytesLog2-1:0] plan_offset_o,
    output logic        [           Lanes-1:0][AxiBeatBytesLog2-1:0] plan_end_offset_o,
    output logic        [           Lanes-1:0][  BeatCountWidth-1:0] plan_fetch_o,
    output logic                                                     halt_o,

    // Round slots of the gather buffer
    output logic round_req_o,
    input  logic round_gnt_i,
    output logic round_active_o,
    input  logic round_hold_i,
    output logic chunk_open_o,

    // Read bursts
    output logic                     burst_valid_o,
    input  logic                     burst_ready_i,
    output logic [BeatAddrWidth-1:0] burst_beat_o,
    output logic [BurstLenWidth-1:0] burst_len_o,
    output logic [ LaneIdxWidth-1:0] burst_lane_o,
    output logic [SlotAddrWidth-1:0] burst_addr_o,
    output logic                     burst_last_o,

    // Events
    input logic read_error_i,
    input logic drained_i,
    input logic unpack_finished_i,
    input logic unpack_noncanonical_i
);

  typedef enum logic [2:0] {
    LoadIdle,
    LoadPlan,
    LoadRound,
    LoadIssue,
    LoadWait,
    LoadDrain
  } load_state_e;

  // Lane positions are kept relative to the operand's first beat. They stay below
  // 2^(MaxLogN+MaxSplitLog+4) bytes, so the plan needs no address-wide sums. A carry into the
  // upper address bits is selected from a precomputed increment.
  localparam int unsigned RelWidth = MaxLogN + MaxSplitLog + 4;
  localparam int unsigned RelBeatWidth = RelWidth - AxiBeatBytesLog2;
  localparam int unsigned BaseHighWidth = BeatAddrWidth - RelBeatWidth;
  localparam int unsigned TotalWidth = BeatCountWidth + LaneIdxWidth;
  // Beats of one lane in a round, for integer and point operands
  localparam int unsigned IntRoundBeats = 32;
  localparam int unsigned PointRoundBeats = 16;
  localparam int unsigned IssuedWidth = $clog2(IntRoundBeats);
  localparam int unsigned PointIssuedWidth = $clog2(PointRoundBeats);
  localparam int unsigned RoundPosWidth = IssuedWidth + 1;
  localparam int unsigned PagePosWidth = PageBeatWidth + 1;
  // A linear load's virtual lane steps one round of all lanes, 256 beats, between its rounds
  localparam int unsigned LinearRoundBeats = Lanes * PointRoundBeats;
  localparam int unsigned LinearRoundBits = $clog2(LinearRoundBeats);
  localparam int unsigned PointBytesLog2 = $clog2(PointWidth / 8);
  // A chunk of N1 points has lanes of N1/8 points in the negacyclic forward cross
  localparam int unsigned ChunkMaxLogN = (MaxLogN < MaxLogNLimit) ? MaxLogN + 1 : MaxLogNLimit;

  load_state_e state_q, state_d;
  status_e status_q, status_d;
  // verilator lint_off UNUSEDSIGNAL  // the address above AxiAddrWidth and the twist flag
  load_cmd_t  cmd_q;
  load_plan_t layout_q;
  // verilator lint_on UNUSEDSIGNAL
  logic wide, narrow;

  // Plan walk
  logic [LaneIdxWidth:0] plan_lane_q;
  logic [RelWidth-1:0] rel_start_q, rel_end_q, op_end_q;
  logic [RelWidth-1:0] row_start_q, row_end_q, quarter_q, segment_q;
  logic [LaneIdxWidth-2:0] group_lane_q, group_last_q;
  logic [LaneIdxWidth-1:0] group_data_q;
  logic [LinearCountWidth-1:0] linear_beats_q;
  logic [BaseHighWidth-1:0] base_high_inc_q;
  logic plan_b_valid_q;
  logic [LaneIdxWidth-1:0] plan_b_lane_q;
  logic plan_b_empty_q;
  logic [RelBeatWidth-1:0] plan_b_first_q;
  logic [RelWidth-1:0] plan_b_end_q;

  // Lane tables
  logic [Lanes-1:0][BeatAddrWidth-1:0] next_beat_q;
  logic [Lanes-1:0][BeatCountWidth-1:0] fetch_q, left_q;
  logic [Lanes-1:0][IssuedWidth-1:0] issued_q;
  logic [Lanes-1:0][AxiBeatBytesLog2-1:0] offset_q, end_offset_q;
  logic [BeatCountWidth-1:0] max_fetch_q;
  logic [TotalWidth-1:0] remaining_q;

  logic plan_done;
  logic plan_clear_q, plan_start_q;
  logic stop;
  logic accept;
  logic chunk_load;

  assign stop = (status_q != StOk);
  assign accept = (state_q == LoadIdle) && load_valid_i;
  assign chunk_load = (load_plan_i.chunk.split_log != '0) && !load_plan_i.linear;

  // Integer loads take rounds of 32 beats on 8 lanes, chunk loads included
  assign wide = (layout_q.chunk.split_log != '0) && !layout_q.linear;
  assign narrow = cmd_q.is_int;

  // Lane geometry
  // verilator lint_off UNUSEDSIGNAL  // only the size fields matter here
  function automatic logic [RelWidth-1:0] lane_bytes(input load_cmd_t cmd, input load_plan_t plan);
    logic [RelWidth-1:0] bytes;
    if (plan.linear) begin
      bytes = RelWidth'(LinearRoundBeats / Lanes) << AxiBeatBytesLog2;
    end else if (cmd.is_int) begin
      bytes = RelWidth'(cmd.digit_bits) << (cmd.log_n - log_n_t'(7));
    end else begin
      bytes = RelWidth'(1) << (cmd.log_n - log_n_t'(1));
    end
    return bytes;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Chunk lanes start past the chunk offset and step by segment within a group of N2 lanes
  logic [RelWidth-1:0] first_start;

  assign first_start = wide ?
      RelWidth'(cmd_q.addr[AxiBeatBytesLog2-1:0]) + RelWidth'(layout_q.chunk.offset) :
      RelWidth'(cmd_q.addr[AxiBeatBytesLog2-1:0]);

  // Operand end relative to its first beat, held at all ones when it lies past every lane
  logic [RelWidth:0] op_end_sum;
  logic op_end_far;

  assign op_end_sum = (RelWidth + 1)'(cmd_q.len[RelWidth-1:0]) +
      (RelWidth + 1)'(cmd_q.addr[AxiBeatBytesLog2-1:0]);
  assign op_end_far = op_end_sum[RelWidth] || (cmd_q.len[31:RelWidth] != '0);

  // Lane groups of the chunk orders
  logic [LaneIdxWidth-2:0] group_last;
  logic [LaneIdxWidth-1:0] group_data;
  // The layout build's lane offsets are narrower than the plan's stride fields
  // verilator lint_off UNUSEDSIGNAL
  logic [PassOffsetWidth-1:0] group_inner, group_outer;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    group_inner = layout_q.chunk.segment_stride;
    group_outer = layout_q.chunk.quarter_stride;
    group_last  = (LaneIdxWidth - 1)'((1 << layout_q.chunk.split_log) - 1);
    group_data  = LaneIdxWidth'(1) << layout_q.chunk.split_log;
    unique case (layout_q.chunk.order)
      PlanNegacyclic: begin
        group_last = (LaneIdxWidth - 1)'((2 << layout_q.chunk.split_log) - 1);
      end
      PlanInterleave: begin
        group_inner = layout_q.chunk.quarter_stride;
        group_outer = layout_q.chunk.segment_stride;
        group_last  = (LaneIdxWidth - 1)'((Lanes >> layout_q.chunk.split_log) - 1);
        group_data  = LaneIdxWidth'(Lanes >> layout_q.chunk.split_log);
      end
      default: begin
        if (cmd_q.is_int) begin
          group_last = (LaneIdxWidth - 1)'((1 << (layout_q.chunk.split_log - 1'b1)) - 1);
          group_data = LaneIdxWidth'(1) << (layout_q.chunk.split_log - 1'b1);
        end
      end
    endcase
  end

  // First stage of the plan: clip the lane to the operand. Two cycles set the walk up after a
  // command is taken. The first sizes the lanes and places the first lane's start, and the
  // second adds the two for its end and forms the operand's end. We keep the shift of the lane
  // size and the sum in separate cycles to hold the setup within the clock.
  logic prepare_q, setup_q;
  logic [RelWidth-1:0] lane_size_q;
  logic plan_step;

  assign plan_step = (state_q == LoadPlan) && !prepare_q && !setup_q && !plan_lane_q[LaneIdxWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_lane_q <= '0;
      plan_b_valid_q <= 1'b0;
      prepare_q <= 1'b0;
      setup_q <= 1'b0;
    end else begin
      plan_b_valid_q <= 1'b0;
      prepare_q <= accept;
      setup_q <= prepare_q;
      if (accept) begin
        plan_lane_q <= '0;
      end else if (plan_step) begin
        plan_lane_q <= plan_lane_q + 1'b1;
        plan_b_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= load_cmd_i;
      layout_q <= load_plan_i;
    end
    if (prepare_q) begin
      lane_size_q <= lane_bytes(cmd_q, layout_q);
    end
    if (setup_q) begin
      op_end_q <= op_end_far ? '1 : op_end_sum[RelWidth-1:0];
      base_high_inc_q <= cmd_q.addr[AxiAddrWidth-1-:BaseHighWidth] + 1'b1;
      quarter_q <= !wide ? lane_size_q : RelWidth'(group_outer);
      segment_q <= RelWidth'(group_inner);
      group_last_q <= wide ? group_last : '0;
      group_data_q <= wide ? group_data : LaneIdxWidth'(1);
    end
    // Beats that a linear operand touches, from its offset in the first beat to its end
    if (state_q == LoadPlan) begin
      linear_beats_q <= (cmd_q.len == '0) ? '0 :
          LinearCountWidth'(op_end_q[RelWidth-1:AxiBeatBytesLog2]) +
          LinearCountWidth'(op_end_q[AxiBeatBytesLog2-1:0] != '0);
    end
  end

  // Lane walk. Lane l = N2 * g + n2 of a cross chunk starts at row g plus n2 segments, and an
  // ordinary load is the case N2 = 1 with the lane size as the row step. The other orders swap
  // the strides or widen the group, and lanes at or past the group's data count stay zero.
  logic group_wrap;

  assign group_wrap = (group_lane_q == group_last_q);

  always_ff @(posedge clk_i) begin
    if (prepare_q) begin
      rel_start_q <= first_start;
      row_start_q <= first_start;
    end else if (setup_q) begin
      rel_end_q <= rel_start_q + lane_size_q;
      row_end_q <= rel_start_q + lane_size_q;
      group_lane_q <= '0;
    end else if (state_q == LoadPlan && !plan_lane_q[LaneIdxWidth]) begin
      if (group_wrap) begin
        rel_start_q <= row_start_q + quarter_q;
        rel_end_q <= row_end_q + quarter_q;
        row_start_q <= row_start_q + quarter_q;
        row_end_q <= row_end_q + quarter_q;
        group_lane_q <= '0;
      end else begin
        rel_start_q <= rel_start_q + segment_q;
        rel_end_q <= rel_end_q + segment_q;
        group_lane_q <= group_lane_q + 1'b1;
      end
      plan_b_lane_q <= plan_lane_q[LaneIdxWidth-1:0];
      plan_b_first_q <= rel_start_q[RelWidth-1:AxiBeatBytesLog2];
      plan_b_end_q <= (rel_end_q < op_end_q) ? rel_end_q : op_end_q;
      plan_b_empty_q <= (rel_start_q >= op_end_q) || (narrow && plan_lane_q[LaneIdxWidth-1]) ||
          (LaneIdxWidth'(group_lane_q) >= group_data_q);
      offset_q[plan_lane_q[LaneIdxWidth-1:0]] <= rel_start_q[AxiBeatBytesLog2-1:0];
    end
  end

  // Second stage: beat counts and the lane's first beat. A linear lane takes 16 beats of every
  // round that the operand's beats fill, and what is left of them in the round they end in.
  logic [LinearCountWidth-LinearRoundBits-1:0] linear_rounds;
  logic [LaneIdxWidth-1:0] linear_end_lane;
  logic [PointIssuedWidth-1:0] linear_end_beats;
  logic [BeatCountWidth-1:0] linear_fetch;

  assign {linear_rounds, linear_end_lane, linear_end_beats} = linear_beats_q;

  always_comb begin
    linear_fetch = BeatCountWidth'(linear_rounds) << PointIssuedWidth;
    if (linear_end_lane > plan_b_lane_q) begin
      linear_fetch = linear_fetch + BeatCountWidth'(PointRoundBeats);
    end else if (linear_end_lane == plan_b_lane_q) begin
      linear_fetch = linear_fetch + BeatCountWidth'(linear_end_beats);
    end
  end

  logic [RelBeatWidth:0] plan_b_end_beat;
  logic [BeatCountWidth-1:0] plan_b_fetch;
  logic [RelBeatWidth:0] plan_b_low_sum;
  logic [BeatAddrWidth-1:0] plan_b_first_beat;

  assign plan_b_end_beat = (RelBeatWidth + 1)'(plan_b_end_q[RelWidth-1:AxiBeatBytesLog2]) +
      (RelBeatWidth + 1)'(plan_b_end_q[AxiBeatBytesLog2-1:0] != '0);
  assign plan_b_fetch = layout_q.linear ? linear_fetch
                      : plan_b_empty_q ? '0
                      : BeatCountWidth'(plan_b_end_beat - (RelBeatWidth + 1)'(plan_b_first_q));
  assign plan_b_low_sum = (RelBeatWidth + 1)'(cmd_q.addr[AxiBeatBytesLog2+:RelBeatWidth]) +
      (RelBeatWidth + 1)'(plan_b_first_q);
  assign plan_b_first_beat = {
    plan_b_low_sum[RelBeatWidth] ? base_high_inc_q : cmd_q.addr[AxiAddrWidth-1-:BaseHighWidth],
    plan_b_low_sum[RelBeatWidth-1:0]
  };
  assign plan_done = plan_lane_q[LaneIdxWidth] && !plan_b_valid_q;

  // Burst pipeline. The select stage reads one lane's table entry and sizes its next burst. The
  // output stage holds that burst on the read engine's port, and its handshake updates the lane.
  // A lane whose round needs a second burst waits one cycle for that update.
  logic [LaneIdxWidth-1:0] issue_lane_q;
  logic walk_done_q;
  logic out_valid_q;
  logic [BeatAddrWidth-1:0] out_beat_q;
  logic [BurstLenWidth-1:0] out_len_q;
  logic [LaneIdxWidth-1:0] out_lane_q;
  logic [IssuedWidth-1:0] out_issued_q;
  logic [BeatCountWidth-1:0] out_left_q;
  logic out_lane_end_q, out_round_end_q, out_page_end_q, out_jump_q;
  logic [SlotAddrWidth-1:0] out_addr_q;
  logic burst_fire;
  logic round_reset;
  logic round_end;

  // Select stage
  logic [BeatCountWidth-1:0] lane_left;
  logic [IssuedWidth-1:0] lane_issued;
  logic [PageBeatWidth-1:0] lane_page_beat;
  logic [RoundPosWidth-1:0] round_pos, round_beats, to_round_end;
  logic [ PagePosWidth-1:0] to_page_end;
  logic [BurstLenWidth-1:0] len;
  logic lane_has_beats, lane_end, last_lane;
  logic select;

  assign lane_left = left_q[issue_lane_q];
  assign lane_issued = issued_q[issue_lane_q];
  assign lane_page_beat = next_beat_q[issue_lane_q][PageBeatWidth-1:0];
  assign lane_has_beats = (lane_left != '0);
  assign round_beats = narrow ? RoundPosWidth'(IntRoundBeats) : RoundPosWidth'(PointRoundBeats);
  assign round_pos = narrow ? RoundPosWidth'(lane_issued[IssuedWidth-1:0])
                            : RoundPosWidth'(lane_issued[PointIssuedWidth-1:0]);
  assign to_round_end = round_beats - round_pos;
  assign to_page_end = PagePosWidth'(2 ** PageBeatWidth) - PagePosWidth'(lane_page_beat);
  assign last_lane = narrow ? (issue_lane_q == LaneIdxWidth'(Lanes / 2 - 1))
                            : (issue_lane_q == LaneIdxWidth'(Lanes - 1));

  always_comb begin
    len = BurstLenWidth'(MaxBurstBeats);
    if (to_round_end < RoundPosWidth'(len)) begin
      len = BurstLenWidth'(to_round_end);
    end
    if (PagePosWidth'(len) > to_page_end) begin
      len = BurstLenWidth'(to_page_end);
    end
    if (BeatCountWidth'(len) > lane_left) begin
      len = BurstLenWidth'(lane_left);
    end
  end

  assign lane_end = !lane_has_beats || (RoundPosWidth'(len) == to_round_end) ||
      (BeatCountWidth'(len) == lane_left);

  // The walk runs ahead while the load waits for its round slot
  assign select = (state_q == LoadRound || state_q == LoadIssue) && !walk_done_q &&
      (!out_valid_q || (out_lane_end_q && burst_fire));
  assign burst_fire = burst_valid_o && burst_ready_i;

  // Round end: the last burst leaves, or the walk passes the last lane with nothing to send
  assign round_end = (state_q == LoadIssue) && ((burst_fire && out_round_end_q) ||
      (select && last_lane && !lane_has_beats) || (walk_done_q && !out_valid_q));
  assign round_reset = (state_q == LoadPlan) || round_end;

  logic out_valid_d;

  always_comb begin
    out_valid_d = out_valid_q;
    if (round_reset || stop) begin
      out_valid_d = 1'b0;
    end else if (select && lane_has_beats) begin
      out_valid_d = 1'b1;
    end else if (burst_fire) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_lane_q <= '0;
      walk_done_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
      if (round_reset || stop) begin
        issue_lane_q <= '0;
        walk_done_q  <= 1'b0;
      end else if (select && lane_end) begin
        if (last_lane) begin
          walk_done_q <= 1'b1;
        end else begin
          issue_lane_q <= issue_lane_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select && lane_has_beats) begin
      out_beat_q <= next_beat_q[issue_lane_q];
      out_len_q <= len;
      out_lane_q <= issue_lane_q;
      out_issued_q <= lane_issued;
      out_left_q <= lane_left;
      out_lane_end_q <= lane_end;
      out_round_end_q <= lane_end && last_lane;
      out_page_end_q <= (PagePosWidth'(len) == to_page_end);
      out_jump_q <= layout_q.linear && (RoundPosWidth'(len) == to_round_end);
      out_addr_q <= narrow ? {issue_lane_q[LaneIdxWidth-2:0], lane_issued[IssuedWidth-1:0]}
                           : {issue_lane_q, lane_issued[PointIssuedWidth-1:0]};
    end
  end

  // Output stage. The burst valid is a copy of the state, output and stop flags taken from their
  // next values, so it leaves a register on the same cycle as the decode it replaces. The slot
  // address is packed by the narrow flag in the select stage for the same reason.
  logic burst_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
    end else begin
      burst_valid_q <= (state_d == LoadIssue) && out_valid_d && (status_d == StOk);
    end
  end

  assign burst_valid_o = burst_valid_q;
  assign burst_last_o  = out_round_end_q;
  assign burst_beat_o  = out_beat_q;
  assign burst_len_o   = out_len_q;
  assign burst_lane_o  = out_lane_q;
  assign burst_addr_o  = out_addr_q;

  // Lane updates: bursts never cross 4 KiB, so the page number only steps at a page's end. A
  // linear lane that ends its round jumps to its part of the next round, 256 beats past the
  // start of this one. That start lies the issued count below this burst, so the low byte takes
  // the count off and the bits above it step unless it borrowed.
  logic [BeatAddrWidth-1:0] out_next_beat, out_jump_beat;
  logic [LinearRoundBits:0] jump_low;
  logic [BeatAddrWidth-1:LinearRoundBits] jump_high;

  assign jump_low = (LinearRoundBits + 1)'(out_beat_q[LinearRoundBits-1:0]) -
      (LinearRoundBits + 1)'(out_issued_q[PointIssuedWidth-1:0]);
  assign jump_high = out_beat_q[BeatAddrWidth-1:LinearRoundBits];
  assign out_jump_beat = {
    jump_low[LinearRoundBits] ? jump_high : jump_high + 1'b1, jump_low[LinearRoundBits-1:0]
  };
  assign out_next_beat = out_jump_q ? out_jump_beat :
      out_page_end_q ?
      {out_beat_q[BeatAddrWidth-1:PageBeatWidth] + 1'b1, PageBeatWidth'(0)} :
      {out_beat_q[BeatAddrWidth-1:PageBeatWidth],
       out_beat_q[PageBeatWidth-1:0] + PageBeatWidth'(out_len_q)};

  // Round count of the longest lane, kept beside the longest lane's beat count so that the
  // unpacker and the chunk order take it from a register
  function automatic logic [RoundCountWidth-1:0] round_count(input logic [BeatCountWidth-1:0] beats,
                                                             input logic is_narrow);
    return is_narrow ?
        RoundCountWidth'((beats + BeatCountWidth'(IntRoundBeats - 1)) >> IssuedWidth) :
        RoundCountWidth'((beats + BeatCountWidth'(PointRoundBeats - 1)) >> PointIssuedWidth);
  endfunction

  logic [RoundCountWidth-1:0] rounds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_fetch_q <= '0;
      rounds_q <= '0;
      remaining_q <= '0;
      issued_q <= '0;
    end else begin
      if (accept) begin
        max_fetch_q <= '0;
        rounds_q <= '0;
        remaining_q <= '0;
        issued_q <= '0;
      end else if (plan_b_valid_q) begin
        if (plan_b_fetch > max_fetch_q) begin
          max_fetch_q <= plan_b_fetch;
          rounds_q <= round_count(plan_b_fetch, narrow);
        end
        remaining_q <= remaining_q + TotalWidth'(plan_b_fetch);
      end else if (burst_fire) begin
        remaining_q <= remaining_q - TotalWidth'(out_len_q);
        issued_q[out_lane_q] <= out_issued_q + out_len_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_b_valid_q) begin
      fetch_q[plan_b_lane_q] <= plan_b_fetch;
      left_q[plan_b_lane_q] <= plan_b_fetch;
      next_beat_q[plan_b_lane_q] <= plan_b_first_beat;
      end_offset_q[plan_b_lane_q] <= plan_b_end_q[AxiBeatBytesLog2-1:0];
    end else if (burst_fire) begin
      left_q[out_lane_q] <= out_left_q - BeatCountWidth'(out_len_q);
      next_beat_q[out_lane_q] <= out_next_beat;
    end
  end

  // Load sequence
  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    unique case (state_q)
      LoadIdle: begin
        if (load_valid_i) begin
          state_d  = LoadPlan;
          status_d = StOk;
        end
      end
      LoadPlan: begin
        if (plan_done) begin
          state_d = LoadRound;
        end
      end
      LoadRound: begin
        if (remaining_q == '0) begin
          state_d = LoadWait;
        end else if (round_gnt_i) begin
          state_d = LoadIssue;
        end
      end
      LoadIssue: begin
        if (round_end) begin
          state_d = LoadRound;
        end
      end
      LoadWait: begin
        if (unpack_finished_i) begin
          state_d = LoadDrain;
        end
      end
      LoadDrain: begin
        if (drained_i) begin
          state_d = LoadIdle;
        end
      end
      default: state_d = LoadIdle;
    endcase

    // The first failure wins and sends the load to drain. The unpacker's flag still shows the
    // last load in the cycle that its clear arrives, so it is not taken then.
    if (state_q != LoadIdle && status_q == StOk) begin
      if (read_error_i) begin
        status_d = StReadError;
      end else if (unpack_noncanonical_i && !plan_clear_q) begin
        status_d = StNoncanonical;
      end else if (load_abort_i) begin
        status_d = StAborted;
      end
    end
    if (state_q != LoadIdle && status_d != StOk) begin
      state_d = drained_i && state_q == LoadDrain ? LoadIdle : LoadDrain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LoadIdle;
      status_q <= StOk;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
    end
  end

  // Border flags
  // Ready, halt and round active are the next-state decodes, so they keep their cycles. The done
  // flag follows the drained load into the idle state, a cycle after the drain ends, and the
  // status it reports holds until the next command is taken. A halt is held one cycle past the
  // accept of the next command, until the unpacker's clear arrives, so that the words a halted
  // load left in its output stage are never offered.
  logic ready_q, done_q, halt_q, round_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
      done_q <= 1'b0;
      halt_q <= 1'b0;
      round_active_q <= 1'b0;
    end else begin
      ready_q <= (state_d == LoadIdle);
      done_q <= (state_q == LoadDrain) && drained_i;
      halt_q <= (status_d != StOk) || (accept && stop);
      round_active_q <= (state_d == LoadIssue);
    end
  end

  assign load_ready_o = ready_q;
  assign load_done_o = done_q;
  assign load_status_o = status_q;
  assign round_active_o = round_active_q;
  assign halt_o = halt_q;

  // The round request leaves from a register, loaded from the next state so that the arbiter
  // sees it in the same cycle as the state it stands for. The burst that sends the load's last
  // beats ends it. A hold that lifts is seen a cycle late, which only delays the request.
  logic round_req_q;
  logic last_burst;

  assign last_burst = burst_fire && (remaining_q == TotalWidth'(out_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_req_q <= 1'b0;
    end else begin
      round_req_q <= (state_d == LoadRound) && (remaining_q != '0) && !last_burst && !round_hold_i;
    end
  end

  assign round_req_o = round_req_q;

  // Chunk order. A chunk or linear load stays open until its last round has been granted, and
  // the other channel's holds its requests meanwhile. Counting the grants rather than waiting
  // for the issue to end lets the next chunk take a slot while the last round is still sent.
  // The open flag is loaded from the next state, status and grant count, but from the round count
  // as it stands. That count only moves during the plan walk, never in a cycle that leads to a
  // round or issue state.
  logic chunk_q, chunk_d;
  logic [RoundCountWidth-1:0] granted_q, granted_d;
  logic chunk_open_q;

  always_comb begin
    chunk_d   = chunk_q;
    granted_d = granted_q;
    if (accept) begin
      chunk_d   = (load_plan_i.chunk.split_log != '0) || load_plan_i.linear;
      granted_d = '0;
    end else if (round_gnt_i) begin
      granted_d = granted_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= 1'b0;
      granted_q <= '0;
      chunk_open_q <= 1'b0;
    end else begin
      chunk_q <= chunk_d;
      granted_q <= granted_d;
      chunk_open_q <= chunk_d && (status_d == StOk) && ((state_d == LoadPlan) ||
          ((state_d == LoadRound || state_d == LoadIssue) && granted_d != rounds_q));
    end
  end

  assign chunk_open_o = chunk_open_q;

  // Plan start and clear
  // The start is set in the cycle of the last lane's second stage, which is the cycle before the
  // plan is done. The clear reaches the unpacker a cycle after the command is taken, well before
  // the plan starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_clear_q <= 1'b0;
      plan_start_q <= 1'b0;
    end else begin
      plan_clear_q <= accept;
      plan_start_q <= (state_q == LoadPlan) && (state_d == LoadPlan) && plan_b_valid_q &&
          plan_lane_q[LaneIdxWidth];
    end
  end

  // Chunk split for the unpacker, kept only for a wide integer load
  logic [SplitLogWidth-1:0] spread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_q <= '0;
    end else if (accept) begin
      spread_q <= (chunk_load && load_cmd_i.is_int) ? load_plan_i.chunk.split_log : '0;
    end
  end

  // Plan outputs
  assign plan_clear_o = plan_clear_q;
  assign plan_start_o = plan_start_q;
  assign plan_is_int_o = cmd_q.is_int;
  assign plan_narrow_o = narrow;
  assign plan_linear_o = layout_q.linear;
  assign plan_datapath_o = layout_q.datapath;
  assign plan_spread_o = spread_q;
  assign plan_linear_beats_o = linear_beats_q;
  assign plan_linear_bytes_o = LinearByteWidth'(cmd_q.len);
  assign plan_digit_bits_o = cmd_q.digit_bits;
  assign plan_log_n_o = cmd_q.log_n;
  assign plan_rounds_o = rounds_q;
  assign plan_offset_o = offset_q;
  assign plan_end_offset_o = end_offset_q;
  assign plan_fetch_o = fetch_q;

  // Assertions
  // A stopped load withdraws its burst before the read engine takes it, so no read is started
  `MK_ASSERT(BurstHold, burst_valid_o && !burst_ready_i |=> stop || (burst_valid_o && $stable
                        ({burst_beat_o, burst_len_o, burst_lane_o, burst_addr_o})), clk_i, rst_ni)
  `MK_ASSERT(BurstLenRange,
             burst_valid_o |-> burst_len_o != '0 && burst_len_o <= BurstLenWidth'(MaxBurstBeats),
             clk_i, rst_ni)
  `MK_ASSERT(
      BurstInPage,
      burst_valid_o |-> PagePosWidth'(burst_beat_o[PageBeatWidth-1:0]) + PagePosWidth'(burst_len_o) <= PagePosWidth'(2 ** PageBeatWidth),
      clk_i, rst_ni)
  `MK_ASSERT(BurstInLane, burst_valid_o |-> BeatCountWidth'(burst_len_o) <= out_left_q, clk_i,
             rst_ni)
  `MK_ASSERT(IntLanesOnly, burst_valid_o && narrow |-> 32'(burst_lane_o) < Lanes / 2, clk_i, rst_ni)
  `MK_ASSERT(LeftWithinFetch, state_q == LoadIssue |-> lane_left <= fetch_q[issue_lane_q], clk_i,
             rst_ni)
  `MK_ASSERT(SelectAfterUpdate, select |-> !(out_valid_q && out_lane_q == issue_lane_q), clk_i,
             rst_ni)
  // The registered grant answers the request of the cycle before, which a stop may have dropped
  `MK_ASSERT(GrantOnlyOnRequest, round_gnt_i |-> round_req_o || stop, clk_i, rst_ni)
  `MK_ASSERT(GrantAfterRequest, round_gnt_i |-> $past(round_req_o), clk_i, rst_ni)
  `MK_ASSERT(RoundRequestHold, round_req_o && !round_gnt_i |=> round_req_o || stop, clk_i, rst_ni)
  `MK_ASSERT(RoundRequestState,
             round_req_o |-> state_q == LoadRound && !stop && remaining_q != '0 && !round_hold_i,
             clk_i, rst_ni)
  `MK_ASSERT(GrantsWithinPlan, round_gnt_i |-> granted_q < plan_rounds_o, clk_i, rst_ni)
  // The relative plan holds every lane of a load within 2^(MaxLogN+4) bytes. A chunk load may
  // be one size larger, for the negacyclic forward cross of a chunk of N1 points.
  `MK_ASSERT(
      LoadSizeRange,
      load_valid_i |-> load_cmd_i.log_n >= log_n_t'(MinLogN) && 32'(load_cmd_i.log_n) <= (chunk_load ? ChunkMaxLogN : MaxLogN) && (!load_cmd_i.is_int || 32'(load_cmd_i.digit_bits) <= MaxDigitBits),
      clk_i, rst_ni)
  // Chunk lanes lie inside one scratch region, and a linear load is a point operand of at most
  // 2^log_n points
  `MK_ASSERT(
      ChunkPlanRange,
      load_valid_i && chunk_load |-> 32'(load_plan_i.chunk.split_log) <= MaxSplitLog && ((load_plan_i.chunk.offset | load_plan_i.chunk.segment_stride | load_plan_i.chunk.quarter_stride) >> (RelWidth - 2)) == '0 && load_plan_i.chunk.order != PlanSegments,
      clk_i, rst_ni)
  `MK_ASSERT(
      LinearOperand,
      load_valid_i && load_plan_i.linear |-> !load_cmd_i.is_int && load_cmd_i.addr[PointBytesLog2-1:0] == '0 && load_cmd_i.len <= OperandLenWidth'(8) << load_cmd_i.log_n,
      clk_i, rst_ni)
  // Integer operands reach chunk loads only through the cyclic forward cross
  `MK_ASSERT(
      IntChunkCross,
      load_valid_i && chunk_load && load_cmd_i.is_int |-> load_plan_i.chunk.order == PlanCross,
      clk_i, rst_ni)
  `MK_ASSERT(LinearJumpAtRoundEnd, burst_fire && out_jump_q |-> out_lane_end_q, clk_i, rst_ni)
  // Bursts cover only lines that hold bytes of the operand, from the line of its first byte to
  // the line of its last
  `MK_ASSERT(
      BurstInOperand,
      burst_valid_o |-> burst_beat_o >= cmd_q.addr[AxiAddrWidth-1:AxiBeatBytesLog2] && (AxiAddrWidth + 1)'(burst_beat_o) + (AxiAddrWidth + 1)'(burst_len_o) <= ((AxiAddrWidth + 1)'(cmd_q.addr[AxiAddrWidth-1:0]) + (AxiAddrWidth + 1)'(cmd_q.len) + (AxiAddrWidth + 1)'(2 ** AxiBeatBytesLog2 - 1)) >> AxiBeatBytesLog2,
      clk_i, rst_ni)
  // Registered border flags against the decodes they stand for
  `MK_ASSERT(ReadyIsIdle, load_ready_o == (state_q == LoadIdle), clk_i, rst_ni)
  `MK_ASSERT(HaltWithStop, stop |-> halt_o, clk_i, rst_ni)
  `MK_ASSERT(HaltUntilClear, halt_o && !stop |-> plan_clear_o, clk_i, rst_ni)
  `MK_ASSERT(RoundActiveIsIssue, round_active_o == (state_q == LoadIssue), clk_i, rst_ni)
  `MK_ASSERT(BurstValidDecode, burst_valid_o == ((state_q == LoadIssue) && out_valid_q && !stop),
             clk_i, rst_ni)
  `MK_ASSERT(PlanStartAtDone, plan_start_o == ((state_q == LoadPlan) && plan_done), clk_i, rst_ni)
  `MK_ASSERT(DoneAfterDrain, load_done_o |-> load_ready_o && $past(state_q == LoadDrain), clk_i,
             rst_ni)
  `MK_ASSERT(ClearAfterAccept, plan_clear_o |-> state_q == LoadPlan && prepare_q, clk_i, rst_ni)
  // The sequencer never offers a command in the cycle of an abort, and an abort that finds
  // the load idle belongs to a load that has already ended
  `MK_ASSERT(NoValidWithAbort, !(load_valid_i && load_abort_i), clk_i, rst_ni)
  `MK_ASSERT_KNOWN(LoadValidKnown, load_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(AbortKnown, load_abort_i, clk_i, rst_ni)

`ifdef MK_ASSERT_ON
  // Registered border outputs
  // Each copy must equal the decode it replaced. The split holds from the first command on, and
  // the slot address whenever a burst is offered.
  logic taken_q;
  logic [SplitLogWidth-1:0] spread_decode;
  logic [RoundCountWidth-1:0] rounds_decode;
  logic chunk_open_decode;
  logic [SlotAddrWidth-1:0] burst_addr_decode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (accept) begin
      taken_q <= 1'b1;
    end
  end

  assign spread_decode = (wide && cmd_q.is_int) ? layout_q.chunk.split_log : '0;
  assign rounds_decode = narrow ? RoundCountWidth'((max_fetch_q + BeatCountWidth'(31)) >> 5)
                                : RoundCountWidth'((max_fetch_q + BeatCountWidth'(15)) >> 4);
  assign chunk_open_decode = chunk_q && !stop && ((state_q == LoadPlan) ||
      ((state_q == LoadRound || state_q == LoadIssue) && granted_q != rounds_decode));
  assign burst_addr_decode = narrow ?
      {out_lane_q[LaneIdxWidth-2:0], out_issued_q[IssuedWidth-1:0]} :
      {out_lane_q, out_issued_q[PointIssuedWidth-1:0]};

  `MK_ASSERT(SpreadIsDecode, taken_q |-> plan_spread_o == spread_decode, clk_i, rst_ni)
  `MK_ASSERT(RoundsIsDecode, plan_rounds_o == rounds_decode, clk_i, rst_ni)
  `MK_ASSERT(ChunkOpenIsDecode, chunk_open_o == chunk_open_decode, clk_i, rst_ni)
  `MK_ASSERT(BurstAddrIsDecode, burst_valid_o |-> burst_addr_o == burst_addr_decode, clk_i, rst_ni)
`endif

endmodule
