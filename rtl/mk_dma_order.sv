// Chunk order of the two load controls' round slots

`include "mk_assert.svh"

// Chunk and linear loads take round slots in chunk order. One taken while the
// other channel's is still open waits behind it, and of two taken together
// channel 1 waits, because the sequencer starts a pass on channel 0. Ordinary
// loads are never held.
module mk_dma_order
  import mk_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Load commands as each load control takes them
    input  logic [MaxDatapaths-1:0]                    load_valid_i,
    input  logic [MaxDatapaths-1:0]                    load_ready_i,
    input  logic [MaxDatapaths-1:0][SplitLogWidth-1:0] load_split_log_i,
    input  logic [MaxDatapaths-1:0]                    load_linear_i,
    // Chunk loads still open, and the hold of each channel's round requests
    input  logic [MaxDatapaths-1:0]                    chunk_open_i,
    output logic [MaxDatapaths-1:0]                    chunk_behind_o
);

  logic [MaxDatapaths-1:0] chunk_take;
  logic [MaxDatapaths-1:0] chunk_behind_q;

  for (genvar s = 0; s < 2; s++) begin : g_take
    assign chunk_take[s] = load_valid_i[s] && load_ready_i[s] &&
        ((load_split_log_i[s] != '0) || load_linear_i[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_behind_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (chunk_take[s]) begin
          chunk_behind_q[s] <= chunk_open_i[1-s] || (s == 1 && chunk_take[0]);
        end else if (!chunk_open_i[1-s]) begin
          chunk_behind_q[s] <= 1'b0;
        end
      end
    end
  end

  assign chunk_behind_o = chunk_behind_q;

  `MK_ASSERT_INIT(TwoChannels, MaxDatapaths == 2)
  `MK_ASSERT(ChunkBehindOne, !(chunk_behind_q[0] && chunk_behind_q[1]), clk_i, rst_ni)

endmodule
