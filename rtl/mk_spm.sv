// Scratchpad of one datapath: two single-port banks of ECC-protected words

`include "mk_assert.svh"

// Every point is stored as a Hsiao (72,64) code word. Every input is
// registered first, so a bank is accessed one cycle after its port. Stage
// reads wait one cycle more, because the switcher picks each write against
// the stage read of its cycle and sends it from a register a cycle later, so
// both reach the banks together. Store reads take three cycles (the port
// register, the RAM, and decode with correction into the output register)
// and stage reads four. The two share one pipeline after the stage read's
// extra register, since they are never valid together there.
module mk_spm
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Stage read
    input  logic                              rd_valid_i,
    input  spm_loc_t                          rd_loc_i,
    output logic                              rd_valid_o,
    output word_t                             rd_data_o,
    // Stage write
    input  logic                              wr_valid_i,
    input  spm_loc_t                          wr_loc_i,
    input  word_t                             wr_data_i,
    // Load writes, one per bank
    input  logic      [                  1:0] ld_valid_i,
    input  spm_addr_t [                  1:0] ld_addr_i,
    input  word_t     [                  1:0] ld_data_i,
    // Store read
    input  logic                              st_valid_i,
    input  spm_loc_t                          st_loc_i,
    output logic                              st_valid_o,
    output word_t                             st_data_o,
    // Errors of the word delivered this cycle
    output logic      [EccWordCountWidth-1:0] ecc_corrected_o,
    output logic                              ecc_fatal_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankAddrWidth = MaxLogN - LaneIdxWidth - 1;
  localparam int unsigned BankDepth = 2 ** BankAddrWidth;
  localparam int unsigned CodeWordWidth = Lanes * CodeWidth;
  localparam int unsigned CountWidth = EccWordCountWidth;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  // Port registers
  // Every input is registered before it reaches a bank, because the RAM
  // macros need 50 ps of hold behind their own clock pin and the ports' early
  // input delay is shorter than the clock tree. The hold margin then sits on
  // short paths inside the block.
  logic                  rd_valid_q;
  spm_loc_t              rd_loc_q;
  logic                  rd_align_valid_q;
  spm_loc_t              rd_align_loc_q;
  logic                  st_valid_q;
  spm_loc_t              st_loc_q;
  logic                  wr_valid_q;
  spm_loc_t              wr_loc_q;
  word_t                 wr_data_q;
  logic      [Banks-1:0] ld_valid_q;
  spm_addr_t [Banks-1:0] ld_addr_q;
  word_t     [Banks-1:0] ld_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q       <= 1'b0;
      rd_align_valid_q <= 1'b0;
      st_valid_q       <= 1'b0;
      wr_valid_q       <= 1'b0;
      ld_valid_q       <= '0;
    end else begin
      rd_valid_q       <= rd_valid_i;
      rd_align_valid_q <= rd_valid_q;
      st_valid_q       <= st_valid_i;
      wr_valid_q       <= wr_valid_i;
      ld_valid_q       <= ld_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_loc_q <= rd_loc_i;
    end
    if (rd_valid_q) begin
      rd_align_loc_q <= rd_loc_q;
    end
    if (st_valid_i) begin
      st_loc_q <= st_loc_i;
    end
    if (wr_valid_i) begin
      wr_loc_q  <= wr_loc_i;
      wr_data_q <= wr_data_i;
    end
    for (int b = 0; b < Banks; b++) begin
      if (ld_valid_i[b]) begin
        ld_addr_q[b] <= ld_addr_i[b];
        ld_data_q[b] <= ld_data_i[b];
      end
    end
  end

  // Bank selects
  logic [Banks-1:0] rd_hit;
  logic [Banks-1:0] st_hit;
  logic [Banks-1:0] wr_hit;

  for (genvar b = 0; b < Banks; b++) begin : g_hit
    assign rd_hit[b] = rd_align_valid_q && (rd_align_loc_q.bank == 1'(b));
    assign st_hit[b] = st_valid_q && (st_loc_q.bank == 1'(b));
    assign wr_hit[b] = wr_valid_q && (wr_loc_q.bank == 1'(b));
  end

  // Banks
  code_word_t [Banks-1:0] ram_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic       req;
    logic       we;
    bank_addr_t addr;
    word_t      wdata;
    code_word_t wcode;

    assign req = rd_hit[b] || st_hit[b] || wr_hit[b] || ld_valid_q[b];
    assign we = wr_hit[b] || ld_valid_q[b];

    // At most one source is selected, so an AND-OR mux is enough
    assign addr = ({BankAddrWidth{rd_hit[b]}} & bank_addr_t'(rd_align_loc_q.addr))
                | ({BankAddrWidth{st_hit[b]}} & bank_addr_t'(st_loc_q.addr))
                | ({BankAddrWidth{wr_hit[b]}} & bank_addr_t'(wr_loc_q.addr))
                | ({BankAddrWidth{ld_valid_q[b]}} & bank_addr_t'(ld_addr_q[b]));

    assign wdata = wr_hit[b] ? wr_data_q : ld_data_q[b];

    for (genvar l = 0; l < Lanes; l++) begin : g_enc
      mk_secded_enc u_enc (
          .data_i(wdata[l]),
          .code_o(wcode[l])
      );
    end

    // The layout flow tiles this into the largest macro it has (256 words
    // by 256 bits), so one bank becomes several macros side by side.
    mk_ram_sp #(
        .Depth(BankDepth),
        .Width(CodeWordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wcode),
        .rdata_o(ram_rdata[b])
    );
  end

  // Read pipeline control
  logic ram_valid_q;
  logic ram_store_q;
  logic ram_bank_q;
  logic rd_out_valid_q;
  logic st_out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q    <= 1'b0;
      ram_store_q    <= 1'b0;
      ram_bank_q     <= 1'b0;
      rd_out_valid_q <= 1'b0;
      st_out_valid_q <= 1'b0;
    end else begin
      ram_valid_q    <= rd_align_valid_q || st_valid_q;
      ram_store_q    <= st_valid_q;
      ram_bank_q     <= st_valid_q ? st_loc_q.bank : rd_align_loc_q.bank;
      rd_out_valid_q <= ram_valid_q && !ram_store_q;
      st_out_valid_q <= ram_valid_q && ram_store_q;
    end
  end

  // Decode and correct
  // The macro's access time is under a tenth of the period, so decode
  // follows the RAM output in the same cycle.
  code_word_t             ram_code;
  word_t                  fixed;
  logic       [Lanes-1:0] lane_corrected;
  logic       [Lanes-1:0] lane_fatal;

  assign ram_code = ram_rdata[ram_bank_q];

  for (genvar l = 0; l < Lanes; l++) begin : g_dec
    mk_secded_dec u_dec (
        .code_i     (ram_code[l]),
        .data_o     (fixed[l]),
        .corrected_o(lane_corrected[l]),
        .fatal_o    (lane_fatal[l])
    );
  end

  logic [CountWidth-1:0] corrected_count;

  always_comb begin
    corrected_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      corrected_count += CountWidth'(lane_corrected[l]);
    end
  end

  // Output register
  word_t                  out_data_q;
  logic  [CountWidth-1:0] out_corrected_q;
  logic                   out_fatal_q;

  always_ff @(posedge clk_i) begin
    if (ram_valid_q) begin
      out_data_q <= fixed;
    end
  end

  // The error outputs are reset and zero between words, so a consumer can
  // accumulate them without qualifying by valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_corrected_q <= '0;
      out_fatal_q     <= 1'b0;
    end else begin
      out_corrected_q <= ram_valid_q ? corrected_count : '0;
      out_fatal_q     <= ram_valid_q && (|lane_fatal);
    end
  end

  assign rd_valid_o      = rd_out_valid_q;
  assign rd_data_o       = out_data_q;
  assign st_valid_o      = st_out_valid_q;
  assign st_data_o       = out_data_q;
  assign ecc_corrected_o = out_corrected_q;
  assign ecc_fatal_o     = out_fatal_q;

`ifndef SYNTHESIS
  // Testbench backdoor
  // The flip is immediate, while the banks take a write one cycle after its
  // port and a stage read two, so a testbench that models the word as the
  // ports see it flips one cycle later. Generate blocks take only constant
  // indices, so each bank is named here.
  function automatic void flip_bit(input int bank, input int addr, input int lane,
                                   input int bit_idx);
    int unsigned position;
    position = unsigned'(lane * CodeWidth + bit_idx);
    if (bank == 0) begin
      g_bank[0].u_ram.flip(unsigned'(addr), position);
    end else begin
      g_bank[1].u_ram.flip(unsigned'(addr), position);
    end
  endfunction
`endif

  // Helpers for the checks
  function automatic logic word_canonical(input word_t word);
    for (int l = 0; l < Lanes; l++) begin
      if (!canonical(word[l])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic addr_in_range(input spm_addr_t addr);
    return 32'(addr) < BankDepth;
  endfunction

  `MK_ASSERT_INIT(MaxLogNRange, MaxLogN >= 12 && MaxLogN <= MaxLogNLimit)

  // Bank ownership
  for (genvar b = 0; b < Banks; b++) begin : g_check
    `MK_ASSERT(OneAccessPerBank, $onehot0({rd_hit[b], st_hit[b], wr_hit[b], ld_valid_q[b]}), clk_i,
               rst_ni)
  end

  // A stage write is one cycle behind the stage read that it was picked against
  `MK_ASSERT(StageWriteOtherBank,
             rd_valid_i |=> !wr_valid_i || wr_loc_i.bank != $past(rd_loc_i.bank), clk_i, rst_ni)
  `MK_ASSERT(OneReadPort, !(rd_valid_i && st_valid_i), clk_i, rst_ni)
  `MK_ASSERT(OneReadInPipeline, !(rd_align_valid_q && st_valid_q), clk_i, rst_ni)

  // Addresses inside the configured bank
  `MK_ASSERT(RdAddrInRange, rd_valid_i |-> addr_in_range(rd_loc_i.addr), clk_i, rst_ni)
  `MK_ASSERT(StAddrInRange, st_valid_i |-> addr_in_range(st_loc_i.addr), clk_i, rst_ni)
  `MK_ASSERT(WrAddrInRange, wr_valid_i |-> addr_in_range(wr_loc_i.addr), clk_i, rst_ni)
  `MK_ASSERT(Ld0AddrInRange, ld_valid_i[0] |-> addr_in_range(ld_addr_i[0]), clk_i, rst_ni)
  `MK_ASSERT(Ld1AddrInRange, ld_valid_i[1] |-> addr_in_range(ld_addr_i[1]), clk_i, rst_ni)

  // Canonical points in and out
  `MK_ASSERT(WrCanonical, wr_valid_i |-> word_canonical(wr_data_i), clk_i, rst_ni)
  `MK_ASSERT(Ld0Canonical, ld_valid_i[0] |-> word_canonical(ld_data_i[0]), clk_i, rst_ni)
  `MK_ASSERT(Ld1Canonical, ld_valid_i[1] |-> word_canonical(ld_data_i[1]), clk_i, rst_ni)
  `MK_ASSERT(ReadCanonical, (rd_valid_o || st_valid_o) && !ecc_fatal_o |-> word_canonical(
                            out_data_q), clk_i, rst_ni)

  // Outputs
  `MK_ASSERT(OneValidOut, !(rd_valid_o && st_valid_o), clk_i, rst_ni)
  `MK_ASSERT(ErrorsOnlyWithData,
             !(rd_valid_o || st_valid_o) |-> ecc_corrected_o == '0 && !ecc_fatal_o, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(RdValidKnown, rd_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(WrValidKnown, wr_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(LdValidKnown, ld_valid_i, clk_i, rst_ni)
  `MK_ASSERT_KNOWN(StValidKnown, st_valid_i, clk_i, rst_ni)

endmodule
