// Bound on new bursts of stopped jobs after an abort, a read error or a write error

// The log is updated in place within one clock edge
/* verilator lint_off BLKSEQ */
// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
// Commands pass 64-bit words, and only the error bit of a response counts
/* verilator lint_off UNUSEDSIGNAL */

module mk_tb_stop_check
  import mk_pkg::*;
#(
    parameter int unsigned AddrWidth = 48,
    parameter int unsigned IdWidth   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic axil_bvalid_i,
    input logic axil_bready_i,

    input logic [  IdWidth-1:0] awid_i,
    input logic [AddrWidth-1:0] awaddr_i,
    input logic                 awvalid_i,
    input logic                 awready_i,

    input logic [IdWidth-1:0] bid_i,
    input logic [        1:0] bresp_i,
    input logic               bvalid_i,
    input logic               bready_i,

    input logic [  IdWidth-1:0] arid_i,
    input logic [AddrWidth-1:0] araddr_i,
    input logic                 arvalid_i,
    input logic                 arready_i,

    input logic [IdWidth-1:0] rid_i,
    input logic [        1:0] rresp_i,
    input logic               rlast_i,
    input logic               rvalid_i,
    input logic               rready_i
);

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned MaxReads = 32;
  // Latest start after a reference
  localparam longint StopCycles = 8;

  // Modes of check(), as bits of its mask
  localparam int unsigned ModeAbort = 0;
  localparam int unsigned ModeReadError = 1;
  localparam int unsigned ModeWriteError = 2;

  // Lines of one job's operand, scratch area or result. A load is a
  // stream of reads that the late-read allowance counts on its own.
  typedef struct {
    logic [63:0] lo;
    logic [63:0] hi;
    bit          read;
    bit          write;
    int          job;
    int          load;
  } range_t;

  typedef struct {
    longint rise;
    longint busy_before;
    logic [63:0] addr;
    int job;
    int load;
    longint error;
    longint error_busy;
    longint last;
    longint last_busy;
  } burst_t;

  range_t ranges[$];
  burst_t reads[$];
  burst_t writes[$];
  int read_of[longint];
  int write_of[longint];
  longint read_serials[NumIds][$];
  longint write_serials[NumIds][$];
  longint read_serial = 0;
  longint write_serial = 0;
  bit logging = 1'b0;

  longint cycle = 0;
  longint busy_total = 0;
  int reads_open = 0;
  bit ar_held = 1'b0;
  bit aw_held = 1'b0;
  int ar_current = -1;
  int aw_current = -1;
  bit abort_armed = 1'b0;
  longint abort_cycle = -1;
  longint abort_busy = 0;

  // Test-wide figures by mode, each the latest start after its reference
  int mode_now = ModeAbort;
  longint worst_read[3] = '{-1000, -1000, -1000};
  longint worst_write[3] = '{-1000, -1000, -1000};
  int late_reads[3] = '{0, 0, 0};
  int checked[3] = '{0, 0, 0};
  int errors = 0;

  function automatic void fail(input string message);
    $display("ERROR: stop check: %s (time %0t)", message, $time);
    errors++;
  endfunction

  function automatic void clear();
    ranges.delete();
    reads.delete();
    writes.delete();
    read_of.delete();
    write_of.delete();
    ar_current = -1;
    aw_current = -1;
    abort_cycle = -1;
    abort_armed = 1'b0;
    logging = 1'b1;
  endfunction

  function automatic void add_range(input logic [63:0] addr, input logic [63:0] length,
                                    input logic [63:0] flags, input logic [63:0] job,
                                    input logic [63:0] load);
    ranges.push_back('{lo: addr, hi: addr + length, read: flags[0], write: flags[1],
                     job: int'(job), load: int'(load)});
  endfunction

  // Register accesses go one at a time, so the next B handshake is that of
  // the ABORT write that follows
  function automatic void arm_abort();
    abort_armed = 1'b1;
    abort_cycle = -1;
  endfunction

  function automatic int range_of(input logic [63:0] addr, input bit write);
    foreach (ranges[i]) begin
      if ((write ? ranges[i].write : ranges[i].read) && addr >= ranges[i].lo && addr < ranges[i].hi)
        return i;
    end
    return -1;
  endfunction

  function automatic burst_t new_burst(input logic [63:0] addr, input int index);
    burst_t burst;
    burst.rise = cycle;
    burst.busy_before = busy_total;
    burst.addr = addr;
    burst.job = ranges[index].job;
    burst.load = ranges[index].load;
    burst.error = -1;
    burst.error_busy = 0;
    burst.last = -1;
    burst.last_busy = 0;
    return burst;
  endfunction

  // The AR channel waits in this cycle: a read held without ARREADY, a
  // descriptor read, or 32 reads outstanding
  function automatic bit ar_busy();
    return arvalid_i && (!arready_i || arid_i == IdWidth'(RdIdRing)) || reads_open >= MaxReads;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open = 0;
      ar_held = 1'b0;
      aw_held = 1'b0;
      ar_current = -1;
      aw_current = -1;
      for (int id = 0; id < NumIds; id++) begin
        read_serials[id].delete();
        write_serials[id].delete();
      end
    end else begin
      bit busy;
      busy = ar_busy();
      if (axil_bvalid_i && axil_bready_i && abort_armed) begin
        abort_cycle = cycle;
        abort_busy  = busy_total + longint'(busy);
        abort_armed = 1'b0;
      end

      // Burst starts, from the first cycle of each valid
      if (arvalid_i && !ar_held) begin
        int index;
        index = logging ? range_of(64'(araddr_i), 1'b0) : -1;
        ar_current = -1;
        if (index >= 0) begin
          reads.push_back(new_burst(64'(araddr_i), index));
          ar_current = reads.size() - 1;
        end
      end
      if (awvalid_i && !aw_held) begin
        int index;
        index = logging ? range_of(64'(awaddr_i), 1'b1) : -1;
        aw_current = -1;
        if (index >= 0) begin
          writes.push_back(new_burst(64'(awaddr_i), index));
          aw_current = writes.size() - 1;
        end
      end

      // Handshakes, and responses paired by ID in order
      if (arvalid_i && arready_i) begin
        read_serial++;
        read_serials[arid_i].push_back(read_serial);
        if (ar_current >= 0) read_of[read_serial] = ar_current;
        ar_current = -1;
      end
      if (awvalid_i && awready_i) begin
        write_serial++;
        write_serials[awid_i].push_back(write_serial);
        if (aw_current >= 0) write_of[write_serial] = aw_current;
        aw_current = -1;
      end
      if (rvalid_i && rready_i && read_serials[rid_i].size() > 0) begin
        longint serial;
        serial = read_serials[rid_i][0];
        if (read_of.exists(serial)) begin
          int index;
          index = read_of[serial];
          if (rresp_i[1] && reads[index].error < 0) begin
            reads[index].error = cycle;
            reads[index].error_busy = busy_total + longint'(busy);
          end
          if (rlast_i) begin
            reads[index].last = cycle;
            reads[index].last_busy = busy_total + longint'(busy);
          end
        end
        if (rlast_i) void'(read_serials[rid_i].pop_front());
      end
      if (bvalid_i && bready_i && write_serials[bid_i].size() > 0) begin
        longint serial;
        serial = write_serials[bid_i].pop_front();
        if (write_of.exists(serial) && bresp_i[1] && writes[write_of[serial]].error < 0) begin
          writes[write_of[serial]].error = cycle;
        end
      end

      reads_open += int'(arvalid_i && arready_i) - int'(rvalid_i && rready_i && rlast_i);
      ar_held = arvalid_i && !arready_i;
      aw_held = awvalid_i && !awready_i;
      busy_total += longint'(busy);
      cycle++;
    end
  end

  // Reads of one job that start after the reference. Past StopCycles a read
  // passes only where the AR channel was busy for the extra cycles, and only
  // one such read per load.
  function automatic void check_reads(input string what, input int job, input int load,
                                      input bit other_loads, input longint reference,
                                      input longint reference_busy);
    int late[int];
    foreach (reads[i]) begin
      longint after;
      if (reads[i].job != job || (other_loads ? reads[i].load == load : reads[i].load != load))
        continue;
      after = reads[i].rise - reference;
      if (after > worst_read[mode_now]) worst_read[mode_now] = after;
      if (after <= StopCycles) continue;
      if (after - StopCycles > reads[i].busy_before - reference_busy) begin
        fail($sformatf(
             "read at %h of job %0d started %0d cycles after %s, with the AR channel busy for %0d",
             reads[i].addr,
             job,
             after,
             what,
             reads[i].busy_before - reference_busy
             ));
      end else if (late.exists(reads[i].load)) begin
        fail($sformatf(
             "second late read at %h of job %0d load %0d, %0d cycles after %s",
             reads[i].addr,
             job,
             reads[i].load,
             after,
             what
             ));
      end else begin
        late[reads[i].load] = 1;
        late_reads[mode_now]++;
        $display("stop check: late read at %h of job %0d, %0d cycles after %s, AR busy for %0d",
                 reads[i].addr, job, after, what, reads[i].busy_before - reference_busy);
      end
    end
  endfunction

  function automatic void check_writes(input string what, input int job, input bit every_job,
                                       input longint reference);
    foreach (writes[i]) begin
      longint after;
      if (!every_job && writes[i].job != job) continue;
      after = writes[i].rise - reference;
      if (after > worst_write[mode_now]) worst_write[mode_now] = after;
      if (after > StopCycles) begin
        fail($sformatf(
             "write at %h of job %0d started %0d cycles after %s",
             writes[i].addr,
             writes[i].job,
             after,
             what
             ));
      end
    end
  endfunction

  // The read error of a job: the first error beat, and the last R beat of
  // the reads of the load that got it
  function automatic void check_read_error(input int job);
    int failing;
    longint first, first_busy, last, last_busy;
    failing = -1;
    first   = -1;
    foreach (reads[i]) begin
      if (reads[i].job == job && reads[i].error >= 0 && (first < 0 || reads[i].error < first)) begin
        first = reads[i].error;
        first_busy = reads[i].error_busy;
        failing = reads[i].load;
      end
    end
    if (first < 0) return;
    checked[mode_now]++;
    check_reads("its read error", job, failing, 1'b0, first, first_busy);
    last = first;
    last_busy = first_busy;
    foreach (reads[i]) begin
      if (reads[i].job != job || reads[i].load != failing) continue;
      if (reads[i].last < 0) begin
        fail($sformatf("read at %h of job %0d has no last beat", reads[i].addr, job));
      end else if (reads[i].last > last) begin
        last = reads[i].last;
        last_busy = reads[i].last_busy;
      end
    end
    check_reads("the failing load's last beat", job, failing, 1'b1, last, last_busy);
  endfunction

  function automatic void check_write_error(input int job);
    longint first;
    first = -1;
    foreach (writes[i]) begin
      if (writes[i].job == job && writes[i].error >= 0 && (first < 0 || writes[i].error < first))
        first = writes[i].error;
    end
    if (first < 0) return;
    checked[mode_now]++;
    check_writes("its write error", job, 1'b0, first);
  endfunction

  // Checks the log for each mode of the mask and stops logging
  function automatic void check(input logic [63:0] modes, input string test_name);
    int jobs[int];
    int errors_before;
    errors_before = errors;
    logging = 1'b0;
    foreach (ranges[i]) jobs[ranges[i].job] = 1;
    if (modes == 0 || modes >> 3 != 0) fail($sformatf("unknown modes %b", modes));
    if (modes[ModeAbort]) begin
      mode_now = ModeAbort;
      if (abort_cycle < 0) begin
        fail("no ABORT write marked");
      end else begin
        checked[ModeAbort]++;
        foreach (jobs[job]) check_reads("the abort", job, -1, 1'b1, abort_cycle, abort_busy);
        check_writes("the abort", 0, 1'b1, abort_cycle);
      end
    end
    if (modes[ModeReadError]) begin
      mode_now = ModeReadError;
      foreach (jobs[job]) check_read_error(job);
    end
    if (modes[ModeWriteError]) begin
      mode_now = ModeWriteError;
      foreach (jobs[job]) check_write_error(job);
    end
    abort_cycle = -1;
    if (errors != errors_before) begin
      $display("%s: stop check failed, %0d reads and %0d writes logged", test_name, reads.size(),
               writes.size());
    end
  endfunction

  function automatic string figure(input longint cycles);
    return cycles < -999 ? "none" : $sformatf("%0d", cycles);
  endfunction

  function automatic void summary(input string test_name);
    string names[3] = '{"abort", "read error", "write error"};
    for (int mode = 0; mode < 3; mode++) begin
      string reads_figure, writes_figure;
      if (checked[mode] == 0) continue;
      reads_figure  = figure(worst_read[mode]);
      writes_figure = figure(worst_write[mode]);
      $display(
          "%s: stop check after %0d of %s: latest read start %s, write start %s, %0d late reads",
          test_name, checked[mode], names[mode], reads_figure, writes_figure, late_reads[mode]);
    end
  endfunction

endmodule
