// Unit testbench of mk_spm and the SECDED codec

`include "mk_assert.svh"

module tb_mk_spm
  import mk_pkg::*;
#(
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned RandomCycles = 20000
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = 2 ** (MaxLogN - 5);
  localparam int unsigned StoreLatency = SpmReadLatency;
  localparam int unsigned StageLatency = SpmStageReadLatency;
  localparam int unsigned HotAddrs = 8;

  typedef enum int {
    PortStage,
    PortStore
  } port_e;

  typedef struct {
    int unsigned      due;
    int unsigned      bank;
    int unsigned      addr;
    port_e            port;
    word_t            data;
    logic [Lanes-1:0] lane_clean;
    int unsigned      corrected;
    logic             fatal;
  } expect_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scratchpad
  logic                  rd_valid;
  spm_loc_t              rd_loc;
  logic                  rd_valid_out;
  word_t                 rd_data_out;
  logic                  wr_valid;
  spm_loc_t              wr_loc;
  word_t                 wr_data;
  logic      [Banks-1:0] ld_valid;
  spm_addr_t [Banks-1:0] ld_addr;
  word_t     [Banks-1:0] ld_data;
  logic                  st_valid;
  spm_loc_t              st_loc;
  logic                  st_valid_out;
  word_t                 st_data_out;
  logic      [      4:0] ecc_corrected;
  logic                  ecc_fatal;

  mk_spm #(
      .MaxLogN(MaxLogN)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_valid_i     (rd_valid),
      .rd_loc_i       (rd_loc),
      .rd_valid_o     (rd_valid_out),
      .rd_data_o      (rd_data_out),
      .wr_valid_i     (wr_valid),
      .wr_loc_i       (wr_loc),
      .wr_data_i      (wr_data),
      .ld_valid_i     (ld_valid),
      .ld_addr_i      (ld_addr),
      .ld_data_i      (ld_data),
      .st_valid_i     (st_valid),
      .st_loc_i       (st_loc),
      .st_valid_o     (st_valid_out),
      .st_data_o      (st_data_out),
      .ecc_corrected_o(ecc_corrected),
      .ecc_fatal_o    (ecc_fatal)
  );

  // Stand-alone codec
  point_t codec_data;
  code_t  codec_code;
  code_t  codec_received;
  point_t codec_fixed;
  logic   codec_corrected;
  logic   codec_fatal;

  mk_secded_enc u_enc (
      .data_i(codec_data),
      .code_o(codec_code)
  );

  mk_secded_dec u_dec (
      .code_i     (codec_received),
      .data_o     (codec_fixed),
      .corrected_o(codec_corrected),
      .fatal_o    (codec_fatal)
  );

  // Reference model
  word_t                                  ref_mem            [Banks] [BankDepth];
  logic        [Lanes-1:0][CodeWidth-1:0] ref_flips          [Banks] [BankDepth];
  expect_t                                pending            [    $];
  int unsigned                            unread             [    $];
  int unsigned                            cycle = 0;
  int unsigned                            passed = 0;
  int unsigned                            failed = 0;
  int unsigned                            seen_corrected = 0;
  int unsigned                            seen_fatal = 0;

  function automatic void check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("spm: FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic point_t random_point();
    point_t value;
    unique case ($urandom_range(
        0, 9
    ))
      0: value = '0;
      1: value = Modulus - 1;
      2: value = Modulus - 64'($urandom_range(2, 1000));
      3: value = 64'h0000_0000_FFFF_FFFF;
      4: value = 64'h8000_0000_0000_0000;
      default: begin
        value = {$urandom, $urandom};
        if (!canonical(value)) begin
          value -= Modulus;
        end
      end
    endcase
    return value;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int l = 0; l < Lanes; l++) begin
      word[l] = random_point();
    end
    return word;
  endfunction

  function automatic int unsigned random_addr();
    if ($urandom_range(0, 1) == 0) begin
      return $urandom_range(0, HotAddrs - 1);
    end
    return $urandom_range(0, BankDepth - 1);
  endfunction

  // Drivers
  function automatic void check_loc(input int unsigned bank, input int unsigned addr);
    check(bank < Banks && addr < BankDepth, $sformatf("location %0d:%0d in range", bank, addr));
  endfunction

  function automatic void drive_idle();
    rd_valid = 1'b0;
    rd_loc   = '0;
    wr_valid = 1'b0;
    wr_loc   = '0;
    wr_data  = '0;
    ld_valid = '0;
    ld_addr  = '0;
    ld_data  = '0;
    st_valid = 1'b0;
    st_loc   = '0;
  endfunction

  // A read's word is taken from the model at the end of the last cycle whose
  // accesses reach the banks before it: the cycle of a store read, and the
  // cycle after a stage read, whose bank access is one register later. A
  // write to the same bank in either of those cycles is illegal.
  function automatic void issue_read(input port_e port, input int unsigned bank,
                                     input int unsigned addr);
    expect_t entry;
    check_loc(bank, addr);
    entry.due        = cycle + ((port == PortStage) ? StageLatency : StoreLatency);
    entry.bank       = bank;
    entry.addr       = addr;
    entry.port       = port;
    entry.data       = '0;
    entry.corrected  = 0;
    entry.fatal      = 1'b0;
    entry.lane_clean = '1;
    pending.push_back(entry);
    unread.push_back((port == PortStage) ? cycle + 1 : cycle);
    if (port == PortStage) begin
      rd_valid = 1'b1;
      rd_loc   = '{bank: 1'(bank), addr: spm_addr_t'(addr)};
    end else begin
      st_valid = 1'b1;
      st_loc   = '{bank: 1'(bank), addr: spm_addr_t'(addr)};
    end
  endfunction

  // Words of the reads that reach the banks by the end of this cycle
  function automatic void capture_reads();
    int unsigned first;
    first = pending.size() - unread.size();
    for (int unsigned k = 0; k < unread.size(); k++) begin
      if (unread[k] == cycle) begin
        expect_t entry;
        entry = pending[first+k];
        entry.data = ref_mem[entry.bank][entry.addr];
        for (int l = 0; l < Lanes; l++) begin
          int flips;
          flips = $countones(ref_flips[entry.bank][entry.addr][l]);
          if (flips == 1) begin
            entry.corrected++;
          end else if (flips > 1) begin
            entry.fatal         = 1'b1;
            entry.lane_clean[l] = 1'b0;
          end
        end
        pending[first+k] = entry;
      end
    end
    while (unread.size() != 0 && unread[0] <= cycle) begin
      void'(unread.pop_front());
    end
  endfunction

  function automatic void issue_stage_write(input int unsigned bank, input int unsigned addr,
                                            input word_t data);
    check_loc(bank, addr);
    wr_valid              = 1'b1;
    wr_loc                = '{bank: 1'(bank), addr: spm_addr_t'(addr)};
    wr_data               = data;
    ref_mem[bank][addr]   = data;
    ref_flips[bank][addr] = '0;
  endfunction

  function automatic void issue_load(input int unsigned bank, input int unsigned addr,
                                     input word_t data);
    check_loc(bank, addr);
    ld_valid[bank]        = 1'b1;
    ld_addr[bank]         = spm_addr_t'(addr);
    ld_data[bank]         = data;
    ref_mem[bank][addr]   = data;
    ref_flips[bank][addr] = '0;
  endfunction

  // The banks take a write, load or store read one cycle after the ports and
  // a stage read two, so the flip waits for the next falling edge after the
  // next rising one. By then every write, load and store read issued before
  // it has reached the RAM and none issued after it has, while the stage read
  // of the cycle before still finds it, as capture_reads expects.
  function automatic void inject(input int unsigned bank, input int unsigned addr,
                                 input int unsigned lane, input int unsigned bit_idx);
    fork
      begin
        automatic int flip_bank = int'(bank);
        automatic int flip_addr = int'(addr);
        automatic int flip_lane = int'(lane);
        automatic int flip_position = int'(bit_idx);
        @(posedge clk);
        @(negedge clk);
        dut.flip_bit(flip_bank, flip_addr, flip_lane, flip_position);
      end
    join_none
    ref_flips[bank][addr][lane][bit_idx] = ~ref_flips[bank][addr][lane][bit_idx];
  endfunction

  // Output checks, once per cycle
  function automatic void check_outputs();
    if (pending.size() != 0 && pending[0].due == cycle) begin
      expect_t entry;
      word_t   data;
      entry = pending.pop_front();
      data  = (entry.port == PortStage) ? rd_data_out : st_data_out;
      check(rd_valid_out == (entry.port == PortStage), "rd_valid_o");
      check(st_valid_out == (entry.port == PortStore), "st_valid_o");
      check(ecc_fatal == entry.fatal, $sformatf(
            "ecc_fatal_o %0b, expected %0b", ecc_fatal, entry.fatal));
      check(32'(ecc_corrected) == entry.corrected, $sformatf(
            "ecc_corrected_o %0d, expected %0d", ecc_corrected, entry.corrected));
      for (int l = 0; l < Lanes; l++) begin
        if (entry.lane_clean[l]) begin
          check(data[l] == entry.data[l], $sformatf(
                "lane %0d data %h, expected %h", l, data[l], entry.data[l]));
        end
      end
      seen_corrected += entry.corrected;
      seen_fatal += int'(entry.fatal);
    end else begin
      check(!rd_valid_out && !st_valid_out, "unexpected read valid");
      check(ecc_corrected == '0 && !ecc_fatal, "error outputs without a read");
    end
  endfunction

  task automatic step();
    capture_reads();
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_idle();
  endtask

  task automatic drain();
    while (pending.size() != 0) begin
      step();
    end
    step();
  endtask

  // Codec on its own: the H matrix and every single and double error
  task automatic test_codec();
    int unsigned row_weight[EccWidth];
    logic [EccWidth-1:0] column[PointWidth];
    for (int r = 0; r < EccWidth; r++) begin
      row_weight[r] = 0;
    end
    for (int j = 0; j < PointWidth; j++) begin
      codec_data = point_t'(1) << j;
      #1;
      column[j] = codec_code[CodeWidth-1:PointWidth];
      check(codec_code[PointWidth-1:0] == codec_data, "systematic code");
      check($countones(column[j]) == ((j < 56) ? 3 : 5), $sformatf("column %0d weight", j));
      for (int k = 0; k < j; k++) begin
        check(column[k] != column[j], $sformatf("columns %0d and %0d equal", k, j));
      end
      for (int r = 0; r < EccWidth; r++) begin
        row_weight[r] += int'(column[j][r]);
      end
    end
    for (int r = 0; r < EccWidth; r++) begin
      check(row_weight[r] == 26, $sformatf("row %0d weight %0d", r, row_weight[r]));
    end

    for (int trial = 0; trial < 6; trial++) begin
      codec_data = (trial == 0) ? '0 : (trial == 1) ? Modulus - 1 : random_point();
      #1;
      codec_received = codec_code;
      #1;
      check(codec_fixed == codec_data && !codec_corrected && !codec_fatal, "clean decode");
      for (int i = 0; i < CodeWidth; i++) begin
        codec_received = codec_code ^ (code_t'(1) << i);
        #1;
        check(codec_fixed == codec_data && codec_corrected && !codec_fatal, $sformatf(
              "single error at bit %0d", i));
        for (int k = i + 1; k < CodeWidth; k++) begin
          codec_received = codec_code ^ (code_t'(1) << i) ^ (code_t'(1) << k);
          #1;
          check(!codec_corrected && codec_fatal, $sformatf("double error at bits %0d, %0d", i, k));
        end
      end
    end
  endtask

  // Fill both banks through the load ports
  task automatic test_load();
    for (int unsigned a = 0; a < BankDepth; a++) begin
      issue_load(0, a, random_word());
      issue_load(1, a, random_word());
      step();
    end
  endtask

  // Read every word back, stage and store reads back to back. A store read
  // waits one cycle after a stage read, which holds the shared read pipeline
  // one cycle longer.
  task automatic test_read_all();
    for (int unsigned a = 0; a < BankDepth; a++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        issue_read((a % 2 == 0) ? PortStage : PortStore, b, a);
        step();
      end
      if (a % 2 == 0) begin
        step();
      end
    end
    drain();
  endtask

  // Stage reads alternate banks, and each stage write goes to the bank that
  // the previous cycle did not read, which is the bank read in its own cycle.
  // Every fourth read takes the address written beside it, whose new word it
  // must return.
  task automatic test_stage_write();
    for (int unsigned a = 0; a < 64; a++) begin
      int unsigned bank;
      bank = a % 2;
      issue_read(PortStage, bank, (a % 4 == 0) ? a : (a * 7) % BankDepth);
      if (a != 0) begin
        issue_stage_write(bank, a % BankDepth, random_word());
      end
      step();
    end
    step();
    for (int unsigned a = 0; a < 64; a++) begin
      issue_read(PortStore, a % 2, a % BankDepth);
      step();
    end
    drain();
  endtask

  // Every single-bit position in every lane, data and check bits
  task automatic test_single_flips();
    int unsigned bank;
    int unsigned addr;
    for (int unsigned position = 0; position < CodeWidth; position++) begin
      bank = position % 2;
      addr = $urandom_range(0, BankDepth - 1);
      for (int unsigned l = 0; l < Lanes; l++) begin
        inject(bank, addr, l, (position + l) % CodeWidth);
      end
      issue_read(PortStage, bank, addr);
      step();
      step();
      issue_read(PortStore, bank, addr);
      step();
      // Scrub with the corrected value, as the datapath does
      issue_stage_write(bank, addr, ref_mem[bank][addr]);
      step();
      issue_read(PortStage, bank, addr);
      step();
    end
    drain();
  endtask

  // Two flips in one lane, the other lanes clean or single
  task automatic test_double_flips();
    int unsigned bank;
    int unsigned addr;
    int unsigned lane;
    int unsigned first;
    int unsigned second;
    for (int trial = 0; trial < 200; trial++) begin
      bank  = $urandom_range(0, 1);
      addr  = $urandom_range(0, BankDepth - 1);
      lane  = $urandom_range(0, Lanes - 1);
      first = $urandom_range(0, CodeWidth - 1);
      unique case (trial % 4)
        0: second = $urandom_range(PointWidth, CodeWidth - 1);
        1: second = $urandom_range(0, PointWidth - 1);
        default: second = $urandom_range(0, CodeWidth - 1);
      endcase
      if (second == first) begin
        second = (first + 1) % CodeWidth;
      end
      inject(bank, addr, lane, first);
      inject(bank, addr, lane, second);
      if (trial % 2 == 0) begin
        inject(bank, addr, (lane + 1) % Lanes, $urandom_range(0, CodeWidth - 1));
      end
      issue_read((trial % 3 == 0) ? PortStore : PortStage, bank, addr);
      step();
      step();
      issue_load(bank, addr, random_word());
      step();
      issue_read(PortStage, bank, addr);
      step();
      step();
    end
    drain();
  endtask

  // Random legal traffic with background bit flips. A stage read takes its
  // bank one cycle later than the other ports, so it keeps that bank from
  // them in the next cycle, and a store read from the read pipeline.
  task automatic test_random();
    logic [Banks-1:0] stage_next;
    stage_next = '0;
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      logic [Banks-1:0] busy;
      logic [Banks-1:0] stage_read;
      busy = stage_next;
      stage_read = '0;

      if ($urandom_range(0, 19) == 0) begin
        int unsigned bank;
        int unsigned addr;
        int unsigned lane;
        int unsigned bit_idx;
        bank    = $urandom_range(0, 1);
        addr    = random_addr();
        lane    = $urandom_range(0, Lanes - 1);
        bit_idx = $urandom_range(0, CodeWidth - 1);
        if (ref_flips[bank][addr][lane][bit_idx] || $countones(
                ref_flips[bank][addr][lane]
            ) < 2) begin
          inject(bank, addr, lane, bit_idx);
        end
      end

      unique case ($urandom_range(
          0, 3
      ))
        0: ;
        1, 2: begin
          int unsigned bank;
          bank = $urandom_range(0, 1);
          issue_read(PortStage, bank, random_addr());
          stage_read[bank] = 1'b1;
        end
        default: begin
          int unsigned bank;
          bank = $urandom_range(0, 1);
          if (busy[bank]) begin
            bank = 1 - bank;
          end
          if (stage_next == '0 && !busy[bank]) begin
            issue_read(PortStore, bank, random_addr());
            busy[bank] = 1'b1;
          end
        end
      endcase

      if ($urandom_range(0, 2) != 0) begin
        int unsigned bank;
        bank = $urandom_range(0, 1);
        if (busy[bank]) begin
          bank = 1 - bank;
        end
        if (!busy[bank]) begin
          issue_stage_write(bank, random_addr(), random_word());
          busy[bank] = 1'b1;
        end
      end

      for (int unsigned b = 0; b < Banks; b++) begin
        if (!busy[b] && $urandom_range(0, 2) == 0) begin
          issue_load(b, random_addr(), random_word());
        end
      end

      stage_next = stage_read;
      step();
    end
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    codec_data     = '0;
    codec_received = '0;
    test_codec();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();

    test_load();
    test_read_all();
    test_stage_write();
    test_single_flips();
    test_double_flips();
    test_random();

    check(pending.size() == 0, "reads left in flight");
    check(seen_corrected > 0 && seen_fatal > 0, "errors were exercised");
    $display("spm: MaxLogN %0d, %0d cycles, %0d corrected points, %0d fatal words", MaxLogN, cycle,
             seen_corrected, seen_fatal);
    $display("spm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "spm: failed");
    end
    $finish;
  end

endmodule
