// Proof harness of mk_swr: legal groups in, every word and location out exactly once

`include "mk_assert.svh"

module formal_swr
  import mk_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input swr_mode_t mode_i,
    input loc_t      probe_i,
    input logic      in_valid_i,
    input word_t     in_data_i,
    input word_tag_t in_tag_i,
    input logic      rd_valid_i,
    input logic      rd_bank_i,
    input logic      flush_i
);

  swr_mode_t mode;
  loc_t probe;
  logic wr_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the probe task reads the address
  spm_loc_t wr_loc;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Data is left out of the proof, so its logic is pruned
  word_t wr_data;
  // verilator lint_on UNUSEDSIGNAL
  logic empty;

  assign mode  = mode_i;
  assign probe = probe_i;

  mk_swr dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mode_i    (mode),
      .in_valid_i(in_valid_i),
      .in_data_i (in_data_i),
      .in_tag_i  (in_tag_i),
      .rd_valid_i(rd_valid_i),
      .rd_bank_i (rd_bank_i),
      .wr_valid_o(wr_valid),
      .wr_loc_o  (wr_loc),
      .wr_data_o (wr_data),
      .empty_o   (empty),
      .flush_i   (flush_i)
  );

  // Reset in the first cycle only, mode and probe fixed for the whole trace
  // verilator lint_off PROCASSINIT
  // The model checker's initial state comes from this value
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT
  swr_mode_t mode_q;
  loc_t probe_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    mode_q    <= mode;
    probe_q   <= probe;
  end

  always_comb begin
    assume (started_q == rst_ni);
    assume (!flush_i);
    if (started_q) begin
      assume (mode == mode_q);
      assume (probe == probe_q);
    end
  end

  // Legal mode
  logic [2:0] width;
  loc_t mask;

  always_comb begin
    unique case (mode.op)
      SwrBypass: width = 3'd0;
      SwrTranspose: width = 3'd4;
      default: width = 3'(mode.radix) + 3'd1;
    endcase
  end

  assign mask = loc_t'((16'd1 << width) - 16'd1) << mode.field;

  always_comb begin
    assume (mode.op inside {SwrBypass, SwrTranspose} || mode.radix != Radix16);
    assume (32'(mode.field) + 32'(width) <= LocWidth);
  end

  // Legal groups: consecutive words sharing the bits outside the field,
  // each field value once
  logic [3:0] group_count_q;
  logic [15:0] group_seen_q;
  loc_t group_loc_q;
  logic [3:0] row;
  logic group_end;

  assign row = 4'((in_tag_i.loc & mask) >> mode.field);
  assign group_end = (32'(group_count_q) + 1) == (32'd1 << width);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      group_seen_q  <= '0;
    end else if (in_valid_i) begin
      group_count_q <= group_end ? '0 : group_count_q + 1'b1;
      group_seen_q  <= group_end ? '0 : (group_seen_q | (16'd1 << row));
      group_loc_q   <= in_tag_i.loc;
    end
  end

  always_comb begin
    if (in_valid_i) begin
      assume (!group_seen_q[row]);
      assume (group_count_q == '0 || ((in_tag_i.loc ^ group_loc_q) & ~mask) == '0);
    end
  end

  // Port-level checks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(wr_valid && rd_valid_i && (wr_loc.bank == rd_bank_i)));
      assert (!(empty && wr_valid));
    end
  end

  // The probed location enters at most once and leaves as often as it entered
`ifdef FORMAL_PROBE
  logic [1:0] probe_in_q;
  logic [1:0] probe_out_q;
  loc_t wr_full_loc;

  assign wr_full_loc = loc_t'({wr_loc.addr, wr_loc.bank ^ (^wr_loc.addr)});

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      probe_in_q  <= '0;
      probe_out_q <= '0;
    end else begin
      if (in_valid_i && (in_tag_i.loc == probe)) begin
        probe_in_q <= probe_in_q + 1'b1;
      end
      if (wr_valid && (wr_full_loc == probe)) begin
        probe_out_q <= probe_out_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!(in_valid_i && (in_tag_i.loc == probe) && (probe_in_q != '0)));
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (probe_out_q <= probe_in_q);
      assert (!empty || (probe_out_q == probe_in_q));
    end
  end
`endif

endmodule
