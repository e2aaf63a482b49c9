// Shared constants, types and helper functions of the engine

package mk_pkg;

  // Field and word geometry
  localparam int unsigned PointWidth = 64;
  localparam logic [PointWidth-1:0] Modulus = 64'hFFFF_FFFF_0000_0001;
  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneIdxWidth = 4;
  localparam int unsigned EccWidth = 8;
  localparam int unsigned CodeWidth = PointWidth + EccWidth;
  localparam int unsigned WordWidth = Lanes * PointWidth;
  localparam int unsigned EccWordCountWidth = $clog2(Lanes + 1);

  // Shift-only butterfly operands, in which 2^ExtendedWidth = 1 mod p
  localparam int unsigned ExtendedWidth = 3 * PointWidth;
  localparam int unsigned HalfExtendedWidth = ExtendedWidth / 2;

  // Transform sizes
  localparam int unsigned MinLogN = 8;
  localparam int unsigned MaxLogNLimit = 16;
  // Large jobs split into N2 = 2^SplitLog segments of 2^MaxLogN points
  localparam int unsigned MaxSplitLog = 2;
  localparam int unsigned SplitLogWidth = 2;
  localparam int unsigned SegmentWidth = MaxSplitLog;
  localparam int unsigned MaxJobLogNLimit = MaxLogNLimit + MaxSplitLog;
  localparam int unsigned LogNWidth = 5;
  localparam int unsigned LocWidth = MaxLogNLimit - LaneIdxWidth;
  localparam int unsigned SpmAddrWidth = LocWidth - 1;
  localparam int unsigned StageIdxWidth = 3;
  // Twiddle exponents count in powers of psi' = 7^((p-1) / 2^PsiExpWidth), the
  // psi of the largest large job, and every factor is a power of it
  localparam int unsigned PsiExpWidth = MaxJobLogNLimit + 1;
  localparam int unsigned TwBaseExpWidth = 13;
  // The address generator's exponent rules count in psi = psi'^4, the psi of
  // 2^MaxLogNLimit points, and the request former scales them
  localparam int unsigned TwRuleExpWidth = MaxLogNLimit + 1;
  localparam int unsigned TwRuleExpScale = PsiExpWidth - TwRuleExpWidth;
  localparam int unsigned TwShiftStages = 5;
  localparam int unsigned ShiftWidth = 8;
  // k of a twiddle request, one radix-16 digit of the loc
  localparam int unsigned TwDigitWidth = 4;

  // Pipeline depths that neighbouring units rely on. A stage read takes one
  // cycle more than a store read, so that it meets the switcher's registered
  // write at the banks.
  localparam int unsigned SpmReadLatency = 3;
  localparam int unsigned SpmStageReadLatency = 4;
  localparam int unsigned BuStages = 8;
  localparam int unsigned MulModStages = 7;

  // Integer digits
  localparam int unsigned DigitWidthBits = 5;
  localparam int unsigned MinDigitBits = 8;
  localparam int unsigned MaxDigitBits = 28;

  // AXI
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiBeatBytesLog2 = 6;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned AxilAddrWidth = 12;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstBeatWidth = $clog2(MaxBurstBeats);
  localparam int unsigned BurstLenWidth = BurstBeatWidth + 1;
  localparam int unsigned BeatBytesWidth = AxiBeatBytesLog2 + 1;
  // No burst crosses a 4 KiB page
  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned PageBeatWidth = PageBytesLog2 - AxiBeatBytesLog2;
  // Operand rounds in flight per load, each with its own gather tag
  localparam int unsigned RoundTagWidth = 2;
  // Lane reads in flight from an unpacker to the gather buffer, one for each cycle of the loop
  // through its request register, the slot RAM and the read path's data register
  localparam int unsigned GatherCredits = 3;
  localparam int unsigned AxiSizeWidth = 3;
  localparam int unsigned AxiBurstWidth = 2;
  localparam int unsigned AxiRespWidth = 2;
  localparam int unsigned AxiProtWidth = 3;
  localparam int unsigned AxilStrbWidth = AxilDataWidth / 8;
  localparam int unsigned AxilWordBytesLog2 = 2;
  localparam logic [AxiRespWidth-1:0] AxiRespOkay = 2'b00;
  localparam logic [AxiRespWidth-1:0] AxiRespSlvErr = 2'b10;
  localparam logic [AxiRespWidth-1:0] AxiRespDecErr = 2'b11;
  localparam logic [AxiBurstWidth-1:0] AxiBurstIncr = 2'b01;
  // The error bit of RRESP and BRESP, set for SLVERR and DECERR
  localparam int unsigned AxiRespErrorBit = 1;

  // AXI IDs, one per client
  localparam int unsigned RdIdRing = 0;
  localparam int unsigned RdIdOperand = 1;
  localparam int unsigned WrIdResult = 0;
  localparam int unsigned WrIdCompletion = 1;

  // Queues and the job table
  localparam int unsigned NumQueues = 4;
  localparam int unsigned QueueIdxWidth = 2;
  localparam int unsigned RingIdxWidth = 16;
  localparam int unsigned RingLogSizeWidth = 4;
  localparam int unsigned MaxRingLogSize = 15;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned JobSlots = 4;
  localparam int unsigned JobIdxWidth = 2;
  // Words the DMA hands an address generator per cycle of an operand load
  localparam int unsigned LoadSlots = 2;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBytesLog2 = $clog2(DescBytes);
  localparam int unsigned HostAddrWidth = 64;
  localparam int unsigned OperandLenWidth = 32;
  localparam int unsigned ResultLenWidth = OperandLenWidth + 1;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned CplBytesLog2 = $clog2(CplBytes);
  // Completion record slots in one AXI beat
  localparam int unsigned CplSlotWidth = AxiBeatBytesLog2 - CplBytesLog2;
  localparam int unsigned EccCountWidth = 32;
  localparam int unsigned StatusWidth = 8;
  localparam int unsigned JobTagWidth = 32;
  // Ports sized for the two-datapath build
  localparam int unsigned MaxDatapaths = 2;

  // Identification
  localparam logic [31:0] BlockId = 32'h4D4B_4E54;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // Register map, byte offsets
  localparam logic [AxilAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxilAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrWidth-1:0] RegCapability = 12'h008;
  localparam logic [AxilAddrWidth-1:0] RegEccCount = 12'h00C;
  localparam logic [AxilAddrWidth-1:0] QueueBase = 12'h100;
  localparam int unsigned QueueStrideLog2 = 6;
  localparam int unsigned QueuePageLsb = QueueStrideLog2 + QueueIdxWidth;
  localparam logic [QueueStrideLog2-1:0] QregSqBaseLo = 6'h00;
  localparam logic [QueueStrideLog2-1:0] QregSqBaseHi = 6'h04;
  localparam logic [QueueStrideLog2-1:0] QregSqSize = 6'h08;
  localparam logic [QueueStrideLog2-1:0] QregSqTail = 6'h0C;
  localparam logic [QueueStrideLog2-1:0] QregSqHead = 6'h10;
  localparam logic [QueueStrideLog2-1:0] QregCqBaseLo = 6'h14;
  localparam logic [QueueStrideLog2-1:0] QregCqBaseHi = 6'h18;
  localparam logic [QueueStrideLog2-1:0] QregCqSize = 6'h1C;
  localparam logic [QueueStrideLog2-1:0] QregCqHead = 6'h20;
  localparam logic [QueueStrideLog2-1:0] QregCqTail = 6'h24;
  localparam logic [QueueStrideLog2-1:0] QregControl = 6'h28;
  localparam logic [QueueStrideLog2-1:0] QregStatus = 6'h2C;
  localparam logic [QueueStrideLog2-1:0] QregIrqStatus = 6'h30;
  localparam logic [QueueStrideLog2-1:0] QregIrqEnable = 6'h34;
  localparam logic [QueueStrideLog2-1:0] QregCplError = 6'h38;
  localparam logic [QueueStrideLog2-1:0] QregAbort = 6'h3C;

  // Queue register fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlWeightLsb = 8;
  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusInflightLsb = 8;
  localparam int unsigned AbortBit = 0;
  localparam int unsigned BaseHighLsb = AxilDataWidth;

  // CAPABILITY fields
  localparam int unsigned CapDatapathsLsb = 0;
  localparam int unsigned CapDatapathsWidth = 2;
  localparam int unsigned CapCarryBit = 4;
  localparam int unsigned CapMaxLogNLsb = 8;
  localparam int unsigned CapMaxLogNWidth = 5;
  localparam int unsigned CapQueuesLsb = 16;
  localparam int unsigned CapQueuesWidth = 3;

  // Hsiao (72,64) SECDED table: check bit r covers the data bits set in row r.
  // Columns 0 to 55 are the 56 weight-3 patterns in lexicographic order and
  // columns 56 to 63 are the eight rotations of 8'h1F, so every row has 26
  // ones.
  localparam logic [EccWidth-1:0][PointWidth-1:0] HsiaoRows = '{
      64'hF8ED_348D_221A_4420,
      64'h7CDA_AA4A_9115_2210,
      64'h3EB6_5926_488C_9108,
      64'h1F71_C711_C443_8884,
      64'h8F0F_C0F0_3C20_7842,
      64'hC700_3FF0_03E0_07C1,
      64'hE300_000F_FFE0_003F,
      64'hF100_0000_001F_FFFF
  };

  // Interrupt status bits
  localparam int unsigned IrqBitCompletion = 0;
  localparam int unsigned IrqBitStopped = 1;
  localparam int unsigned IrqBitError = 2;
  localparam int unsigned IrqBits = 3;

  typedef logic [PointWidth-1:0] point_t;
  typedef logic [Lanes-1:0][PointWidth-1:0] word_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [Lanes-1:0][CodeWidth-1:0] code_word_t;
  typedef logic [LocWidth-1:0] loc_t;
  typedef logic [SpmAddrWidth-1:0] spm_addr_t;
  typedef logic [LogNWidth-1:0] log_n_t;
  typedef logic [DigitWidthBits-1:0] digit_bits_t;
  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [RingIdxWidth-1:0] ring_idx_t;
  typedef logic [HostAddrWidth-1:0] host_addr_t;

  typedef enum logic [7:0] {
    OpIntMul = 8'd1,
    OpPolyCyclic = 8'd2,
    OpPolyNegacyclic = 8'd3,
    OpNttForward = 8'd4,
    OpNttInverse = 8'd5
  } opcode_e;

  typedef enum logic [StatusWidth-1:0] {
    StOk = 8'd0,
    StBadOpcode = 8'd1,
    StBadSize = 8'd2,
    StBadDigit = 8'd3,
    StBadLength = 8'd4,
    StBadAlign = 8'd5,
    StBadReserved = 8'd6,
    StUnsupported = 8'd7,
    StDescError = 8'd8,
    StNoncanonical = 8'd9,
    StReadError = 8'd10,
    StEccError = 8'd11,
    StWriteError = 8'd12,
    StAborted = 8'd13
  } status_e;

  typedef enum logic [1:0] {
    QueueIdle = 2'd0,
    QueueRunning = 2'd1,
    QueueStopped = 2'd2,
    QueueError = 2'd3
  } queue_state_e;

  // Descriptor flags
  localparam int unsigned DescFlagIrq = 0;

  // 64-byte descriptor, byte 0 in bits [7:0]
  typedef struct packed {
    logic [127:0] reserved;
    logic [HostAddrWidth-1:0] scratch_addr;
    logic [OperandLenWidth-1:0] b_len;
    logic [OperandLenWidth-1:0] a_len;
    logic [HostAddrWidth-1:0] r_addr;
    logic [HostAddrWidth-1:0] b_addr;
    logic [HostAddrWidth-1:0] a_addr;
    logic [JobTagWidth-1:0] tag;
    logic [7:0] digit_bits;
    logic [7:0] log_n;
    logic [7:0] flags;
    logic [7:0] opcode;
  } desc_t;

  // 16-byte completion record, byte 0 in bits [7:0]
  typedef struct packed {
    logic [31:0]              reserved;
    logic [EccCountWidth-1:0] ecc_count;
    logic [6:0]               flags_rsvd;
    logic                     phase;
    logic [StatusWidth-1:0]   status;
    logic [RingIdxWidth-1:0]  sq_index;
    logic [JobTagWidth-1:0]   tag;
  } cpl_t;

  // Accepted job handed from the queues to the sequencer
  typedef struct packed {
    queue_idx_t queue;
    ring_idx_t  sq_index;
    logic       desc_error;
    logic       fetch_aborted;
    desc_t      desc;
  } job_t;

  // Finished job handed back to the queues
  typedef struct packed {
    queue_idx_t               queue;
    ring_idx_t                sq_index;
    logic [JobTagWidth-1:0]   tag;
    logic                     irq;
    status_e                  status;
    logic [EccCountWidth-1:0] ecc_count;
  } job_done_t;

  // Steps of a large job, run by the sequencer as internal jobs
  typedef enum logic [2:0] {
    StepJob = 3'd0,
    StepCrossForward = 3'd1,
    StepCrossInverse = 3'd2,
    StepInterleave = 3'd3,
    StepDeinterleave = 3'd4,
    StepCarry = 3'd5
  } step_kind_e;

  // An internal step writes no completion record. A sub-job (StepJob) runs at
  // 2^MaxLogN points on segment k2 = segment and takes the large job's final
  // factor in its last inverse stage.
  typedef struct packed {
    logic                     internal;
    step_kind_e               kind;
    log_n_t                   big_log_n;
    logic [SegmentWidth-1:0]  segment;
    logic                     negacyclic;
    logic                     operand_b;
    logic                     last;
  } step_t;

  // Job or step handed from the step expander to the sequencer
  typedef struct packed {
    step_t step;
    job_t  job;
  } step_job_t;

  // Transform kinds
  typedef enum logic [1:0] {
    XformMulForward = 2'd0,
    XformMulInverse = 2'd1,
    XformNttForward = 2'd2,
    XformNttInverse = 2'd3
  } xform_e;

  // Radix as log2(r) - 1
  typedef enum logic [1:0] {
    Radix2  = 2'd0,
    Radix4  = 2'd1,
    Radix8  = 2'd2,
    Radix16 = 2'd3
  } radix_e;

  // Address generator operations
  typedef enum logic [1:0] {
    AguIdle  = 2'd0,
    AguLoad  = 2'd1,
    AguStage = 2'd2,
    AguStore = 2'd3
  } agu_op_e;

  // One pass of one scratchpad, issued by the sequencer
  // Chunk passes of a large job
  // A chunk holds 16,384 points, or N1 = 2^log_n where that is smaller.
  // Loads of the cross, interleave and de-interleave passes go through
  // datapath 0 and the switcher, carry loads go straight to the scratchpad,
  // and a store reads the chunk in the run order of its pass.
  typedef enum logic [2:0] {
    ChunkOff = 3'd0,
    ChunkCross = 3'd1,
    ChunkCrossNegacyclic = 3'd2,
    ChunkCrossInverse = 3'd3,
    ChunkInterleave = 3'd4,
    ChunkDeinterleave = 3'd5,
    ChunkCarry = 3'd6
  } chunk_pass_e;

  typedef struct packed {
    chunk_pass_e              pass;
    logic [SplitLogWidth-1:0] split_log;
  } chunk_cmd_t;

  // Factors of a large job's passes
  // A chunk load forms its cross twiddles from the chunk index, and the last
  // inverse pass of a sub-job (sub_job set) takes the large job's final factor
  // of segment k2 in place of N1^-1. A chunk pass takes its split from
  // chunk.split_log, and negacyclic selects the shift of the inverse cross.
  localparam int unsigned ChunkIdxWidth = 4;

  typedef struct packed {
    logic                     sub_job;
    logic [SplitLogWidth-1:0] split_log;
    logic [SegmentWidth-1:0]  segment;
    logic                     negacyclic;
    logic [ChunkIdxWidth-1:0] chunk;
  } pass_large_t;

  typedef struct packed {
    agu_op_e                  op;
    xform_e                   xform;
    log_n_t                   log_n;
    logic [StageIdxWidth-1:0] stage;
    logic                     negacyclic;
    logic                     twist;
    logic                     solo;
    logic                     operand_b;
    chunk_cmd_t               chunk;
    pass_large_t              large_job;
  } pass_cmd_t;

  // Scratchpad that datapath 0 works on in the single-datapath build
  typedef enum logic [1:0] {
    RouteSpm0  = 2'd0,
    RouteSpm1  = 2'd1,
    RouteFused = 2'd2
  } dp_route_e;

  // Copies of the route register, one per group of its receivers. The route
  // takes all but the last, which gates datapath 1 in the engine: one copy per
  // lane group for the multiplier factors, the butterfly words and the write
  // word of scratchpad 1, then one each for the switcher, the twiddle requests
  // and the write counts.
  localparam int unsigned DpRouteCopies = 16;
  localparam int unsigned RouteCopies = DpRouteCopies - 1;
  localparam int unsigned RouteLaneGroups = 4;

  // Butterfly modes
  typedef enum logic [1:0] {
    BuBypass  = 2'd0,
    BuForward = 2'd1,
    BuInverse = 2'd2
  } bu_op_e;

  typedef struct packed {
    bu_op_e op;
    radix_e radix;
  } bu_mode_t;

  // Second operand of the lane multipliers
  typedef enum logic [1:0] {
    MmFactor = 2'd0,
    MmOne = 2'd1,
    MmPartner = 2'd2,
    MmDelayed = 2'd3
  } mm_sel_e;

  // Switcher modes
  typedef enum logic [1:0] {
    SwrBypass = 2'd0,
    SwrTranspose = 2'd1,
    SwrExchangeForward = 2'd2,
    SwrExchangeInverse = 2'd3
  } swr_op_e;

  // pack_odd keeps only the odd output words of a transpose and writes word q
  // of the group at loc (base >> 1) | (q >> 1), for the negacyclic forward cross
  typedef struct packed {
    swr_op_e    op;
    radix_e     radix;
    logic [3:0] field;
    logic       pack_odd;
  } swr_mode_t;

  // Tag that travels with a word from read to write
  typedef struct packed {
    loc_t loc;
    logic last;
  } word_tag_t;

  // Twiddle generator requests, one per word
  typedef enum logic [2:0] {
    TwPower = 3'd0,
    TwRho   = 3'd1,
    TwShift = 3'd2,
    TwCross = 3'd3,
    TwFinal = 3'd4
  } tw_op_e;

  // Factors of large jobs
  // The last two ops serve the passes of a large job with N2 = 2^split
  // segments, and only the stage channel takes them. Lane l gets psi'^x,
  // with x taken mod 2^PsiExpWidth:
  //   TwCross  x = m (exp + g 2^step) with m = l mod N2 and g = l div N2, or
  //            when negacyclic m = l mod 2 N2 if that is odd (else 0) and
  //            g = l div 2 N2. A step of PsiExpWidth or more leaves x = m exp.
  //   TwFinal  final factor of sub-job k2 = segment, psi'^x 2^shift with
  //            x = exp - l m 2^(PsiExpWidth - 5 - split), m = 2 k2 + negacyclic
  typedef struct packed {
    logic [SplitLogWidth-1:0] split;
    logic [SegmentWidth-1:0]  segment;
    logic                     negacyclic;
  } tw_large_t;

  typedef struct packed {
    tw_op_e                  op;
    logic [PsiExpWidth-1:0]  exp;
    logic [TwDigitWidth-1:0] k;
    radix_e                  radix;
    logic [ShiftWidth-1:0]   shift;
    logic [ShiftWidth-1:0]   step;
    tw_large_t               large_job;
  } tw_req_t;

  // Scratchpad ports
  typedef struct packed {
    logic      bank;
    spm_addr_t addr;
  } spm_loc_t;

  // Operand load of one scratchpad
  typedef struct packed {
    logic [HostAddrWidth-1:0]   addr;
    logic [OperandLenWidth-1:0] len;
    logic                       is_int;
    digit_bits_t                digit_bits;
    log_n_t                     log_n;
    logic                       twist;
  } load_cmd_t;

  // Result store
  typedef struct packed {
    logic [HostAddrWidth-1:0]  addr;
    logic [ResultLenWidth-1:0] len;
    logic                      is_int;
    log_n_t                    log_n;
  } store_cmd_t;

  // Chunk plans of the passes of a large job. A zero plan is the ordinary load or store.
  // Offsets and strides are in bytes and stay below the 8 * 2^MaxJobLogNLimit bytes of one
  // scratch region.
  localparam int unsigned PassOffsetWidth = MaxJobLogNLimit + 3;

  // Lane and run orders of a chunk plan. With g the lane's group:
  //   PlanCross       loads l = N2 g + n2, integer lanes of n2 >= N2/2 zero; stores 16 runs
  //                   of 2^(log_n-4) points, run l placed as lane l
  //   PlanNegacyclic  loads l = 2 N2 g + i, segment i for i < N2, the other lanes zero
  //   PlanInterleave  loads l = (16/N2) k2 + g, segment k2
  //   PlanSegments    stores N2 runs of 2^(log_n-split_log) points, run k2 at
  //                   addr + k2 * segment_stride + offset
  typedef enum logic [1:0] {
    PlanCross      = 2'd0,
    PlanNegacyclic = 2'd1,
    PlanInterleave = 2'd2,
    PlanSegments   = 2'd3
  } chunk_order_e;

  // With split_log = 0 the ordinary lanes. Otherwise N2 = 2^split_log, and lane or run l of the
  // cross order starts at addr + (l mod N2) * segment_stride + (l div N2) * quarter_stride +
  // offset. The group stride (R or R' points) is quarter_stride in every order.
  typedef struct packed {
    chunk_order_e               order;
    logic [SplitLogWidth-1:0]   split_log;
    logic [PassOffsetWidth-1:0] segment_stride;
    logic [PassOffsetWidth-1:0] quarter_stride;
    logic [PassOffsetWidth-1:0] offset;
  } chunk_plan_t;

  // Operand load beside load_cmd_t. A chunk load gives all sixteen lanes 2^(log_n-4) points or
  // digits, integers included. A linear load reads the operand as consecutive beats, two to a
  // word, and ignores the chunk plan. A load with datapath set goes through datapath 0 and hands
  // one word per cycle on slot 0 instead of two.
  typedef struct packed {
    logic        datapath;
    logic        linear;
    chunk_plan_t chunk;
  } load_plan_t;

  // Largest legal digit width for 2^log_n points: N/2 * (2^b - 1)^2 < p
  function automatic digit_bits_t max_digit_bits(input log_n_t log_n);
    unique case (log_n)
      5'd8, 5'd9: max_digit_bits = 5'd28;
      5'd10, 5'd11: max_digit_bits = 5'd27;
      5'd12, 5'd13: max_digit_bits = 5'd26;
      5'd14, 5'd15: max_digit_bits = 5'd25;
      5'd16, 5'd17: max_digit_bits = 5'd24;
      5'd18: max_digit_bits = 5'd23;
      default: max_digit_bits = 5'd0;
    endcase
  endfunction

  // Number of passes of a 2^log_n transform
  function automatic logic [StageIdxWidth-1:0] num_stages(input log_n_t log_n);
    num_stages = StageIdxWidth'((log_n + 5'd3) >> 2);
  endfunction

  // Radix of the radix-r' pass (Radix16 when log_n is a multiple of four)
  function automatic radix_e last_radix(input log_n_t log_n);
    unique case (log_n[1:0])
      2'd1: last_radix = Radix2;
      2'd2: last_radix = Radix4;
      2'd3: last_radix = Radix8;
      default: last_radix = Radix16;
    endcase
  endfunction

  function automatic logic canonical(input point_t value);
    canonical = value < Modulus;
  endfunction

endpackage
