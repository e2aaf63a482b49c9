Step expander
=============

The step expander ``mk_fstep`` sits between the job queues and the sequencer
and turns a large job, of N = 2^(MaxLogN+1) or 2^(MaxLogN+2) points, into the
steps of the four-step method. Every other job passes through it unchanged.
Every build places it between ``mk_jobq`` and ``mk_seq``, and it is also
linted, checked by the synthesis tool's elaboration rules and tested on its
own.

Operation
---------

Jobs from the queues enter a hold of JobSlots entries in arrival order. A job
that finds the hold empty and no large job running goes straight to the step
register, so an ordinary job reaches the sequencer one cycle after it arrives,
and its record reaches the queues one cycle after the sequencer gives it. A
job is large when its log_n lies above MaxLogN and at most MaxLogN + 2 and it
has neither a descriptor error nor an abort during its fetch. Larger sizes and
jobs without a descriptor go through as ordinary jobs, and the sequencer
reports them as it does any job.

A large job leaves the hold into the job register and passes the descriptor
checks of ``mk_seq_check`` with its ``LargeJobs`` parameter set, which admits
log_n up to MaxLogN + 2 and adds the scratch checks below. It then waits until
the sequencer holds nothing and the record register is empty, so every
earlier record has been handed over. Its steps follow one per cycle while
fewer than JobSlots items are in the sequencer. Records of steps are absorbed,
and when the last one is back the job's own record is loaded. The hold is
released again only once the queues have taken that record, so the jobs
behind a large job enter the sequencer after its record.

Checks of a large job
---------------------

The checks keep the sequencer's priority order. With ``LargeJobs`` set they
differ from the sequencer's as follows.

.. list-table::
   :header-rows: 1

   * - Status
     - Rule for a large job
   * - BAD_RESERVED
     - a nonzero scratch address is legal (it must stay zero for N ≤ 2^MaxLogN)
   * - BAD_SIZE
     - only above MaxLogN + 2
   * - BAD_DIGIT
     - b_max of the job's own size (24 at 2^17, 23 at 2^18)
   * - BAD_LENGTH
     - also when the scratch area ends past 2^AxiAddrWidth; the area is 16·N
       bytes for INT_MUL and the polynomial products and 8·N bytes for NTT jobs
   * - BAD_ALIGN
     - also when the scratch address is not a multiple of 64 (zero is legal)

A job that fails a check waits for the same barrier and then completes with
that status, issuing no step. With the parameter clear, as in the sequencer's
own instance, the module's logic is unchanged.

Steps
-----

Write S for the scratch address, R0 = S, R1 = S + 8N, and seg(R, k2) =
R + 8·N1·k2 with N1 = 2^MaxLogN. Every scratch address is S plus a multiple of
8·N1, so each address of a step takes one add of at most three bits into
the bits above the segment, and none below.

.. list-table::
   :header-rows: 1

   * - Job
     - Steps in order
   * - INT_MUL
     - CrossForward A → R0, CrossForward B → R1, StepJob POLY_CYCLIC for
       each k2, CrossInverse R0 → R1, Carry R1 → result
   * - POLY_CYCLIC, POLY_NEGACYCLIC
     - CrossForward A → R0, CrossForward B → R1, StepJob POLY_CYCLIC for
       each k2, CrossInverse R0 → result
   * - NTT_FWD
     - CrossForward x → R0, StepJob NTT_FWD for each k2, Interleave R0 →
       result
   * - NTT_INV
     - Deinterleave x → R0, StepJob NTT_INV for each k2, CrossInverse R0 →
       result

That is N2 + 4 steps for INT_MUL, N2 + 3 for the polynomial products and
N2 + 2 for NTT jobs, with N2 = 2 or 4. Each step carries the large job's queue,
ring index and tag, and a step field with ``internal`` set, its kind,
``big_log_n`` = the job's log_n, ``negacyclic`` for every step of a
POLY_NEGACYCLIC job, ``operand_b`` on the pass of B and ``last`` on the final
step. The descriptor fields of a step are these, and every other field,
the flags and the scratch address included, is zero.

.. list-table::
   :header-rows: 1

   * - Step
     - opcode, log_n
     - a_addr, a_len
     - b_addr, b_len
     - r_addr
     - digit_bits
   * - CrossForward, Deinterleave
     - the job's
     - the operand's address and length (B's for the pass of B)
     - zero
     - R0, or R1 for B
     - the job's for INT_MUL
   * - StepJob, segment k2
     - POLY_CYCLIC, NTT_FWD or NTT_INV; MaxLogN
     - seg(R0, k2), 8·N1
     - seg(R1, k2), 8·N1 for products, zero for NTT jobs
     - seg(R0, k2)
     - zero
   * - CrossInverse, Interleave
     - the job's
     - R0, 8·N
     - zero
     - R1 for INT_MUL, else the result
     - the job's for INT_MUL
   * - Carry
     - the job's
     - R1, the job's a_len
     - zero, the job's b_len
     - the result
     - the job's

Records, errors and aborts
--------------------------

A large job gives exactly one record, in its place, with its tag, ring index
and the interrupt flag of its descriptor. Its ECC count is the sum of its
steps' counts, saturating at 2^32 − 1. Its status is the first of these
events: the check's status, an abort of its queue, a step record that is not
OK. When both of the latter two come in one cycle, the abort counts first, as
it does in the sequencer.

A step's error stops the issue in the cycle that its record arrives. The
expander then adds the job's queue to ``seq_abort_o`` until every issued step
has returned, so the sequencer retires them. Only that job's steps are in the
sequencer at that time. An abort of the queue also stops the issue at once,
and the steps already issued are aborted by the sequencer itself, because
``seq_abort_o`` always contains ``abort_i``.

The expander acts on the abort level that it sees while a large job waits for
its barrier or runs its steps, and we rely on the queues to hold a queue's
abort until none of its jobs is in flight, as ``mk_jobq`` does. A job waiting
behind the barrier is still in flight. Such a job therefore meets the abort
when it enters the sequencer and completes as ABORTED there. With a shorter
pulse it would enter the sequencer after the abort and run as if none had
come.

The assertion ``AbortHeldInFlight`` checks this at the expander's port in
every simulation. A job counts as in flight from the cycle in which it is
offered on ``job_valid_i`` to the cycle in which the queues take its record,
so it covers the hold, the large job, everything passed to the sequencer and
the record register. When a queue's abort is high in a cycle in which one of
its jobs is in flight, it must still be high in the next cycle. The proof
harness holds its aborts by the same rule, so the proofs assume what the
assertion checks.

Verification
------------

The unit testbench ``dv/unit/fstep/tb_mk_fstep.sv`` (``make unit-fstep``, part
of ``make test``) runs at MaxLogN = 16 and at the layout build's 12. It models
the queues, which keep at most JobSlots jobs in flight and hold an abort as
the real ones do, until the cycle after the queue's last record is taken, and
the sequencer, which returns records in issue order after a chosen latency,
marks items of an aborted queue ABORTED and gives each step a chosen status
and ECC count. Every step is compared with a list built from the step table
above, and every record with the status, count and flag worked out from the
events seen. The tests are these.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - job types
     - each job type at both large sizes, three times, every step's fields
   * - pass-through
     - an ordinary job reaches the sequencer in the cycle after it arrives
   * - mixed order
     - ordinary jobs before and after large ones, records in order
   * - barrier
     - slow ordinary jobs ahead, two large jobs back to back
   * - step errors
     - an error at every step position of every job type and size
   * - aborts
     - an abort before the first step, during the checks, during the steps,
       during the retire after an error, after an error that the sequencer
       saw first, and a cycle before, in and after the cycle of the last
       step's record
   * - failed checks
     - ten illegal large descriptors complete in place with no step, legal
       scratch edges, sizes and jobs that are not large pass through
   * - corrected counts
     - sums of counts up to 1,000 per step, and saturation with counts of
       about 3·2^30 per step
   * - back-pressure
     - records taken 20 % of cycles, then not at all for 200 cycles
   * - random mix
     - 300 random ordinary and large jobs with errors and aborts

Throughout, the testbench checks that the sequencer never holds more than
JobSlots items (and that the limit is reached), that no step follows a step's
error or an abort, that the expander aborts a queue in the sequencer only
after a step's error and always while that job's steps are still there, that
an ordinary job's record is taken from the sequencer at once while no record
waits for the queues, and that no record comes without a job.
