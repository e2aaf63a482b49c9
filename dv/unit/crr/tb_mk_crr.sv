// Unit testbench of mk_crr against a bit-serial big-integer model and, for
// products resolved in chunks, against Python's integers

`include "mk_assert.svh"

module tb_mk_crr
  import mk_pkg::*;
();

  localparam int unsigned TimeoutCycles = 200000;

  typedef enum int {
    ModeProduct,
    ModeExact,
    ModeShort,
    ModeMaxLegal,
    ModeModulus,
    ModeCarryChain,
    ModeRandom
  } mode_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Device under test
  logic                start;
  digit_bits_t         digit_bits;
  log_n_t              log_n;
  logic        [ 32:0] out_bytes;
  logic                chain;
  logic                more;
  logic                in_issue;
  logic                in_valid;
  word_t               in_data;
  logic                in_ready;
  logic                out_valid;
  logic                out_ready;
  logic        [511:0] out_data;
  logic        [  6:0] out_bytes_chunk;
  logic                out_last;
  logic                done;
  logic                overflow;
  logic                abort;

  mk_crr dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .abort_i     (abort),
      .digit_bits_i(digit_bits),
      .log_n_i     (log_n),
      .out_bytes_i (out_bytes),
      .chain_i     (chain),
      .more_i      (more),
      .in_issue_i  (in_issue),
      .in_valid_i  (in_valid),
      .in_data_i   (in_data),
      .in_ready_o  (in_ready),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data),
      .out_bytes_o (out_bytes_chunk),
      .out_last_o  (out_last),
      .done_o      (done),
      .overflow_o  (overflow)
  );

  // Scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("crr: %s", what);
    end
  endfunction

  // Case under test
  int unsigned     case_bits;
  int unsigned     case_words;
  longint unsigned case_bytes;
  longint unsigned coeffs              [];
  bit              result              [];
  bit              expect_overflow;
  bit              running = 1'b0;
  int unsigned     issue_percent = 100;
  int unsigned     ready_percent = 100;
  // Words the producer may read so far, the end of the current chunk
  int unsigned     issue_limit;

  // R = sum c_i * 2^(b*i), one bit at a time
  function automatic void model_result();
    int unsigned total;
    total  = coeffs.size() * case_bits + 2 * PointWidth;
    result = new[total];
    foreach (coeffs[i]) begin
      int unsigned offset;
      bit carry;
      offset = i * case_bits;
      carry  = 1'b0;
      for (int j = 0; j < PointWidth || carry; j++) begin
        int unsigned sum;
        sum = int'(result[offset+j]) + int'(j < PointWidth ? coeffs[i][j] : 1'b0) + int'(carry);
        result[offset+j] = sum[0];
        carry = sum[1];
      end
    end
  endfunction

  function automatic logic [7:0] result_byte(input longint unsigned index);
    for (int k = 0; k < 8; k++) begin
      result_byte[k] = (8 * index + k < result.size()) ? result[8*index+k] : 1'b0;
    end
  endfunction

  function automatic longint unsigned result_length();
    result_length = 0;
    foreach (result[i]) begin
      if (result[i]) begin
        result_length = (i / 8) + 1;
      end
    end
  endfunction

  function automatic bit model_overflow();
    model_overflow = 1'b0;
    foreach (result[i]) begin
      if (result[i] && (i >= 8 * case_bytes)) begin
        model_overflow = 1'b1;
      end
    end
  endfunction

  // Digits of a random integer of len bytes
  function automatic void random_digits(input longint unsigned len, input int unsigned count,
                                        output longint unsigned digits[]);
    bit value_bits[];
    value_bits = new[count * case_bits + 8];
    for (longint unsigned k = 0; k < 8 * len; k++) begin
      value_bits[k] = 1'($urandom());
    end
    digits = new[count];
    for (int unsigned d = 0; d < count; d++) begin
      digits[d] = 0;
      for (int unsigned k = 0; k < case_bits; k++) begin
        digits[d][k] = value_bits[d*case_bits+k];
      end
    end
  endfunction

  // Coefficients of one case
  function automatic void make_case(input mode_e mode, input int unsigned bits,
                                    input int unsigned points);
    longint unsigned max_len;
    longint unsigned largest;
    case_bits  = bits;
    case_words = points / Lanes;
    coeffs     = new[points];
    max_len    = longint'(bits) * points / 16;
    largest    = longint'(points / 2) * ((64'd1 << bits) - 1) * ((64'd1 << bits) - 1);
    foreach (coeffs[i]) coeffs[i] = 0;
    case (mode)
      ModeProduct, ModeExact, ModeShort: begin
        longint unsigned a_len;
        longint unsigned b_len;
        longint unsigned a_digits[];
        longint unsigned b_digits[];
        int unsigned a_count;
        int unsigned b_count;
        a_len   = ($urandom_range(3) == 0) ? max_len : 1 + ($urandom() % max_len);
        b_len   = ($urandom_range(3) == 0) ? max_len : 1 + ($urandom() % max_len);
        a_count = int'((8 * a_len + bits - 1) / bits);
        b_count = int'((8 * b_len + bits - 1) / bits);
        random_digits(a_len, a_count, a_digits);
        random_digits(b_len, b_count, b_digits);
        for (int unsigned j = 0; j < a_count; j++) begin
          for (int unsigned k = 0; k < b_count; k++) begin
            coeffs[j+k] += a_digits[j] * b_digits[k];
          end
        end
        case_bytes = a_len + b_len;
      end
      ModeMaxLegal: begin
        foreach (coeffs[i]) coeffs[i] = largest;
        case_bytes = longint'(bits) * points / 8;
      end
      ModeModulus: begin
        foreach (coeffs[i]) coeffs[i] = Modulus - 1;
        case_bytes = longint'(bits) * points / 8 - $urandom_range(3);
      end
      ModeCarryChain: begin
        // Every digit all ones plus one at the bottom: the carry runs the
        // whole length, partly through the high parts of the coefficients.
        longint unsigned spill[];
        spill = new[points];
        foreach (spill[i]) spill[i] = (i + 1 < points - 1) ? longint'($urandom_range(7)) : 0;
        foreach (coeffs[i]) begin
          if (i < points - 1) begin
            coeffs[i] = ((64'd1 << bits) - 1) + (spill[i] << bits) - ((i > 0) ? spill[i-1] : 0);
          end
        end
        coeffs[0] += 1;
        case_bytes = (longint'(bits) * (points - 1)) / 8 + 1;
      end
      default: begin
        foreach (coeffs[i]) coeffs[i] = {$urandom(), $urandom()} % (largest + 1);
        case_bytes = longint'(bits) * points / 8;
      end
    endcase
    model_result();
    if (mode == ModeExact || mode == ModeShort) begin
      case_bytes = result_length();
      if (mode == ModeShort && case_bytes > 1) begin
        case_bytes = case_bytes - 1;
      end
    end
    expect_overflow = model_overflow();
  endfunction

  // Producer
  // The ready reaches the reader through the sequencer's register, a read
  // granted on that registered ready is registered by the address generator
  // and again by the sequencer before it shows on in_issue, and its word
  // leaves the scratchpad SpmReadLatency cycles after the address generator's
  // register. The sequencer registers the strobe, so in_valid comes a cycle
  // after the word on in_data. +read_extra=N adds N cycles to every read and
  // +read_jitter=N up to N more at random, with the words kept in order.
  typedef struct {
    longint unsigned due;
    word_t           word;
  } read_t;

  int unsigned     read_extra = 0;
  int unsigned     read_jitter = 0;
  longint unsigned cycle;
  int unsigned     issued;
  logic            ready_q;
  logic            issue_q;
  logic            spm_valid;
  word_t           spm_data;
  read_t           reads           [$];

  assign in_data = spm_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle    <= 0;
      issued   <= 0;
      in_issue <= 1'b0;
      in_valid <= 1'b0;
      ready_q  <= 1'b0;
      issue_q  <= 1'b0;
      spm_valid <= 1'b0;
      reads.delete();
    end else begin
      logic  grant;
      read_t read;
      grant = running && ready_q && (issued < issue_limit) && ($urandom_range(99) < issue_percent);
      ready_q <= in_ready;
      if (grant) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          read.word[l] = coeffs[issued*Lanes+l];
        end
        read.due = cycle + 1 + SpmReadLatency + read_extra + $urandom_range(read_jitter);
        if (reads.size() != 0 && read.due <= reads[$].due) begin
          read.due = reads[$].due + 1;
        end
        reads.push_back(read);
        issued <= issued + 1;
      end
      if (start && !chain) begin
        issued <= 0;
      end
      issue_q  <= grant;
      in_issue <= issue_q;
      in_valid <= spm_valid;
      if (reads.size() != 0 && reads[0].due == cycle + 1) begin
        spm_valid <= 1'b1;
        spm_data  <= reads[0].word;
        void'(reads.pop_front());
      end else begin
        spm_valid <= 1'b0;
      end
      cycle <= cycle + 1;
    end
  end

  // Consumer
  longint unsigned       received;
  int unsigned           chunks;
  bit                    last_seen;
  bit                    discarding;
  logic            [7:0] got_bytes  [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready && !discarding) begin
        longint unsigned want;
        bit match;
        want = (case_bytes - received >= 64) ? 64 : case_bytes - received;
        check(running && !last_seen, "chunk outside a job");
        check(out_bytes_chunk == 7'(want), $sformatf(
              "chunk %0d has %0d bytes, want %0d", chunks, out_bytes_chunk, want));
        check(out_last == (received + want == case_bytes), $sformatf(
              "chunk %0d last flag %0b", chunks, out_last));
        match = 1'b1;
        for (int k = 0; k < 64; k++) begin
          if (k < int'(want) && out_data[8*k+:8] != result_byte(received + k)) begin
            match = 1'b0;
          end
        end
        if (!match) begin
          for (int k = 0; k < int'(want); k++) begin
            if (out_data[8*k+:8] != result_byte(received + k)) begin
              $display("crr: byte %0d got %02x, want %02x", received + k, out_data[8*k+:8],
                       result_byte(received + k));
            end
          end
        end
        check(match, $sformatf("chunk %0d data differs", chunks));
        for (int k = 0; k < int'(want); k++) begin
          got_bytes.push_back(out_data[8*k+:8]);
        end
        received  <= received + want;
        chunks    <= chunks + 1;
        last_seen <= out_last;
      end
      out_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // One job
  task automatic run_case(input mode_e mode, input int unsigned bits, input int unsigned log2n,
                          input int unsigned issue_pct, input int unsigned ready_pct,
                          input bit release_reset = 1'b0);
    int unsigned cycles;
    make_case(mode, bits, 1 << log2n);
    issue_percent = issue_pct;
    ready_percent = ready_pct;
    issue_limit   = case_words;
    received      = 0;
    chunks        = 0;
    last_seen     = 1'b0;
    @(posedge clk);
    if (release_reset) begin
      rst_n <= 1'b1;
    end
    start      <= 1'b1;
    digit_bits <= digit_bits_t'(bits);
    log_n      <= log_n_t'(log2n);
    out_bytes  <= 33'(case_bytes);
    @(posedge clk);
    start   <= 1'b0;
    running <= 1'b1;
    cycles = 0;
    while (!done && cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    check(done, $sformatf("mode %s b %0d N %0d timed out", mode.name(), bits, 1 << log2n));
    check(overflow == expect_overflow, $sformatf(
          "mode %s b %0d N %0d overflow %0b, want %0b",
          mode.name(),
          bits,
          1 << log2n,
          overflow,
          expect_overflow
          ));
    @(posedge clk);
    running <= 1'b0;
    check(received == case_bytes && last_seen == (case_bytes != 0), $sformatf(
          "mode %s b %0d N %0d got %0d of %0d bytes",
          mode.name(),
          bits,
          1 << log2n,
          received,
          case_bytes
          ));
    check(issued == case_words, "not every word was requested");
    if (issue_pct == 100 && ready_pct == 100) begin
      $display("crr: b %0d N %0d took %0d cycles for %0d words", bits, 1 << log2n, cycles,
               case_words);
      // A longer read path may slow the job, so the rate is checked at the
      // usual latency only
      if (read_extra == 0 && read_jitter == 0) begin
        check(cycles <= case_words + case_words / 8 + 32, $sformatf(
              "b %0d N %0d too slow", bits, 1 << log2n));
      end
    end
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  // A job aborted after some cycles, its chunks taken and dropped as the DMA does
  task automatic run_abort(input int unsigned bits, input int unsigned log2n,
                           input int unsigned run_cycles);
    make_case(ModeProduct, bits, 1 << log2n);
    issue_percent = 90;
    ready_percent = 60;
    issue_limit   = case_words;
    received      = 0;
    chunks        = 0;
    last_seen     = 1'b0;
    @(posedge clk);
    start      <= 1'b1;
    digit_bits <= digit_bits_t'(bits);
    log_n      <= log_n_t'(log2n);
    out_bytes  <= 33'(case_bytes);
    @(posedge clk);
    start   <= 1'b0;
    running <= 1'b1;
    repeat (run_cycles) @(posedge clk);
    running    <= 1'b0;
    discarding <= 1'b1;
    abort      <= 1'b1;
    // The sequencer holds the abort until the reads in flight have landed
    @(posedge clk);
    while (issue_q || in_issue || reads.size() != 0 || spm_valid || in_valid) begin
      @(posedge clk);
    end
    repeat (1 + $urandom_range(4)) @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    discarding <= 1'b0;
    check(!out_valid && !done && !in_ready, $sformatf(
          "b %0d N %0d not empty after an abort at %0d cycles", bits, 1 << log2n, run_cycles));
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  // One product in count chained chunks of 2^chunk_log coefficients, a single
  // run when count is 1. Every chunk but the first starts gap cycles at most
  // after the one before ends, and at once when gap is 0.
  task automatic run_chunks(input int unsigned chunk_log, input int unsigned count,
                            input int unsigned issue_pct, input int unsigned ready_pct,
                            input int unsigned gap);
    int unsigned cycles;
    int unsigned chunk_words;
    string       name;
    name          = $sformatf("b %0d N %0d in %0d chunks", case_bits, count << chunk_log, count);
    chunk_words   = (1 << chunk_log) / Lanes;
    issue_percent = issue_pct;
    ready_percent = ready_pct;
    received      = 0;
    chunks        = 0;
    last_seen     = 1'b0;
    got_bytes.delete();
    cycles = 0;
    @(posedge clk);
    for (int unsigned chunk = 0; chunk < count; chunk++) begin
      issue_limit = (chunk + 1) * chunk_words;
      start      <= 1'b1;
      chain      <= (chunk != 0);
      more       <= (chunk + 1 < count);
      digit_bits <= digit_bits_t'(case_bits);
      log_n      <= log_n_t'(chunk_log);
      out_bytes  <= 33'(case_bytes);
      @(posedge clk);
      start   <= 1'b0;
      chain   <= 1'b0;
      more    <= 1'b0;
      running <= 1'b1;
      cycles++;
      while (!done && cycles < TimeoutCycles) begin
        @(posedge clk);
        cycles++;
      end
      check(done, $sformatf("%s: chunk %0d timed out", name, chunk));
      check(issued == issue_limit, $sformatf("%s: chunk %0d read %0d words", name, chunk, issued));
      if (chunk + 1 < count && gap != 0) begin
        repeat ($urandom_range(
            gap
        )) begin
          @(posedge clk);
          cycles++;
        end
      end
    end
    check(overflow == expect_overflow, $sformatf(
          "%s: overflow %0b, want %0b", name, overflow, expect_overflow));
    @(posedge clk);
    running <= 1'b0;
    check(received == case_bytes && last_seen == (case_bytes != 0), $sformatf(
          "%s: got %0d of %0d bytes", name, received, case_bytes));
    if (issue_pct == 100 && ready_pct == 100 && gap == 0 && read_extra == 0 && read_jitter == 0)
    begin
      check(cycles <= case_words + case_words / 8 + 32 * count, $sformatf(
            "%s: %0d cycles for %0d words", name, cycles, case_words));
    end
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  // A chunked product aborted in a later chunk, its chunks dropped as the DMA does
  task automatic run_chunks_abort(input int unsigned bits, input int unsigned chunk_log,
                                  input int unsigned count, input int unsigned abort_chunk,
                                  input int unsigned run_cycles);
    int unsigned chunk_words;
    make_case(ModeProduct, bits, count << chunk_log);
    chunk_words   = (1 << chunk_log) / Lanes;
    issue_percent = 90;
    ready_percent = 60;
    received      = 0;
    chunks        = 0;
    last_seen     = 1'b0;
    @(posedge clk);
    for (int unsigned chunk = 0; chunk <= abort_chunk; chunk++) begin
      issue_limit = (chunk + 1) * chunk_words;
      start      <= 1'b1;
      chain      <= (chunk != 0);
      more       <= (chunk + 1 < count);
      digit_bits <= digit_bits_t'(bits);
      log_n      <= log_n_t'(chunk_log);
      out_bytes  <= 33'(case_bytes);
      @(posedge clk);
      start   <= 1'b0;
      chain   <= 1'b0;
      more    <= 1'b0;
      running <= 1'b1;
      if (chunk < abort_chunk) begin
        while (!done) @(posedge clk);
      end
    end
    repeat (run_cycles) @(posedge clk);
    running    <= 1'b0;
    discarding <= 1'b1;
    abort      <= 1'b1;
    @(posedge clk);
    while (issue_q || in_issue || reads.size() != 0 || spm_valid || in_valid) begin
      @(posedge clk);
    end
    repeat (1 + $urandom_range(4)) @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    discarding <= 1'b0;
    check(!out_valid && !done && !in_ready, $sformatf(
          "b %0d: not empty after an abort in chunk %0d", bits, abort_chunk));
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  // Cases of the file that chunked.py writes. Python's result must match the
  // bit-serial model before the design is run on it, in chunks and in one run,
  // and both runs must give the same bytes.
  task automatic run_vectors(input string path);
    int                    fd;
    int unsigned           log_n1;
    int unsigned           count;
    int unsigned           python_overflow;
    longint unsigned       length;
    logic            [7:0] python_bytes    [];
    logic            [7:0] chunked_bytes   [$ ];
    int unsigned           cases;
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("cannot open %s", path));
    if (fd == 0) return;
    cases = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d", case_bits, log_n1, count, length, python_overflow
    ) == 5) begin
      bit same;
      int unsigned log_count;
      case_words = (count << log_n1) / Lanes;
      case_bytes = length;
      coeffs = new[count << log_n1];
      foreach (coeffs[i]) check($fscanf(fd, "%h", coeffs[i]) == 1, "coefficient missing");
      python_bytes = new[length];
      foreach (python_bytes[i]) check($fscanf(fd, "%h", python_bytes[i]) == 1, "byte missing");
      model_result();
      expect_overflow = model_overflow();
      check(expect_overflow == python_overflow, $sformatf(
            "case %0d: the model's overflow differs from Python's", cases));
      same = 1'b1;
      foreach (python_bytes[i]) same &= (result_byte(i) == python_bytes[i]);
      check(same, $sformatf("case %0d: the model's bytes differ from Python's", cases));
      log_count = $clog2(count);
      run_chunks(log_n1, count, 100, 100, 0);
      chunked_bytes = got_bytes;
      run_chunks(log_n1, count, 50 + $urandom_range(50), 40 + $urandom_range(60), 6);
      check(got_bytes == chunked_bytes, $sformatf("case %0d: stalled chunked run differs", cases));
      run_chunks(log_n1 + log_count, 1, 100, 100, 0);
      check(got_bytes == chunked_bytes, $sformatf(
            "case %0d: the single run differs from the chunked one", cases));
      cases++;
    end
    $fclose(fd);
    check(cases != 0, $sformatf("no cases in %s", path));
    $display("crr: %0d cases of %s run in chunks and whole", cases, path);
  endtask

  // Stimulus
  initial begin
    string vectors;
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    void'($value$plusargs("read_extra=%d", read_extra));
    void'($value$plusargs("read_jitter=%d", read_jitter));
    $display("crr: reads take %0d more cycles and up to %0d of jitter", read_extra, read_jitter);
    rst_n      = 1'b0;
    start      = 1'b0;
    digit_bits = '0;
    log_n      = '0;
    out_bytes  = '0;
    chain      = 1'b0;
    more       = 1'b0;
    abort      = 1'b0;
    discarding = 1'b0;
    repeat (3) @(posedge clk);

    // First job in the cycle that reset is released
    run_case(ModeProduct, 26, 12, 100, 100, 1'b1);

    // Full speed
    run_case(ModeProduct, 26, 12, 100, 100);
    run_case(ModeProduct, 20, 12, 100, 100);
    run_case(ModeProduct, 28, 8, 100, 100);

    // Every digit width with stalls on both sides
    for (int unsigned bits = MinDigitBits; bits <= MaxDigitBits; bits++) begin
      run_case(ModeProduct, bits, 8, 40 + $urandom_range(60), 30 + $urandom_range(70));
      run_case(ModeExact, bits, 8, 100, 50 + $urandom_range(50));
      run_case(ModeShort, bits, 8, 80, 80);
      run_case(ModeMaxLegal, bits, 8, 100, 70);
      run_case(ModeCarryChain, bits, 8, 100, 100);
      run_case(ModeRandom, bits, 8, 90, 90);
      run_case(ModeModulus, bits, 8, 100, 60);
    end

    // Large transforms
    run_case(ModeProduct, 8, 12, 70, 50);
    run_case(ModeExact, 17, 12, 100, 20);
    run_case(ModeShort, 23, 12, 60, 100);
    run_case(ModeMaxLegal, 26, 12, 100, 100);
    run_case(ModeModulus, 26, 12, 100, 100);
    run_case(ModeCarryChain, 11, 12, 100, 90);

    // Aborts at every point of a job, each followed by a whole job
    for (int unsigned run_cycles = 0; run_cycles < 40; run_cycles += 3) begin
      run_abort(20 + run_cycles % 9, 8, run_cycles);
      run_case(ModeProduct, 27, 8, 100, 100);
    end
    run_abort(26, 12, 150);
    run_case(ModeMaxLegal, 26, 12, 100, 70);

    // Products in chunks, against Python's integers
    if ($value$plusargs("chunk_vectors=%s", vectors)) begin
      run_vectors(vectors);
    end else begin
      check(1'b0, "no chunk_vectors file given");
    end

    // Chunks at every digit width, with stalls, and aborts in a later chunk
    for (int unsigned bits = MinDigitBits; bits <= MaxDigitBits; bits++) begin
      make_case(ModeCarryChain, bits, 2 << 8);
      run_chunks(8, 2, 100, 100, 0);
      make_case(ModeRandom, bits, 4 << 8);
      run_chunks(8, 4, 70, 70, 3);
    end
    for (int unsigned run_cycles = 0; run_cycles < 30; run_cycles += 5) begin
      run_chunks_abort(20 + run_cycles % 7, 8, 4, 1 + run_cycles % 3, run_cycles);
      make_case(ModeModulus, 25, 4 << 8);
      run_chunks(8, 4, 100, 100, 0);
    end

    $display("crr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
