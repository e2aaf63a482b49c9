// Sequencer model of the mk_fstep proof harness

`include "mk_assert.svh"

// It keeps the items in issue order and offers the oldest one's record in
// any cycle, with any status and a corrected count of 0 to 3. An offer
// holds until taken with its count, and only an abort may turn its status
// from OK to ABORTED, as in the sequencer. ABORTED needs an abort of the
// item's queue at some time while it was held.
module fv_fstep_seq
  import mk_pkg::*;
  import fv_fstep_pkg::*;
#(
    // One offers the oldest record at the latest FairWait cycles after it
    // came to the front, and Directed offers it at once
    parameter bit Fair = 1'b0,
    parameter int unsigned FairWait = 2,
    parameter bit Directed = 1'b0,
    localparam int unsigned PtrWidth = JobIdxWidth,
    localparam int unsigned CountWidth = JobIdxWidth + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       step_valid_i,
    input  step_job_t                  step_i,
    input  logic      [ NumQueues-1:0] seq_abort_i,
    // Free choices
    input  logic                       offer_i,
    input  logic      [           3:0] status_i,
    input  logic      [           1:0] ecc_i,
    // Records
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output job_done_t                  done_o,
    // The items held, for the checks
    output logic                       take_o,
    output seq_item_t                  head_o,
    output logic      [           1:0] ecc_o,
    output logic      [CountWidth-1:0] count_o,
    output logic      [  JobSlots-1:0] item_valid_o,
    output id_t       [  JobSlots-1:0] item_id_o
);

  localparam int unsigned WaitWidth = $clog2(FairWait + 2);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  seq_item_t [JobSlots-1:0] item_q;
  ptr_t rd_q;
  ptr_t wr_q;
  count_t count_q;
  seq_item_t head;
  seq_item_t item_new;
  logic held_q;
  logic forced;
  logic [WaitWidth-1:0] wait_q;

  assign head = item_q[rd_q];
  assign forced = Fair && (32'(wait_q) >= FairWait);
  assign done_valid_o = (count_q != '0) && (offer_i || forced || held_q || Directed);
  assign take_o = done_valid_o && done_ready_i;

  // Status and count of the offer
  status_e held_status_q;
  logic [1:0] held_ecc_q;
  logic may_abort;
  status_e status;
  status_e pick_status;

  assign may_abort = head.abort_seen || seq_abort_i[head.queue];

  always_comb begin
    if (status_i > 4'(StAborted)) begin
      pick_status = StOk;
    end else if ((status_i == 4'(StAborted)) && !may_abort) begin
      pick_status = StOk;
    end else begin
      pick_status = status_e'(status_i);
    end
    status = pick_status;
    ecc_o  = ecc_i;
    if (held_q) begin
      ecc_o  = held_ecc_q;
      status = held_status_q;
      if ((held_status_q == StOk) && (status_i == 4'(StAborted)) && may_abort) begin
        status = StAborted;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_status_q <= StOk;
      held_ecc_q <= '0;
    end else begin
      held_q <= done_valid_o && !done_ready_i;
      held_status_q <= status;
      held_ecc_q <= ecc_o;
    end
  end

  always_comb begin
    done_o           = '0;
    done_o.queue     = head.queue;
    done_o.sq_index  = head.sq_index;
    done_o.tag       = head.tag;
    done_o.irq       = head.irq;
    done_o.status    = status;
    done_o.ecc_count = EccCountWidth'(ecc_o);
  end

  // Items in issue order
  always_comb begin
    item_new = '{
        id: id_t'(step_i.job.sq_index),
        plain: !step_i.step.internal,
        queue: step_i.job.queue,
        sq_index: step_i.job.sq_index,
        tag: step_i.job.desc.tag,
        irq: step_i.job.desc.flags[DescFlagIrq],
        abort_seen: seq_abort_i[step_i.job.queue]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q  <= '0;
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      for (int i = 0; i < JobSlots; i++) begin
        if (seq_abort_i[item_q[i].queue]) begin
          item_q[i].abort_seen <= 1'b1;
        end
      end
      if (step_valid_i) begin
        item_q[wr_q] <= item_new;
        wr_q <= wr_q + 1'b1;
      end
      if (take_o) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + count_t'(step_valid_i) - count_t'(take_o);
    end
  end

  // Fair wait of the oldest item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= ((count_q == '0) || take_o || forced) ? '0 : wait_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < JobSlots; i++) begin
      item_valid_o[i] = 32'(count_t'(ptr_t'(i) - rd_q)) < 32'(count_q);
      item_id_o[i] = item_q[i].id;
    end
  end

  assign head_o  = head;
  assign count_o = count_q;

endmodule
