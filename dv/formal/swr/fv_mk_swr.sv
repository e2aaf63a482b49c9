// Proof harness of mk_swr: legal groups in, every location out exactly once

`include "mk_assert.svh"

// The mode, the groups and the scratchpad reads are free, with the groups
// legal by construction of the assumptions: consecutive words that share the
// bits outside the field and bring each field value once. The formal checks
// follow one probed location that enters at most once; in simulation every
// location is counted.
module fv_mk_swr
  import mk_pkg::*;
#(
    // Entries per bank FIFO, as in the engine
    parameter int unsigned FifoDepth = 32
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  swr_mode_t mode_i,
    input  loc_t      probe_i,
    input  logic      in_valid_i,
    input  word_t     in_data_i,
    input  word_tag_t in_tag_i,
    input  logic      rd_valid_i,
    input  logic      rd_bank_i,
    output logic      wr_valid_o,
    output loc_t      wr_loc_o,
    output logic      empty_o
);

  localparam int unsigned PtrWidth = $clog2(FifoDepth);
  localparam int unsigned DataWidth = $bits(word_t);

  logic     wr_valid;
  spm_loc_t wr_loc;
  // verilator lint_off UNUSEDSIGNAL
  // Data is left out of the checks, so its logic is pruned
  word_t    wr_data;
  // verilator lint_on UNUSEDSIGNAL
  logic     empty;
  loc_t     wr_full_loc;
  word_t    in_data;

  // The proofs never look at data, so it is tied off there to keep the model small
`ifdef FORMAL
  assign in_data = '0;
`else
  assign in_data = in_data_i;
`endif

  mk_swr #(
      .FifoDepth(FifoDepth)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mode_i    (mode_i),
      .in_valid_i(in_valid_i),
      .in_data_i (in_data),
      .in_tag_i  (in_tag_i),
      .rd_valid_i(rd_valid_i),
      .rd_bank_i (rd_bank_i),
      .wr_valid_o(wr_valid),
      .wr_loc_o  (wr_loc),
      .wr_data_o (wr_data),
      .empty_o   (empty),
      .flush_i   (1'b0)
  );

  // The bank is the parity of the location
  assign wr_full_loc = loc_t'({wr_loc.addr, wr_loc.bank ^ (^wr_loc.addr)});
  assign wr_valid_o  = wr_valid;
  assign wr_loc_o    = wr_full_loc;
  assign empty_o     = empty;

  // Group geometry
  logic [2:0] width;
  loc_t       mask;

  always_comb begin
    unique case (mode_i.op)
      SwrBypass:    width = 3'd0;
      SwrTranspose: width = 3'd4;
      default:      width = 3'(mode_i.radix) + 3'd1;
    endcase
  end

  assign mask = loc_t'((16'd1 << width) - 16'd1) << mode_i.field;

  // Groups: field values seen in the group being filled
  logic [ 3:0] group_count_q;
  logic [15:0] group_seen_q;
  loc_t        group_loc_q;
  logic [ 3:0] row;
  logic        group_end;
  logic        legal_word;

  assign row = 4'((in_tag_i.loc & mask) >> mode_i.field);
  assign group_end = (32'(group_count_q) + 1) == (32'd1 << width);
  assign legal_word = !group_seen_q[row]
                    && (group_count_q == '0 || ((in_tag_i.loc ^ group_loc_q) & ~mask) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      group_seen_q  <= '0;
      group_loc_q   <= '0;
    end else if (in_valid_i) begin
      group_count_q <= group_end ? '0 : group_count_q + 1'b1;
      group_seen_q  <= group_end ? '0 : (group_seen_q | (16'd1 << row));
      group_loc_q   <= in_tag_i.loc;
    end
  end

  logic legal_mode;
  // A packed transpose drops words, so it stays out of these proofs
  assign legal_mode = (mode_i.op inside {SwrBypass, SwrTranspose} || mode_i.radix != Radix16)
                    && 32'(mode_i.field) + 32'(width) <= LocWidth && !mode_i.pack_odd;

  // The read of the cycle before, which the write leaving now was picked against
  logic last_rd_valid_q;
  logic last_rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rd_valid_q <= 1'b0;
      last_rd_bank_q  <= 1'b0;
    end else begin
      last_rd_valid_q <= rd_valid_i;
      last_rd_bank_q  <= rd_bank_i;
    end
  end

  // Checks as plain expressions
  logic bank_rule;
  logic quiet_when_empty;

  assign bank_rule = !(wr_valid && last_rd_valid_q && (wr_loc.bank == last_rd_bank_q));
  assign quiet_when_empty = !(empty && wr_valid);

`ifdef FORMAL
  // Reset in the first cycle only, mode and probe fixed for the whole trace
  logic      started_q = 1'b0;
  swr_mode_t mode_q;
  loc_t      probe_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    mode_q    <= mode_i;
    probe_q   <= probe_i;
  end

  always_comb begin
    assume (started_q == rst_ni);
    assume (legal_mode);
    if (started_q) begin
      assume (mode_i == mode_q);
      assume (probe_i == probe_q);
    end
    if (in_valid_i) begin
      assume (legal_word);
    end
  end

  BankRule :
  assert property (@(posedge clk_i) !rst_ni || bank_rule);
  QuietWhenEmpty :
  assert property (@(posedge clk_i) !rst_ni || quiet_when_empty);

  // The count-only proof leaves the probe out and keeps the switcher's own
  // word count invariants
`ifndef FV_SWR_COUNTS_ONLY
  // The probed location enters at most once and leaves as often as it entered
  logic [1:0] probe_in_q;
  logic [1:0] probe_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_in_q  <= '0;
      probe_out_q <= '0;
    end else begin
      if (in_valid_i && (in_tag_i.loc == probe_i)) begin
        probe_in_q <= probe_in_q + 1'b1;
      end
      if (wr_valid && (wr_full_loc == probe_i)) begin
        probe_out_q <= probe_out_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!(in_valid_i && (in_tag_i.loc == probe_i) && (probe_in_q != '0)));
  end

  NoDuplicate :
  assert property (@(posedge clk_i) !rst_ni || probe_out_q <= probe_in_q);
  NothingLost :
  assert property (@(posedge clk_i) !rst_ni || !empty || probe_out_q == probe_in_q);

  // Strengthening invariants: where the probed location waits. It is in the
  // group being filled once its row came in, in a full buffer until the
  // drain passes its row, in the read stage, in the FIFO of its bank, or in
  // the write register.
  logic      [3:0]      probe_row;
  logic                 probe_bank;
  spm_addr_t            probe_addr;
  logic                 held_fill;
  logic      [1:0]      held_ready;
  logic      [1:0][7:0] bank_held;
  logic      [7:0]      held;

  assign probe_row  = 4'((probe_i & mask) >> mode_i.field);
  assign probe_bank = ^probe_i;
  assign probe_addr = spm_addr_t'(probe_i >> 1);
  loc_t fill_loc;

  assign fill_loc = dut.group_loc_q[dut.fill_sel_q];
  assign held_fill = dut.fill_count_q != '0 && group_seen_q[probe_row]
                   && ((fill_loc ^ probe_i) & ~mask) == '0;

  for (genvar b = 0; b < 2; b++) begin : g_ready
    assign held_ready[b] = dut.ready_q[b] && ((dut.group_loc_q[b] ^ probe_i) & ~mask) == '0
                         && (dut.drain_sel_q != 1'(b) || probe_row >= dut.drain_row_q);
  end

  // Tags in a bank FIFO: RAM entries between the pointers, the RAM read in
  // flight and the register head
  for (genvar b = 0; b < 2; b++) begin : g_fifo
    logic [7:0] in_ram;
    logic [7:0] in_head;
    logic       in_read;

    always_comb begin
      in_ram = '0;
      for (int i = 0; i < FifoDepth; i++) begin
        if (PtrWidth'(PtrWidth'(i) - dut.g_bank[b].u_fifo.rd_ptr_q)
            < dut.g_bank[b].u_fifo.ram_count_q
            && dut.g_bank[b].u_fifo.g_tag.u_tag_ram.mem_q[i][SpmAddrWidth-1:0] == probe_addr) begin
          in_ram++;
        end
      end
      in_head = '0;
      for (int i = 0; i < 2; i++) begin
        if ((1'(i) - dut.g_bank[b].u_fifo.u_head.g_ring.rd_ptr_q
             < 1'(dut.g_bank[b].u_fifo.u_head.count_q)
             || dut.g_bank[b].u_fifo.u_head.count_q == 2'd2)
            && dut.g_bank[b].u_fifo.u_head.g_ring.mem_q[i][DataWidth+:SpmAddrWidth]
               == probe_addr) begin
          in_head++;
        end
      end
    end

    assign in_read = dut.g_bank[b].u_fifo.read_pending_q
                   && dut.g_bank[b].u_fifo.g_tag.u_tag_ram.rdata_o[SpmAddrWidth-1:0] == probe_addr;
    assign bank_held[b] = in_ram + in_head + 8'(in_read);
  end

  // The read stage between the drain and the bank FIFOs
  logic held_out;

  assign held_out = dut.out_valid_q && dut.out_bank_q == probe_bank
                  && dut.out_tag_q[SpmAddrWidth-1:0] == probe_addr;

  // The write register, which takes the head of one bank FIFO
  logic held_write;

  assign held_write = dut.wr_valid_q && dut.wr_loc_q.bank == probe_bank
                    && dut.wr_loc_q.addr == probe_addr;

  assign held = 8'(held_fill) + 8'(held_ready[0]) + 8'(held_ready[1]) + 8'(held_out)
              + bank_held[probe_bank] + 8'(held_write);

  InvGroup :
  assert property (@(posedge clk_i) !rst_ni || (group_count_q == dut.fill_count_q && $countones(
      group_seen_q
  ) == 32'(group_count_q) && (group_seen_q & ~((16'd1 << (16'd1 << width)) - 16'd1)) == '0 &&
      (group_count_q == '0 || group_loc_q == fill_loc)));
  InvProbe :
  assert property (@(posedge clk_i) !rst_ni || (32'(probe_in_q) <= 1
      && 8'(probe_in_q) - 8'(probe_out_q) == held));
  InvHeads :
  assert property (@(posedge clk_i) !rst_ni || ((dut.g_bank[0].u_fifo.u_head.g_ring.wr_ptr_q
      ^ dut.g_bank[0].u_fifo.u_head.g_ring.rd_ptr_q) == dut.g_bank[0].u_fifo.u_head.count_q[0]
      && (dut.g_bank[1].u_fifo.u_head.g_ring.wr_ptr_q
      ^ dut.g_bank[1].u_fifo.u_head.g_ring.rd_ptr_q) == dut.g_bank[1].u_fifo.u_head.count_q[0]));
`endif
`else
  int unsigned failures = 0;

  // Every location: words in minus words out, and the total
  localparam int unsigned Locations = 1 << LocWidth;

  int held_q  [Locations];
  int total_q;

  initial begin
    for (int i = 0; i < Locations; i++) begin
      held_q[i] = 0;
    end
    total_q = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (in_valid_i) begin
        held_q[in_tag_i.loc]++;
        total_q++;
      end
      if (wr_valid) begin
        held_q[wr_full_loc]--;
        total_q--;
      end
    end
  end

  LegalInputSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> legal_mode && legal_word && held_q[in_tag_i.loc] == 0)
  else begin
    failures++;
    $error("%m: illegal input word at location %h", in_tag_i.loc);
  end

  BankRuleSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |=> !wr_valid
      || wr_loc.bank != $past(rd_bank_i))
  else begin
    failures++;
    $error("%m: write-back on bank %0d while it is read", wr_loc.bank);
  end

  QuietWhenEmptySva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> !wr_valid)
  else begin
    failures++;
    $error("%m: write-back while empty");
  end

  NoDuplicateSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> held_q[wr_full_loc] > 0)
  else begin
    failures++;
    $error("%m: location %h written without a word waiting for it", wr_full_loc);
  end

  NothingLostSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> total_q == 0)
  else begin
    failures++;
    $error("%m: empty with %0d words not written", total_q);
  end

  logic unused_checks;
  assign unused_checks = ^{bank_rule, quiet_when_empty, probe_i, in_data_i};
`endif

endmodule
