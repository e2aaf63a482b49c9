// Simulation run of the mk_swr proof harness: random passes in every mode

`include "mk_assert.svh"

module tb_fv_swr;
  import mk_pkg::*;

  localparam int unsigned Passes = 400;
  localparam int unsigned TimeoutCycles = 4000;

  logic clk;
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reset falls after time zero, so the asynchronous resets see an edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  swr_mode_t mode = '{op: SwrBypass, radix: Radix16, field: '0, pack_odd: 1'b0};
  logic      in_valid = 1'b0;
  word_t     in_data = '0;
  word_tag_t in_tag = '0;
  logic      rd_valid;
  logic      rd_bank;
  logic      wr_valid;
  loc_t      wr_loc;
  logic      empty;

  fv_mk_swr u_fv (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .mode_i    (mode),
      .probe_i   ('0),
      .in_valid_i(in_valid),
      .in_data_i (in_data),
      .in_tag_i  (in_tag),
      .rd_valid_i(rd_valid),
      .rd_bank_i (rd_bank),
      .wr_valid_o(wr_valid),
      .wr_loc_o  (wr_loc),
      .empty_o   (empty)
  );

  // Scratchpad reads on a random bank, in most cycles
  always @(negedge clk) begin
    rd_valid <= ($urandom_range(0, 9) < 6);
    rd_bank  <= 1'($urandom_range(0, 1));
  end

  int unsigned written = 0;

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      written <= written + 1;
    end
  end

  function automatic swr_mode_t random_mode(input int unsigned bits);
    swr_mode_t   pick;
    int unsigned width;
    pick.op = swr_op_e'($urandom_range(0, 3));
    pick.radix = radix_e'($urandom_range(0, 2));
    if (pick.op == SwrTranspose) begin
      width = 4;
    end else if (pick.op == SwrBypass) begin
      width = 0;
    end else begin
      width = 32'(pick.radix) + 1;
    end
    pick.field = 4'($urandom_range(0, bits - width));
    pick.pack_odd = 1'b0;
    return pick;
  endfunction

  // One pass over 2^bits locations: groups of consecutive words, field
  // values in a random order, with random gaps
  task automatic run_pass(input int unsigned bits, output int unsigned words);
    int unsigned width;
    int unsigned rows;
    int unsigned order      [$];
    loc_t        field_mask;
    loc_t        outer;
    loc_t        loc;
    mode = random_mode(bits);
    width = (mode.op == SwrTranspose) ? 4 : (mode.op == SwrBypass) ? 0 : 32'(mode.radix) + 1;
    rows = 1 << width;
    field_mask = loc_t'((rows - 1) << mode.field);
    words = 0;
    for (int unsigned base = 0; base < (1 << bits); base++) begin
      outer = loc_t'(base);
      if ((outer & field_mask) != '0) begin
        continue;
      end
      order.delete();
      for (int unsigned r = 0; r < rows; r++) begin
        order.push_back(r);
      end
      order.shuffle();
      for (int unsigned k = 0; k < rows; k++) begin
        loc = outer | loc_t'(order[k] << mode.field);
        repeat ($urandom_range(0, 2)) @(negedge clk);
        in_valid    = 1'b1;
        in_tag.loc  = loc;
        in_tag.last = (k == rows - 1);
        in_data     = {Lanes{PointWidth'(loc)}};
        @(negedge clk);
        in_valid = 1'b0;
        words++;
      end
    end
  endtask

  initial begin : script
    int unsigned words;
    int unsigned total;
    int unsigned cycles;
    total = 0;
    @(posedge rst_n);
    @(negedge clk);
    for (int p = 0; p < Passes; p++) begin
      run_pass($urandom_range(4, 8), words);
      total += words;
      cycles = 0;
      while (!empty && cycles < TimeoutCycles) begin
        @(negedge clk);
        cycles++;
      end
      // The mode may change one cycle after the switcher is empty
      @(negedge clk);
      if (!empty) begin
        u_fv.failures++;
        $error("fv_swr: pass %0d did not drain", p);
      end
    end
    repeat (4) @(negedge clk);
    if (written != total) begin
      u_fv.failures++;
      $error("fv_swr: %0d words in, %0d written", total, written);
    end
    $display("fv_swr: %0d passes, %0d words, %0d failed", Passes, total, u_fv.failures);
    if (u_fv.failures != 0) begin
      $error("fv_swr: %0d checks failed", u_fv.failures);
    end
    $finish;
  end

endmodule
