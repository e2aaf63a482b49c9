// Store reads of the scratchpad that the sequencer names

`include "mk_assert.svh"

// The sequencer keeps several registered copies of the store source. Copy 0
// selects the store read issue and valid for the sequencer, and each further
// copy one group of lanes of the store word for the point packer and carry
// resolution, so no copy selects more than a quarter of a word.
module mk_store_select
  import mk_pkg::*;
#(
    parameter int unsigned DataGroups = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [DataGroups:0] st_spm_i,
    // Store reads of each scratchpad and its address generator
    input  logic  [         1:0] st_valid_i,
    input  logic  [         1:0] spm_st_valid_i,
    input  word_t [         1:0] spm_st_data_i,
    // The named scratchpad's reads
    output logic                 st_issue_o,
    output logic                 st_valid_o,
    output word_t                st_data_o
);

  localparam int unsigned GroupLanes = Lanes / DataGroups;

  assign st_issue_o = st_valid_i[st_spm_i[0]];
  assign st_valid_o = spm_st_valid_i[st_spm_i[0]];

  for (genvar g = 0; g < DataGroups; g++) begin : g_data
    assign st_data_o[g*GroupLanes+:GroupLanes] =
        spm_st_data_i[st_spm_i[g+1]][g*GroupLanes+:GroupLanes];
  end

  `MK_ASSERT_INIT(GroupsDivideLanes, Lanes % DataGroups == 0)

  // Store reads in flight per scratchpad
  // The source must name a scratchpad from its first store read until its
  // last read word has come back.
`ifdef MK_ASSERT_ON
  localparam int unsigned StoreReadsWidth = $clog2(SpmReadLatency + 2) + 1;

  for (genvar s = 0; s < 2; s++) begin : g_store_reads
    logic [StoreReadsWidth-1:0] reads_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reads_q <= '0;
      end else begin
        reads_q <= reads_q + StoreReadsWidth'(st_valid_i[s]) - StoreReadsWidth'(spm_st_valid_i[s]);
      end
    end

    `MK_ASSERT(StoreReadOfSource, st_valid_i[s] |-> st_spm_i == {(DataGroups + 1) {1'(s)}}, clk_i,
               rst_ni)
    `MK_ASSERT(StoreSourceHeld, reads_q != '0 |-> st_spm_i == {(DataGroups + 1) {1'(s)}}, clk_i,
               rst_ni)
    `MK_ASSERT(StoreDataCounted, spm_st_valid_i[s] |-> reads_q != '0, clk_i, rst_ni)
  end
`endif

endmodule
