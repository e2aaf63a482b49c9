// Cover points of the top-level test plan, taken at the ports

`include "mk_assert.svh"

// The monitor keeps its tables in place within one clock edge
/* verilator lint_off BLKSEQ */
// Counters start from their declarations, as no reset reaches them
/* verilator lint_off PROCASSINIT */
// Whole beats are passed where a function reads only some bytes
/* verilator lint_off UNUSEDSIGNAL */

module mk_tb_cover
  import mk_pkg::*;
#(
    parameter int unsigned NumDatapaths = 2,
    parameter int unsigned MaxLogN = 16,
    parameter int unsigned AddrWidth = 48,
    parameter int unsigned IdWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [AxilAddrWidth-1:0] axil_awaddr_i,
    input logic                     axil_awvalid_i,
    input logic                     axil_awready_i,
    input logic [AxilDataWidth-1:0] axil_wdata_i,
    input logic                     axil_wvalid_i,
    input logic                     axil_wready_i,
    input logic                     axil_bvalid_i,
    input logic                     axil_bready_i,
    input logic                     axil_arvalid_i,
    input logic                     axil_arready_i,
    input logic                     axil_rvalid_i,
    input logic                     axil_rready_i,

    input logic [     IdWidth-1:0] awid_i,
    input logic [   AddrWidth-1:0] awaddr_i,
    input logic                    awvalid_i,
    input logic                    awready_i,
    input logic [AxiDataWidth-1:0] wdata_i,
    input logic [AxiStrbWidth-1:0] wstrb_i,
    input logic                    wlast_i,
    input logic                    wvalid_i,
    input logic                    wready_i,
    input logic [     IdWidth-1:0] bid_i,
    input logic [             1:0] bresp_i,
    input logic                    bvalid_i,
    input logic                    bready_i,
    input logic [     IdWidth-1:0] arid_i,
    input logic                    arvalid_i,
    input logic                    arready_i,
    input logic [     IdWidth-1:0] rid_i,
    input logic [AxiDataWidth-1:0] rdata_i,
    input logic [             1:0] rresp_i,
    input logic                    rlast_i,
    input logic                    rvalid_i,
    input logic                    rready_i,

    // From the memory model and the sequencer's compute state
    input int   reads_outstanding_i,
    input int   writes_outstanding_i,
    input logic comp_active_i
);

  typedef struct {
    logic [7:0]  opcode;
    logic [7:0]  log_n;
    logic [31:0] tag;
    logic [63:0] a_addr;
    logic [63:0] b_addr;
    logic [63:0] r_addr;
    logic [31:0] a_len;
    logic [31:0] b_len;
    bit          computed;
  } job_t;

  typedef enum int {
    PhaseFetch,
    PhaseLoad,
    PhaseForward,
    PhaseInverse,
    PhaseStore,
    PhaseRecord
  } phase_e;

  typedef enum int {
    TrafficDescriptor,
    TrafficOperand,
    TrafficResult,
    TrafficRecord
  } traffic_e;

  typedef enum int {
    RangeOperand,
    RangeResult
  } range_e;

  // Sampled values
  logic [7:0] job_opcode;
  logic [7:0] job_log_n;
  int unsigned job_size_step;
  logic [7:0] record_status;
  int unsigned record_queue;
  int unsigned weight;
  phase_e abort_phase;
  int unsigned ecc_spm;
  bit ecc_double;
  range_e range_kind;
  bit range_crosses;
  bit range_start;
  bit range_end;
  traffic_e error_traffic;
  logic [1:0] error_resp;

  covergroup cg_job;
    cp_type: coverpoint job_opcode {
      bins int_mul = {OpIntMul};
      bins poly_cyclic = {OpPolyCyclic};
      bins poly_negacyclic = {OpPolyNegacyclic};
      bins ntt_fwd = {OpNttForward};
      bins ntt_inv = {OpNttInverse};
    }
    cp_n: coverpoint job_log_n {
      bins n256 = {8};
      bins n512 = {9};
      bins n1024 = {10};
      bins n2048 = {11};
      bins n4096 = {12};
      bins n8192 = {13};
      bins n16384 = {14};
      bins n32768 = {15};
      bins n65536 = {16};
    }
    cp_radix: coverpoint job_log_n[1:0] {
      bins radix16 = {0}; bins radix2 = {1}; bins radix4 = {2}; bins radix8 = {3};
    }
    x_type_n: cross cp_type, cp_n;
    x_type_radix: cross cp_type, cp_radix;
  endgroup

  // Large jobs by their size past the largest transform on chip
  covergroup cg_large;
    cp_type: coverpoint job_opcode {
      bins int_mul = {OpIntMul};
      bins poly_cyclic = {OpPolyCyclic};
      bins poly_negacyclic = {OpPolyNegacyclic};
      bins ntt_fwd = {OpNttForward};
      bins ntt_inv = {OpNttInverse};
    }
    cp_size: coverpoint job_size_step {bins twice_n1 = {1}; bins four_n1 = {2};}
    x_type_size: cross cp_type, cp_size;
  endgroup

  covergroup cg_status;
    cp_status: coverpoint record_status {
      bins ok = {StOk};
      bins bad_opcode = {StBadOpcode};
      bins bad_size = {StBadSize};
      bins bad_digit = {StBadDigit};
      bins bad_length = {StBadLength};
      bins bad_align = {StBadAlign};
      bins bad_reserved = {StBadReserved};
      bins unsupported = {StUnsupported};
      bins desc_error = {StDescError};
      bins noncanonical = {StNoncanonical};
      bins read_error = {StReadError};
      bins ecc_error = {StEccError};
      bins write_error = {StWriteError};
      bins aborted = {StAborted};
    }
  endgroup

  covergroup cg_queue;
    cp_queue: coverpoint record_queue {bins q0 = {0}; bins q1 = {1}; bins q2 = {2}; bins q3 = {3};}
  endgroup

  covergroup cg_weight;
    cp_weight: coverpoint weight {
      bins w1 = {1};
      bins w2 = {2};
      bins w3 = {3};
      bins w4 = {4};
      bins w5 = {5};
      bins w6 = {6};
      bins w7 = {7};
      bins w8 = {8};
      bins w9 = {9};
      bins w10 = {10};
      bins w11 = {11};
      bins w12 = {12};
      bins w13 = {13};
      bins w14 = {14};
      bins w15 = {15};
      bins w16 = {16};
    }
  endgroup

  covergroup cg_abort;
    cp_phase: coverpoint abort_phase {
      bins fetch = {PhaseFetch};
      bins load = {PhaseLoad};
      bins forward = {PhaseForward};
      bins inverse = {PhaseInverse};
      bins store = {PhaseStore};
      bins record = {PhaseRecord};
    }
  endgroup

  covergroup cg_ecc;
    cp_spm: coverpoint ecc_spm {bins spm0 = {0}; bins spm1 = {1};}
    cp_kind: coverpoint ecc_double {bins single = {0}; bins double = {1};}
    x_spm_kind: cross cp_spm, cp_kind;
  endgroup

  covergroup cg_range;
    cp_kind: coverpoint range_kind {bins operand = {RangeOperand}; bins result = {RangeResult};}
    cp_crosses: coverpoint range_crosses {bins crosses_4k = {1};}
    cp_start: coverpoint range_start {bins unaligned_start = {1};}
    cp_end: coverpoint range_end {bins unaligned_end = {1};}
    x_kind_crosses: cross cp_kind, cp_crosses;
    x_kind_start: cross cp_kind, cp_start;
    x_kind_end: cross cp_kind, cp_end;
  endgroup

  covergroup cg_bus_error;
    cp_traffic: coverpoint error_traffic {
      bins descriptor = {TrafficDescriptor};
      bins operand = {TrafficOperand};
      bins result = {TrafficResult};
      bins record = {TrafficRecord};
    }
    cp_resp: coverpoint error_resp {bins slverr = {AxiRespSlvErr}; bins decerr = {AxiRespDecErr};}
    x_traffic_resp: cross cp_traffic, cp_resp;
  endgroup

  // Backpressure is the ready of the receiving side low under a valid. B and R
  // have no bins, because the engine keeps bready and rready high out of reset
  // (every read has its slot reserved at issue), so no test could hit them.
  covergroup cg_bus @(posedge clk_i);
    cp_aw: coverpoint rst_ni && awvalid_i && !awready_i {bins backpressure = {1};}
    cp_w: coverpoint rst_ni && wvalid_i && !wready_i {bins backpressure = {1};}
    cp_ar: coverpoint rst_ni && arvalid_i && !arready_i {bins backpressure = {1};}
    cp_lite_aw: coverpoint rst_ni && axil_awvalid_i && !axil_awready_i {bins backpressure = {1};}
    cp_lite_w: coverpoint rst_ni && axil_wvalid_i && !axil_wready_i {bins backpressure = {1};}
    cp_lite_b: coverpoint rst_ni && axil_bvalid_i && !axil_bready_i {bins backpressure = {1};}
    cp_lite_ar: coverpoint rst_ni && axil_arvalid_i && !axil_arready_i {bins backpressure = {1};}
    cp_lite_r: coverpoint rst_ni && axil_rvalid_i && !axil_rready_i {bins backpressure = {1};}
    cp_reads: coverpoint rst_ni && reads_outstanding_i >= 32 {bins reads_32 = {1};}
    cp_writes: coverpoint rst_ni && writes_outstanding_i >= 16 {bins writes_16 = {1};}
  endgroup

  cg_job job_cover = new;
  cg_large large_cover = new;
  cg_status status_cover = new;
  cg_queue queue_cover = new;
  cg_weight weight_cover = new;
  cg_abort abort_cover = new;
  cg_ecc ecc_cover = new;
  cg_range range_cover = new;
  cg_bus_error bus_error_cover = new;
  cg_bus bus_cover = new;

  // Shadow of the ring registers, from the register writes
  logic [63:0] cq_base[NumQueues];
  logic [3:0] cq_size[NumQueues];
  logic [AxilAddrWidth-1:0] lite_addr;
  logic [AxilDataWidth-1:0] lite_data;

  // Jobs whose descriptor has arrived and whose record is not yet written
  job_t jobs[$];
  job_t comp_job;
  bit comp_valid = 1'b0;
  logic comp_active_q = 1'b0;
  longint unsigned comp_cycles = 0;

  // Traffic in flight, by ID
  int descriptor_reads = 0;
  int operand_reads = 0;
  int result_writes = 0;
  int record_writes = 0;
  logic [IdWidth-1:0] write_ids[$];
  logic [AddrWidth-1:0] write_addrs[$];

  function automatic logic [63:0] bytes_at(input logic [AxiDataWidth-1:0] data, input int first,
                                           input int count);
    logic [63:0] value = '0;
    for (int i = 0; i < count; i++) value[8*i+:8] = data[8*(first+i)+:8];
    return value;
  endfunction

  function automatic void sample_range(input range_e kind, input logic [63:0] addr,
                                       input logic [63:0] length);
    logic [63:0] last;
    if (length == 0) return;
    last = addr + length - 1;
    range_kind = kind;
    range_crosses = addr[63:12] != last[63:12];
    range_start = addr[5:0] != 6'd0;
    range_end = last[5:0] != 6'h3F;
    range_cover.sample();
  endfunction

  // Ranges of a job that ran to the end
  function automatic void sample_job(input job_t job);
    logic [63:0] result_len;
    job_opcode = job.opcode;
    job_log_n  = job.log_n;
    job_cover.sample();
    if (job.log_n > 8'(MaxLogN)) begin
      job_size_step = int'(job.log_n) - MaxLogN;
      large_cover.sample();
    end
    sample_range(RangeOperand, job.a_addr, 64'(job.a_len));
    if (job.opcode != OpNttForward && job.opcode != OpNttInverse) begin
      sample_range(RangeOperand, job.b_addr, 64'(job.b_len));
    end
    result_len = job.opcode == OpIntMul ? 64'(job.a_len) + 64'(job.b_len) : 64'(8) << job.log_n;
    sample_range(RangeResult, job.r_addr, result_len);
  endfunction

  // Forward phase length of the schedule, twice as long for the products of
  // the one-datapath build
  function automatic longint unsigned forward_cycles(input job_t job);
    longint unsigned stages;
    stages = (longint'(job.log_n) + 3) / 4;
    if (NumDatapaths == 1 && job.opcode <= OpPolyNegacyclic) stages *= 2;
    return stages * ((longint'(1) << job.log_n) / 16 + 48);
  endfunction

  function automatic void sample_abort();
    if (record_writes > 0) begin
      abort_phase = PhaseRecord;
      abort_cover.sample();
    end
    if (result_writes > 0) begin
      abort_phase = PhaseStore;
      abort_cover.sample();
    end
    if (comp_active_i && comp_valid) begin
      abort_phase = comp_job.opcode <= OpPolyNegacyclic && comp_cycles >= forward_cycles(comp_job) ?
          PhaseInverse : PhaseForward;
      abort_cover.sample();
    end
    if (operand_reads > 0) begin
      abort_phase = PhaseLoad;
      abort_cover.sample();
    end
    if (descriptor_reads > 0) begin
      abort_phase = PhaseFetch;
      abort_cover.sample();
    end
  endfunction

  // Register writes, taken at the response
  function automatic void register_write(input logic [AxilAddrWidth-1:0] addr,
                                         input logic [AxilDataWidth-1:0] data);
    int unsigned queue;
    if (addr < QueueBase || addr >= QueueBase + (NumQueues << QueueStrideLog2)) return;
    queue = int'((addr - QueueBase) >> QueueStrideLog2);
    case (addr[QueueStrideLog2-1:0] & 6'h3C)
      QregCqBaseLo: cq_base[queue][31:0] = {data[31:4], 4'd0};
      QregCqBaseHi: cq_base[queue][63:32] = data;
      QregCqSize: cq_size[queue] = data[3:0];
      QregControl:
      if (data[0]) begin
        weight = int'(data[11:8]) + 1;
        weight_cover.sample();
      end
      QregAbort: if (data[0]) sample_abort();
      default: ;
    endcase
  endfunction

  function automatic void record_written(input logic [AddrWidth-1:0] addr,
                                         input logic [AxiDataWidth-1:0] data,
                                         input logic [AxiStrbWidth-1:0] strb);
    int first = 0;
    logic [63:0] record_addr;
    logic [31:0] tag;
    while (first < AxiStrbWidth && !strb[first]) first++;
    if (first >= AxiStrbWidth) return;
    tag = 32'(bytes_at(data, first, 4));
    record_status = 8'(bytes_at(data, first + 6, 1));
    status_cover.sample();
    record_addr = 64'(addr) + 64'(first);
    for (int q = 0; q < NumQueues; q++) begin
      if (record_addr >= cq_base[q] && record_addr < cq_base[q] + (64'(CplBytes) << cq_size[q])) begin
        record_queue = q;
        queue_cover.sample();
        break;
      end
    end
    for (int i = 0; i < jobs.size(); i++) begin
      if (jobs[i].tag == tag) begin
        if (record_status == StOk) sample_job(jobs[i]);
        jobs.delete(i);
        break;
      end
    end
  endfunction

  function automatic void descriptor_arrived(input logic [AxiDataWidth-1:0] data);
    job_t job;
    job.opcode = 8'(bytes_at(data, 0, 1));
    job.log_n = 8'(bytes_at(data, 2, 1));
    job.tag = 32'(bytes_at(data, 4, 4));
    job.a_addr = bytes_at(data, 8, 8);
    job.b_addr = bytes_at(data, 16, 8);
    job.r_addr = bytes_at(data, 24, 8);
    job.a_len = 32'(bytes_at(data, 32, 4));
    job.b_len = 32'(bytes_at(data, 36, 4));
    job.computed = 1'b0;
    jobs.push_back(job);
  endfunction

  // Backdoor bit flips of the testbench
  function automatic void ecc_injected(input int unsigned spm, input bit two_bits);
    ecc_spm = spm;
    ecc_double = two_bits;
    ecc_cover.sample();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs.delete();
      write_ids.delete();
      write_addrs.delete();
      descriptor_reads = 0;
      operand_reads = 0;
      result_writes = 0;
      record_writes = 0;
      comp_valid = 1'b0;
      comp_active_q <= 1'b0;
      comp_cycles = 0;
    end else begin
      // Register writes
      if (axil_awvalid_i && axil_awready_i) lite_addr = axil_awaddr_i;
      if (axil_wvalid_i && axil_wready_i) lite_data = axil_wdata_i;
      if (axil_bvalid_i && axil_bready_i) register_write(lite_addr, lite_data);

      // Reads
      if (arvalid_i && arready_i) begin
        if (arid_i == IdWidth'(RdIdRing)) descriptor_reads++;
        else operand_reads++;
      end
      if (rvalid_i && rready_i) begin
        if (rresp_i != AxiRespOkay) begin
          error_traffic = rid_i == IdWidth'(RdIdRing) ? TrafficDescriptor : TrafficOperand;
          error_resp = rresp_i;
          bus_error_cover.sample();
        end
        if (rid_i == IdWidth'(RdIdRing) && rresp_i == AxiRespOkay) descriptor_arrived(rdata_i);
        if (rlast_i) begin
          if (rid_i == IdWidth'(RdIdRing)) descriptor_reads--;
          else operand_reads--;
        end
      end

      // Writes
      if (awvalid_i && awready_i) begin
        write_ids.push_back(awid_i);
        write_addrs.push_back(awaddr_i);
        if (awid_i == IdWidth'(WrIdCompletion)) record_writes++;
        else result_writes++;
      end
      if (wvalid_i && wready_i && write_ids.size() > 0) begin
        if (write_ids[0] == IdWidth'(WrIdCompletion))
          record_written(write_addrs[0], wdata_i, wstrb_i);
        if (wlast_i) begin
          void'(write_ids.pop_front());
          void'(write_addrs.pop_front());
        end
      end
      if (bvalid_i && bready_i) begin
        if (bresp_i != AxiRespOkay) begin
          error_traffic = bid_i == IdWidth'(WrIdCompletion) ? TrafficRecord : TrafficResult;
          error_resp = bresp_i;
          bus_error_cover.sample();
        end
        if (bid_i == IdWidth'(WrIdCompletion)) record_writes--;
        else result_writes--;
      end

      // Compute phases, one job at a time in acceptance order. A large job
      // runs several compute phases of its own and stays first in order until
      // its record, so the phases meanwhile are given to no job.
      comp_active_q <= comp_active_i;
      if (comp_active_i && !comp_active_q) begin
        comp_valid  = 1'b0;
        comp_cycles = 0;
        for (int i = 0; i < jobs.size(); i++) begin
          if (!jobs[i].computed && jobs[i].log_n > 8'(MaxLogN)) break;
          if (!jobs[i].computed) begin
            jobs[i].computed = 1'b1;
            comp_job = jobs[i];
            comp_valid = 1'b1;
            break;
          end
        end
      end
      if (comp_active_i) comp_cycles++;
    end
  end

endmodule
