Makiling-NTT interface specification
====================================

Makiling-NTT multiplies large integers and polynomials over the prime field
p = 2^64 − 2^32 + 1. A host writes 64-byte descriptors into one of four
submission rings in memory and writes the ring's tail register. The engine
fetches each descriptor, reads the operands over its AXI4 manager port,
transforms them, writes the result and then a 16-byte completion record into
the queue's completion ring, and raises the queue's interrupt if asked to.
This document is what a verification engineer or a driver writer needs. It
covers the ports, the registers, the memory formats, the arithmetic of every
job, the status codes and the rules for requests that meet.

Everything runs on one clock. Multi-byte values in memory are little-endian,
and register fields are given as bit ranges of a 32-bit register.


Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Effect
   * - ``NumDatapaths``
     - 2, 1
     - 2
     - With 1, the two operands of a product are transformed one after the
       other on one datapath. Results are identical and jobs take longer.
   * - ``CarrySupport``
     - 1, 0
     - 1
     - With 0, the engine has no carry resolution. ``INT_MUL`` jobs of every
       size, large jobs included, complete with status ``UNSUPPORTED`` and
       touch no memory besides the descriptor and the completion record.
   * - ``MaxLogN``
     - 12 to 16
     - 16
     - Largest transform on chip is 2^MaxLogN points. Jobs of 2^(MaxLogN+1)
       and 2^(MaxLogN+2) points run as large jobs through memory (Large
       jobs), and a descriptor asking for more completes with ``BAD_SIZE``.
       The layout build uses 12.
   * - ``AxiAddrWidth``
     - 32 to 64
     - 48
     - Width of the AXI4 addresses.
   * - ``AxiIdWidth``
     - 1 to 8
     - 4
     - Width of the AXI4 IDs. The engine uses IDs 0 and 1 only.

The ``CAPABILITY`` register reports the first three.


Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz target.
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low. Asserted asynchronously, released synchronously to
       ``clk_i`` by the integrator's synchronizer.
   * - ``irq_o``
     - out
     - 4
     - Level interrupt per queue, ``irq_o[q] = |(IRQ_STATUS[q] & IRQ_ENABLE[q])``.
       Driven from a register.

AXI4-Lite subordinate (registers), 12-bit address, 32-bit data. Each port
carries the AXI4-Lite signal of the same name after the prefix, with the
suffix giving its direction:

.. list-table::
   :header-rows: 1

   * - Channel
     - Inputs
     - Outputs
   * - Write address
     - ``s_axil_awaddr_i``, ``s_axil_awprot_i``, ``s_axil_awvalid_i``
     - ``s_axil_awready_o``
   * - Write data
     - ``s_axil_wdata_i``, ``s_axil_wstrb_i``, ``s_axil_wvalid_i``
     - ``s_axil_wready_o``
   * - Write response
     - ``s_axil_bready_i``
     - ``s_axil_bresp_o``, ``s_axil_bvalid_o``
   * - Read address
     - ``s_axil_araddr_i``, ``s_axil_arprot_i``, ``s_axil_arvalid_i``
     - ``s_axil_arready_o``
   * - Read data
     - ``s_axil_rready_i``
     - ``s_axil_rdata_o``, ``s_axil_rresp_o``, ``s_axil_rvalid_o``

Every access is a full 32-bit access:
``wstrb`` must be all ones (other values are ignored and the write is done as
a full word), and the two low address bits are ignored. Accesses to unmapped
offsets read zero and ignore writes, with an OKAY response. The subordinate
takes one access at a time, so a second request waits for the first response.

AXI4 manager (memory), 512-bit data, named the same way:

.. list-table::
   :header-rows: 1

   * - Channel
     - Outputs
     - Inputs
   * - Write address
     - ``m_axi_awid_o``, ``m_axi_awaddr_o``, ``m_axi_awlen_o``, ``m_axi_awsize_o``,
       ``m_axi_awburst_o``, ``m_axi_awvalid_o``
     - ``m_axi_awready_i``
   * - Write data
     - ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``, ``m_axi_wvalid_o``
     - ``m_axi_wready_i``
   * - Write response
     - ``m_axi_bready_o``
     - ``m_axi_bid_i``, ``m_axi_bresp_i``, ``m_axi_bvalid_i``
   * - Read address
     - ``m_axi_arid_o``, ``m_axi_araddr_o``, ``m_axi_arlen_o``, ``m_axi_arsize_o``,
       ``m_axi_arburst_o``, ``m_axi_arvalid_o``
     - ``m_axi_arready_i``
   * - Read data
     - ``m_axi_rready_o``
     - ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``, ``m_axi_rlast_i``,
       ``m_axi_rvalid_i``

Every burst is INCR with
``size`` = 6 (64 bytes) and at most 16 beats, and never crosses a 4 KiB
boundary. Bursts start on a 64-byte boundary, and write strobes mark the bytes
written. The engine has at most 32 reads and 16 writes outstanding.

Reads cover only 64-byte lines that hold at least one byte the job needs, for
jobs of every type and size. These are the descriptor's line in its submission
ring, the lines of each operand from the one that holds its first byte
(``a_addr``) to the one that holds its last (``a_addr + a_len − 1``, and
likewise for B), and the lines of a large job's scratch area. A buffer may
therefore end just before another page, device registers or unmapped space.
The zeros that pad an operand to N are made inside the engine and take no
reads. A line may be read more than once in a job. Writes touch only the lines
of the result, of a large job's scratch area and of the completion record,
and their strobes mark exactly the bytes written.

.. list-table::
   :header-rows: 1

   * - ID
     - Reads
     - Writes
   * - 0
     - descriptor fetches
     - result data, scratch data of large jobs
   * - 1
     - operand data, scratch data of large jobs
     - completion records

Responses of different IDs may interleave. Responses of one ID return in
order, as AXI4 requires. The engine reserves room for a read's data and a
write's response when it issues them, so it never applies backpressure on R
or B: ``m_axi_rready_o`` and ``m_axi_bready_o`` are high in every cycle in
which ``m_axi_rvalid_i`` or ``m_axi_bvalid_i`` is.


Reset
-----

While ``rst_ni`` is low, no AXI4-Lite ready or valid is high, no AXI4 valid is
high, the AXI4 ready outputs are low, and ``irq_o`` is zero. Reset returns every
register to the reset value given in the register tables, drops every job,
queued or running, without a completion record, and leaves scratchpad
contents undefined. No descriptor, operand, scratch or result access
continues across a reset.

The AXI4 and AXI4-Lite interconnect must be reset together with the engine,
as AXI requires of an interface reset, so no transaction spans a reset. A
register access that is in flight when ``rst_ni`` falls is dropped. The engine
gives no B or R response for it after the reset, whether its address, its data
or both had been accepted and whether its response was already valid, and the
access leaves no trace in any register, so every register reads its reset
value. A register access or a doorbell presented in the first cycle after
``rst_ni`` rises is accepted and served normally.


Registers
---------

Bits of a written value outside the register's fields are ignored.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4B4E54
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Interface version 1.0.
   * - 0x008
     - ``CAPABILITY``
     - RO
     - build
     - [1:0] NumDatapaths, [4] CarrySupport, [12:8] MaxLogN, [18:16] number of
       queues (4).
   * - 0x00C
     - ``ECC_COUNT``
     - RO, write clears
     - 0
     - Single-bit scratchpad errors corrected since reset, saturating at
       2^32 − 1. Any write sets it to zero.

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 3) has its registers at 0x100 + 0x40·q.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``SQ_BASE_LO``
     - RW
     - 0
     - [31:6] submission ring base, bits 31:6. Bits 5:0 read zero.
   * - 0x04
     - ``SQ_BASE_HI``
     - RW
     - 0
     - Submission ring base, bits 63:32.
   * - 0x08
     - ``SQ_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of 64-byte entries, 1 to 15.
   * - 0x0C
     - ``SQ_TAIL``
     - RW
     - 0
     - [15:0] doorbell: index one past the last submitted descriptor.
   * - 0x10
     - ``SQ_HEAD``
     - RO
     - 0
     - [15:0] index of the next descriptor the engine will fetch.
   * - 0x14
     - ``CQ_BASE_LO``
     - RW
     - 0
     - [31:4] completion ring base, bits 31:4. Bits 3:0 read zero.
   * - 0x18
     - ``CQ_BASE_HI``
     - RW
     - 0
     - Completion ring base, bits 63:32.
   * - 0x1C
     - ``CQ_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of 16-byte entries, 1 to 15.
   * - 0x20
     - ``CQ_HEAD``
     - RW
     - 0
     - [15:0] index of the next record the host will read.
   * - 0x24
     - ``CQ_TAIL``
     - RO
     - 0
     - [15:0] index one past the last record written; [16] phase of the
       next record to be written (set to one when the ring is programmed).
   * - 0x28
     - ``CONTROL``
     - RW
     - 0
     - [0] ENABLE, [11:8] WEIGHT − 1 (weight 1 to 16).
   * - 0x2C
     - ``STATUS``
     - RO
     - 0
     - [1:0] state: 0 IDLE, 1 RUNNING, 2 STOPPED, 3 ERROR. [10:8] jobs of this
       queue accepted and not yet completed (0 to 4).
   * - 0x30
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] COMPLETION, [1] STOPPED, [2] ERROR.
   * - 0x34
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0], one enable per ``IRQ_STATUS`` bit.
   * - 0x38
     - ``CPL_ERROR``
     - RO
     - 0
     - [15:0] SQ index of the job whose record write failed, [23:16] its
       status, [31:24] later jobs of the queue retired without a record
       (saturating at 255).
   * - 0x3C
     - ``ABORT``
     - WO
     - 0
     - Writing 1 to bit 0 aborts the queue. Reads zero.

``SQ_BASE_*``, ``SQ_SIZE``, ``CQ_BASE_*`` and ``CQ_SIZE`` can only be written
while the queue is IDLE or STOPPED with no job in flight (``CQ_BASE_*`` and
``CQ_SIZE`` also in ERROR with no job in flight), and writes at other times
are ignored. Writing ``SQ_BASE_*`` or ``SQ_SIZE`` sets ``SQ_HEAD`` and
``SQ_TAIL`` to zero. Writing ``CQ_BASE_*`` or ``CQ_SIZE`` sets ``CQ_HEAD`` and
``CQ_TAIL`` to zero, the phase to one and ``CPL_ERROR`` to zero, and leaves
``SQ_HEAD`` and ``SQ_TAIL`` as they are. A queue in ERROR moves to IDLE, and a
queue in STOPPED stays STOPPED, also one that got there by an abort in ERROR.
Setting ENABLE then moves the queue to RUNNING and fetching resumes at
``SQ_HEAD``. Descriptors that the host submitted in the meantime are fetched
then, and their records start at entry 0 with phase one. A size field of 0 is
stored as written, and a queue with such a size cannot be enabled. A value
written to ``SQ_TAIL`` or ``CQ_HEAD`` that is not below the ring size is
ignored, and so is every such write while the size field is 0.


Queues
------

A ring of 2^k entries holds at most 2^k − 1 valid entries. The submission
ring holds the descriptors from ``SQ_HEAD`` up to, not including,
``SQ_TAIL``. The completion ring holds the records from ``CQ_HEAD`` up to
``CQ_TAIL``. Its occupied span reaches one entry further while a record
write is outstanding, because that record can already be in memory.

Queue states
~~~~~~~~~~~~

Setting ENABLE moves an IDLE or STOPPED queue to RUNNING, provided both size
fields are 1 to 15. Otherwise the write leaves ENABLE at zero. A RUNNING queue
is eligible for a new job when its submission ring is not empty and its
completion ring has a free entry for every job of the queue accepted and not
completed, plus one. The completion entry is reserved at acceptance, so a
finished job never waits for completion ring space.

Clearing ENABLE stops acceptance. Jobs already accepted run to completion as
usual, and the queue reads RUNNING until the last of their record writes has
its response, then IDLE.

Writing ``ABORT`` stops acceptance at once and completes every accepted job
of the queue that has not completed, in its place, with status ``ABORTED``,
except that a status already found for the job (a failed check, a bus error,
an ECC error) is kept. A running phase of an aborted job stops at its next
safe point: issued AXI transactions are drained and their data dropped, and
no new operand, result or scratchpad access is started. Result memory is left
undefined. Once every such job has completed and the last record write has
its response, the queue enters STOPPED, ENABLE reads zero, and
``IRQ_STATUS.STOPPED`` is set. ENABLE reads zero from the abort on, and until
then the state stays RUNNING, or ERROR once a record write has failed. Writing
ENABLE in STOPPED resumes fetching at ``SQ_HEAD``. An abort of an IDLE or
STOPPED queue with no job in flight enters STOPPED at once and sets
``IRQ_STATUS.STOPPED``.

An aborted job stops issuing within a few cycles of the B handshake of the
``ABORT`` write. No read or write burst of the queue's jobs, large jobs
included, starts (its ARVALID or AWVALID rises) later than 8 cycles after that
handshake. The one exception is a single read burst that the engine had taken
from a job before the abort. It can wait longer for the AR channel, behind a
read that AR holds without ARREADY, behind descriptor reads or while 32 reads
are outstanding, and starts once the channel is free. Bursts that started
before complete as usual, W beats included.

Arbitration
~~~~~~~~~~~

The engine accepts at most one job per cycle, while the job table has a free
slot (four jobs in all, from every queue). Eligible queues are served by
weighted round robin. The queue that holds the grant keeps it for a run of
WEIGHT consecutive acceptances, counted from the run's first acceptance. A run
also ends as soon as the holder stops being eligible. At the end of a run the
grant moves to the next eligible queue in the order q+1, q+2, and so on. If no
other queue is eligible, the holder starts a new run, so a queue that is the
only eligible one is granted every acceptance whatever its weight.

A queue that becomes eligible while another holds the grant waits until the
holder's current run has ended and each eligible queue between the two in the
order above has had one run. So from the cycle it becomes eligible to its
first acceptance, every other queue gets at most its own WEIGHT acceptances.
For example, with queue 0 at weight 3 running alone and queue 1's doorbell
written after queue 0's fourth acceptance, queue 1 gets the seventh. If the
doorbell comes after the third, queue 1 gets the fourth, or the seventh where
queue 0 had already started its next run. The bound is in acceptances and not
in cycles, because a full job table holds up acceptance for all queues alike.

Acceptance issues the descriptor read. ``SQ_HEAD`` advances when the
descriptor has arrived, so the host can reuse a slot once ``SQ_HEAD`` has
passed it.

Descriptor reads go out on AR in acceptance order and ahead of every operand
read that AR does not hold yet, so the descriptor reads on AR show the
acceptances in order. A descriptor read waits while AR holds an earlier read
without ARREADY, a descriptor or an operand read, and while 32 reads are
outstanding. It waits first in a request register of the queues and then in a
one-entry buffer of the DMA, and no job is accepted while the request register
holds a read that the buffer cannot take. So besides the read that AR holds,
at most two accepted jobs wait for the AR channel.

Completion records
~~~~~~~~~~~~~~~~~~

Jobs finish in acceptance order across all queues, and their records are
issued in that order within each queue. Records of different queues can be
issued out of acceptance order. They share ID 1, so a slow response to one
queue's record also holds back the ``CQ_TAIL`` step and interrupt of every
record of another queue issued after it. A job's record is written only after
every result write of the job, and every scratch write of a large job, has its
B response. Record writes of one queue are serialized: each is issued only
after the previous record's B response.

The record goes to ``CQ_BASE + 16·CQ_TAIL``. When its write gets an OKAY
response, ``CQ_TAIL`` advances (the phase toggles when it wraps to zero) and
``IRQ_STATUS.COMPLETION`` is set if the descriptor's IRQ flag is set. The
COMPLETION bit is set regardless of the flag when the descriptor never
arrived (``DESC_ERROR``) or arrived after an ``ABORT`` of its queue. So a host
that sees the new ``CQ_TAIL`` or the interrupt always finds the record in
memory.

A job counts as completed once its record write has been issued. An abort
after that point does not change its status.

If a record write gets SLVERR or DECERR, ``CQ_TAIL`` does not advance, the
queue enters ERROR, ENABLE reads zero, ``IRQ_STATUS.ERROR`` is set, and
``CPL_ERROR`` holds the job's SQ index and status. That register is the job's
completion. Every later accepted job of the queue is retired without a record
and counted in ``CPL_ERROR[31:24]``, both a job that runs to its end and one
that an abort in ERROR stops. Other queues go on. An abort of a queue in
ERROR lets its jobs drain and then enters STOPPED, and ``CPL_ERROR`` keeps
its value, count included. For example, a failed record
write with three later jobs in the job table, one of them still running when
the abort comes, leaves ``CPL_ERROR[31:24]`` at 3 in STOPPED.

A queue in ERROR ignores writes of ENABLE. It leaves ERROR only when its
completion ring is programmed again, which moves it to IDLE, or by an abort,
which moves it to STOPPED once its jobs have drained. ENABLE written in
STOPPED without a new completion ring resumes the queue at ``CQ_TAIL``, and
``CPL_ERROR`` keeps its value until the ring is programmed again or another
record write fails. Such a failure loads that job's SQ index and status and
starts the count again from zero.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by the events above and by entering STOPPED or
ERROR, and cleared by writing one. ``irq_o[q]`` follows ``IRQ_STATUS &
IRQ_ENABLE`` one cycle later. A bit that an event sets in the same cycle as a
write of one clears it ends set, and ``irq_o[q]`` rises in the next cycle if
the bit is enabled. So every event that sets an enabled bit raises
``irq_o[q]`` for at least one cycle, however the host's clears are timed.


Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0x00
     - 1
     - ``opcode``
     - Job type, see below.
   * - 0x01
     - 1
     - ``flags``
     - [0] IRQ: set ``IRQ_STATUS.COMPLETION`` on completion. [7:1] reserved.
   * - 0x02
     - 1
     - ``log_n``
     - log2 of the transform size N, 8 to MaxLogN + 2. Above MaxLogN the
       job is a large job.
   * - 0x03
     - 1
     - ``digit_bits``
     - Digit width b of ``INT_MUL``. Reserved (zero) for other jobs.
   * - 0x04
     - 4
     - ``tag``
     - Returned in the completion record.
   * - 0x08
     - 8
     - ``a_addr``
     - Byte address of operand A.
   * - 0x10
     - 8
     - ``b_addr``
     - Byte address of operand B. Reserved for NTT jobs.
   * - 0x18
     - 8
     - ``r_addr``
     - Byte address of the result.
   * - 0x20
     - 4
     - ``a_len``
     - Length of A in bytes.
   * - 0x24
     - 4
     - ``b_len``
     - Length of B in bytes. Reserved for NTT jobs.
   * - 0x28
     - 8
     - ``scratch_addr``
     - Byte address of the scratch area of a large job (Large jobs).
       Reserved for jobs with ``log_n`` up to MaxLogN.
   * - 0x30
     - 16
     - reserved
     - Must be zero.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
   * - 1
     - ``INT_MUL``
   * - 2
     - ``POLY_CYCLIC``
   * - 3
     - ``POLY_NEGACYCLIC``
   * - 4
     - ``NTT_FWD``
   * - 5
     - ``NTT_INV``


Jobs
----

Let N = 2^log_n, ω_N = 7^((p−1)/N) and ψ_N = 7^((p−1)/2N), so ψ_N^2 = ω_N.
These are the customary roots of the Goldilocks field, the same that galois
and the usual libraries use. Points are 64-bit little-endian words holding a
field element below p. A job of N up to 2^MaxLogN runs on chip and is called
an ordinary job here. A job of 2^(MaxLogN+1) or 2^(MaxLogN+2) points is a
large job. It gives the results defined below at its N and runs as given under
Large jobs.

``INT_MUL``
  A and B are unsigned little-endian integers of ``a_len`` and ``b_len``
  bytes. The engine writes R = A·B as exactly ``a_len + b_len`` bytes,
  little-endian, at ``r_addr``, and touches no other byte. Internally each
  operand is split into b-bit digits (b = ``digit_bits``), transformed at N
  points and multiplied by the Schönhage–Strassen method, which is exact when
  N/2·(2^b − 1)^2 < p and each operand has at most N/2 digits. The legal
  digit widths are 8 ≤ b ≤ b_max(N).

  .. list-table::
     :header-rows: 1

     * - N
       - 256, 512
       - 1,024, 2,048
       - 4,096, 8,192
       - 16,384, 32,768
       - 65,536, 131,072
       - 262,144
     * - b_max
       - 28
       - 27
       - 26
       - 25
       - 24
       - 23

  For example, N = 65,536 and b = 24 take operands of up to 32,768 digits,
  which is 98,304 bytes or 786,432 bits, and give a result of up to 196,608
  bytes. At N = 262,144 and b = 23 an operand can have 3,014,656 bits
  (376,832 bytes), and operands of 1,179,648 bits fit for b of 9 or more.
  Addresses and lengths need no alignment.

``POLY_CYCLIC``
  A and B hold ``a_len``/8 and ``b_len``/8 points (a_j and b_k), zero-padded
  to N. The engine writes the N points r_i = Σ a_j·b_k mod p over
  j + k ≡ i (mod N), so R = A·B mod (x^N − 1).

``POLY_NEGACYCLIC``
  As above with R = A·B mod (x^N + 1): r_i = Σ_{j+k=i} a_j·b_k −
  Σ_{j+k=i+N} a_j·b_k mod p. The engine computes it with the twist ψ_N^n
  before the forward transforms and ψ_N^−n after the inverse.

``NTT_FWD``
  A holds ``a_len``/8 points x_n, zero-padded to N. The engine writes
  X_k = Σ_n x_n·ω_N^(nk) mod p for k = 0 to N − 1, in natural order.

``NTT_INV``
  As ``NTT_FWD`` with x_n = N^−1·Σ_k X_k·ω_N^(−nk) mod p.
  ``NTT_INV`` of ``NTT_FWD`` returns the input.

Point operands and the result of a point job must be 8-byte aligned, their
lengths a multiple of 8 and between 8 and 8·N bytes. The result of a point
job is always N points (8·N bytes).


Checks and status codes
-----------------------

Before any operand access the engine checks the descriptor. The first failing
check, in the order of the table, gives the status, and the job then completes
in its place with no operand, scratch or result access.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Found when
   * - 0
     - ``OK``
     - The job ran to the end.
   * - 1
     - ``BAD_OPCODE``
     - ``opcode`` is not 1 to 5.
   * - 6
     - ``BAD_RESERVED``
     - A reserved bit is set: ``flags[7:1]``, bytes 0x30 to 0x3F,
       ``scratch_addr`` unless ``log_n`` is MaxLogN + 1 or MaxLogN + 2, for
       jobs other than ``INT_MUL`` the ``digit_bits`` byte, and for NTT jobs
       ``b_addr`` and ``b_len``.
   * - 7
     - ``UNSUPPORTED``
     - ``INT_MUL`` in a build with CarrySupport = 0.
   * - 2
     - ``BAD_SIZE``
     - ``log_n`` is below 8 or above MaxLogN + 2.
   * - 3
     - ``BAD_DIGIT``
     - ``INT_MUL`` with b below 8 or above b_max(N).
   * - 4
     - ``BAD_LENGTH``
     - A length is zero; an integer operand has more than N/2 digits
       (⌈8·len/b⌉ > N/2); a point operand is not a multiple of 8 bytes or
       exceeds 8·N bytes; or an operand or result range, or the scratch area
       of a large job, does not fit below 2^AxiAddrWidth.
   * - 5
     - ``BAD_ALIGN``
     - A point job's ``a_addr``, ``b_addr`` or ``r_addr`` is not a multiple
       of 8, or a large job's ``scratch_addr`` is not a multiple of 64.

Errors found later stop the job at its next safe point and complete it in its
place. The first error found is the one reported: if several happen together,
for example a read error on A and a non-canonical point in B, which one is
reported is free. A job error leaves the queue RUNNING. Result memory is
undefined after any status but ``OK``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Found when
   * - 8
     - ``DESC_ERROR``
     - The descriptor read got SLVERR or DECERR. The record carries a zero
       tag and the interrupt is raised regardless of flags.
   * - 9
     - ``NONCANONICAL``
     - An operand point of a point job is p or above, or a large job reads a
       point of p or above back from its scratch area. The load stops issuing
       reads and drains, and an ordinary job writes no result.
   * - 10
     - ``READ_ERROR``
     - An operand read, or a scratch read of a large job, got SLVERR or
       DECERR. As ``NONCANONICAL``.
   * - 11
     - ``ECC_ERROR``
     - A scratchpad read found a double-bit error, or an ``INT_MUL`` result
       carried past its ``a_len + b_len`` bytes, which the exact product
       never does, so only an error that the ECC missed can cause it.
   * - 12
     - ``WRITE_ERROR``
     - A result write, or a scratch write of a large job, got SLVERR or
       DECERR. The store stops issuing and drains.
   * - 13
     - ``ABORTED``
     - The queue was aborted before the job completed.

A read error stops the load that got it as an abort does (Queue states),
counted from the R beat that carries SLVERR or DECERR instead of the B
handshake. The job's other operand load stops the same way once every read of
the failing load has returned its data, counted from the last of those R
beats. A write error stops the store the same way, counted from the B response
that carries the error. A non-canonical point stops the load from the cycle in
which the engine checks it, which the ports do not show, so no bound at the
ports is given for it. The steps of a large job stop as given under Large
jobs.


Completion record
-----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
   * - 0x00
     - 4
     - ``tag`` from the descriptor, zero if the descriptor never arrived or
       arrived after an ``ABORT`` of its queue
   * - 0x04
     - 2
     - ``sq_index``: the job's submission ring index
   * - 0x06
     - 1
     - ``status``
   * - 0x07
     - 1
     - [0] phase, [7:1] zero
   * - 0x08
     - 4
     - ``ecc_count``: single-bit errors corrected during the job
   * - 0x0C
     - 4
     - zero

The phase bit is one in the records of the first pass through the ring and
toggles on every wrap, so a host can find new records by their phase without
reading ``CQ_TAIL``. A record is written as one 64-byte-aligned beat with the
strobes of its 16 bytes.


Scratchpad ECC
--------------

Every point held in a scratchpad carries its own SECDED code. A scratchpad
read that finds a single-bit error in a point corrects it, passes the
corrected value on and adds one to the job's ``ecc_count`` and to
``ECC_COUNT``. A double-bit error ends the job with ``ECC_ERROR``.

Corrected errors are scrubbed on write-back. Every stage writes each word it
read back with a fresh code word, computed from the corrected data. The store
pass is the last read of a job's words and writes nothing back, and so is the
last forward stage of a product's second operand, whose words are not read
again. A single-bit error in a point that the job has yet to read is therefore
corrected and counted exactly once, and no later stage or job sees it again.
For example, one flipped bit in each of 128 words of a scratchpad, made after
the load and before the first forward stage reads those words, gives
``ecc_count`` = 128 and a correct result. Words that a job does not use are
not read, so an error in them is neither corrected nor counted.


Memory ordering between jobs
----------------------------

A job's operand reads wait while an operand's byte range overlaps the result
range of an older job that is still in the job table, until that job's last
result write has its B response or the job ends without writing. So a queue
can chain jobs, for example job 2 taking job 1's result as operand B. Jobs
with disjoint buffers overlap freely, so a job's load runs during the previous
job's inverse transform. A result range that overlaps the job's own operands
is allowed, because every operand read ends before the first result write.

The wait applies to each operand on its own, so operand A can load while
operand B waits. An older job that is aborted or fails while its result is
being written still counts as writing until every write it issued has its
B response, and the waiting load then reads memory as those writes left it.
A job that fails or is aborted before its store starts writes nothing and
releases the wait when its status is set. Two further cases need no wait.
A younger job's result writes never overtake an older job's operand reads,
because stores run in job order and each store follows its own job's loads.
Loads of different jobs can run out of job order. Where two result ranges
overlap, the younger job's bytes are in memory at the end, because a store
starts only after the previous store has all its B responses. A large job
orders its traffic against other jobs more strictly (Large jobs).


Large jobs
----------

A large job has two or four times as many points as the largest transform on
chip, N1 = 2^MaxLogN. We run it by the four-step method through memory. Cross
passes combine the N2 = N/N1 segments of the operands, N2 transforms or
products of N1 points run on chip, and a last pass writes the result. The
points in between are kept in a scratch area that the host names in the
descriptor.

.. list-table::
   :header-rows: 1

   * - Build
     - N1
     - N of large jobs
   * - default, one-datapath and no-carry (MaxLogN = 16)
     - 65,536
     - 131,072 and 262,144
   * - layout (MaxLogN = 12)
     - 4,096
     - 8,192 and 16,384

A large job is one accepted job. It takes one of the four places of the job
table (Arbitration), reserves one completion entry at acceptance, counts as
one job in ``STATUS[10:8]`` and completes with one record.

Scratch area
~~~~~~~~~~~~

The scratch area starts at ``scratch_addr``, which must be a multiple of 64
and may be zero. It holds 16·N bytes for the two-operand jobs and 8·N bytes
for the NTT jobs, and it must end at or below 2^AxiAddrWidth (Checks and
status codes).

.. list-table::
   :header-rows: 1

   * - Job
     - Bytes
     - N = 8,192
     - N = 16,384
     - N = 131,072
     - N = 262,144
   * - ``INT_MUL``, ``POLY_CYCLIC``, ``POLY_NEGACYCLIC``
     - 16·N
     - 128 KiB
     - 256 KiB
     - 2 MiB
     - 4 MiB
   * - ``NTT_FWD``, ``NTT_INV``
     - 8·N
     - 64 KiB
     - 128 KiB
     - 1 MiB
     - 2 MiB

The area must not overlap a ring, the job's own operands or result, or an
operand, a result or the scratch area of another job that is accepted and not
yet completed. The outcome of an overlap is given under Requests that meet.
The area needs no initial contents, and its contents are undefined after the
job, whatever its status. How the points are placed in the area is not
specified.

Steps and memory traffic
~~~~~~~~~~~~~~~~~~~~~~~~

The engine runs a large job as a series of steps, each an internal job of the
job table that writes no record. A pass moves the whole array through the
engine in chunks. A sub-product or sub-transform works on N1 points of the
scratch area, in place for the NTT jobs.

.. list-table::
   :header-rows: 1

   * - Job
     - Steps, in order
   * - ``INT_MUL``
     - forward cross pass of A, forward cross pass of B, N2 sub-products,
       inverse cross pass into the scratch area, carry pass into the result
       bytes
   * - ``POLY_CYCLIC``, ``POLY_NEGACYCLIC``
     - forward cross pass of A, forward cross pass of B, N2 sub-products,
       inverse cross pass into the result
   * - ``NTT_FWD``
     - forward cross pass of A, N2 sub-transforms, interleave pass into the
       result
   * - ``NTT_INV``
     - de-interleave pass of A, N2 sub-transforms, inverse cross pass into
       the result

.. list-table::
   :header-rows: 1

   * - Step
     - Reads
     - Writes
   * - forward cross pass, de-interleave pass
     - an operand
     - scratch area
   * - sub-product, sub-transform
     - scratch area
     - scratch area
   * - inverse cross pass of ``INT_MUL``
     - scratch area
     - scratch area
   * - inverse cross pass of the other jobs, interleave pass, carry pass
     - scratch area
     - result

A large job's reads and writes keep to the lines given for the AXI4 manager
in section "Ports". The steps overlap as consecutive ordinary jobs
do, so one step can read while the step before it still writes. While no
error has been found, only these orders are fixed:

- A scratch byte is read only after the job has written it and that write has
  its B response. No data from before the job is read from the area.
- Every operand read ends before the first result write, so the result may
  overlap the job's own operands, as for an ordinary job.
- The result is written by the last step only, after every scratch write of
  the earlier steps has its B response.

The rest is free, for example the order of chunks and bursts in a pass, how
the traffic of overlapping steps interleaves and how often a scratch byte is
read and written.

Order against other jobs
~~~~~~~~~~~~~~~~~~~~~~~~

A large job is a barrier across all queues. Its first access waits until every
job accepted before it has finished, so every access of those jobs has its
response, apart from their record writes. Jobs accepted after it, from any
queue, are accepted and have their descriptors fetched as usual, but they make
no operand, scratch or result access until every write of the large job has
its B response, and they finish after it. While a large job runs, the bus
therefore carries only its own traffic and the ring traffic of the queues. A
job can take a large job's result as an operand, and a large job an earlier
job's result, with no further rule. Note that the jobs of all queues accepted
after a large job wait for the whole of its run.

Record and ECC count
~~~~~~~~~~~~~~~~~~~~

The record of a large job carries the descriptor's tag, the job's SQ index and
its status, and sets ``IRQ_STATUS.COMPLETION`` if the descriptor's IRQ flag is
set. Steps raise no interrupt of their own. ``ecc_count`` is the sum of the
corrections of all steps, each counted once, in the step that reads the point
(Scratchpad ECC), and ``ECC_COUNT`` counts them as for any job. The scratch
area in memory carries no code. A point read back from it is only checked
against p, so a large ``INT_MUL`` can end with ``NONCANONICAL``.

Errors, aborts and reset
~~~~~~~~~~~~~~~~~~~~~~~~

Each step can end with ``READ_ERROR``, ``NONCANONICAL``, ``ECC_ERROR`` or
``WRITE_ERROR``, found on its own reads, writes and scratchpad reads, except
that the passes reading an ``INT_MUL`` operand find no ``NONCANONICAL``. The
carry of an ``INT_MUL`` past its result is checked once, at the end of the
carry pass. After the first error the step that found it stops as a failing
ordinary job does, and the steps not yet started make no access. Steps of the
job that are ahead of the failing one in the engine run to their end, so the
job can go on reading and writing its scratch area for the rest of a
sub-product or sub-transform in progress, and the steps behind the failing one
stop at their next safe point once those have ended. No cycle bound at the
ports is given for this case. Until the running steps have stopped, their
reads and writes go on within the job's operands, scratch area and result, and
they can read scratch bytes that the job has not written. A pass writes its
output chunk by chunk, so an error in the last step can follow result writes.
The job then completes in its place. Its queue stays RUNNING, and the jobs
waiting behind it run as usual.

A single error with no abort is the status reported. Effects of that error on
later steps, for example a non-canonical point read from scratch that was
never written, never replace it. Errors in two steps, and an error that meets
an abort, are given under Requests that meet.

An abort of the large job's queue that comes before the job's first access
completes it as ``ABORTED`` with no access. Later, the running steps stop at
their next safe point, their issued transactions drain and their data are
dropped, and the steps not yet started make no access. The status is
``ABORTED`` if no error is found, and where an error meets the abort, which
one is reported is free (Requests that meet).

Jobs that wait behind a large job when their queue is aborted, whether it is
the large job's queue or another, complete as ``ABORTED`` in their places
after the large job, with no operand, scratch or result access. For such a job
whose descriptor failed to arrive or fails a check, whether the record carries
``ABORTED`` or that status is free. When the aborted queue is another one,
the large job runs on, and the queue enters STOPPED only after every write of
the large job has its B response. Jobs of queues that are not aborted run as
usual after the large job.

A reset drops a large job and the jobs waiting behind it without records, as
it drops any job, and leaves the scratch area and the result undefined
(Reset).


Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``SQ_TAIL`` written while the engine fetches from that ring
     - The fetch in progress is unaffected. Every descriptor up to the new
       tail is fetched exactly once, in ring order.
   * - ``CQ_HEAD`` written while a record write is outstanding
     - The write is to the entry reserved at acceptance, which the host has
       not been given, so both proceed. The free-entry count uses the new head
       from the next cycle on. A host that finds the record by its phase
       before the response can consume it and write ``CQ_HEAD`` one past
       ``CQ_TAIL``, which is still inside the occupied span.
   * - ABORT racing a completion
     - A record already issued keeps its status. Every job not yet issued
       completes as ``ABORTED`` unless it already has an error status.
   * - ENABLE cleared with jobs accepted
     - The accepted jobs complete normally. Nothing more is fetched until
       ENABLE is set again.
   * - ENABLE cleared or ABORT written in the cycle that a job of the queue
       is accepted
     - The order is free. A job accepted in that cycle completes normally
       after ENABLE is cleared and is aborted after ABORT.
   * - ENABLE set again while the queue drains after ENABLE was cleared
     - The queue stays RUNNING and accepts jobs again from ``SQ_HEAD``,
       behind the jobs it had accepted. Whether a write in the cycle that the
       last record write has its response finds the queue RUNNING or IDLE is
       free, and both end in RUNNING with fetching from ``SQ_HEAD``.
   * - ENABLE set while an abort drains the queue
     - Ignored. The queue enters STOPPED with ENABLE at zero and
       ``IRQ_STATUS.STOPPED`` set once the drain ends, and only a later
       ENABLE resumes fetching (Queue states). For a write in the cycle that
       the drain ends the order is free, so the queue either stays STOPPED or
       moves on to RUNNING and fetches from ``SQ_HEAD``.
       ``IRQ_STATUS.STOPPED`` is set in both cases.
   * - WEIGHT written while the queue holds the grant
     - Whether the run in progress ends at the old or the new weight is free.
       Later runs take the new weight.
   * - Several queues eligible at once
     - Weighted round robin as above. The order of jobs of different queues
       is otherwise free.
   * - A queue's run reaches WEIGHT while no other queue is eligible
     - The queue starts a new run (Arbitration).
   * - A queue becomes eligible during another queue's run
     - It waits for the end of that run and one run of each eligible queue
       between the two (Arbitration).
   * - ABORT and ENABLE written to the same queue
     - Registers are written in AXI4-Lite order, one access at a time.
   * - A register read and a register write presented in the same cycle,
       also to one register
     - They are served one after the other, in a free order. A read of the
       register being written returns its value from before the write or
       from after it, and the write takes effect in both cases.
   * - ABORT during a descriptor fetch
     - The job gets its record as for any abort. ``SQ_HEAD`` has moved past
       its slot by the time the queue enters STOPPED, so ENABLE does not
       fetch the descriptor again.
   * - ABORT of a queue in ERROR with jobs in the job table
     - The jobs retire without records and are counted in
       ``CPL_ERROR[31:24]``, which STOPPED keeps (Completion records).
   * - A record write that fails while an abort drains the queue
     - Handled as any failed record write. ``CQ_TAIL`` does not advance,
       ``CPL_ERROR`` takes the job's SQ index and status, ``IRQ_STATUS.ERROR``
       is set, and the later jobs of the queue retire without records and are
       counted in ``CPL_ERROR[31:24]``. The drain still ends in STOPPED with
       ``IRQ_STATUS.STOPPED`` set, as after an abort in ERROR, and
       ``CPL_ERROR`` keeps its value. An ``ABORT`` written in the cycle of the
       failure ends the same way.
   * - A record write that fails after ENABLE was cleared, also the last
       record write of the queue
     - The queue enters ERROR, not IDLE, and stays there until its ring is
       programmed again or it is aborted (Completion records). Later jobs
       retire without records and are counted in ``CPL_ERROR[31:24]``.
       ENABLE cleared in the cycle of the failure ends the same way.
   * - ``CQ_BASE_*`` or ``CQ_SIZE`` written in STOPPED or ERROR
     - With no job in flight the ring restarts and ``CPL_ERROR`` is cleared
       (Queue registers). With a job in flight the write is ignored.
   * - ``CQ_BASE_*`` or ``CQ_SIZE`` written in the cycle that the last
       record write of a queue going IDLE or STOPPED has its response
     - The order is free, with two outcomes. Either the write is ignored and
       ``CQ_TAIL`` has moved past the record, or it is taken after the
       record, so ``CQ_HEAD`` and ``CQ_TAIL`` are zero, the phase is one and
       ``CPL_ERROR`` is zero. In both cases the record is in memory at its
       entry of the old ring and sets ``IRQ_STATUS.COMPLETION`` as usual.
   * - ENABLE written in ERROR
     - Ignored. ENABLE reads zero and the queue stays in ERROR (Completion
       records).
   * - ``SQ_TAIL`` written in STOPPED or ERROR
     - The value is taken. The descriptors are fetched from ``SQ_HEAD`` once
       the queue is RUNNING again.
   * - ``SQ_TAIL`` written in the cycle that a failed record write puts
       the queue in ERROR
     - The order is free. A descriptor accepted first is retired without a
       record and counted in ``CPL_ERROR[31:24]``. Otherwise it waits at
       ``SQ_HEAD`` until the queue is RUNNING again.
   * - An ``IRQ_STATUS`` bit set by hardware and cleared by the host in the
       same cycle
     - The bit ends set and ``irq_o`` rises one cycle later if it is enabled
       (Interrupts).
   * - ``IRQ_ENABLE`` written in the cycle that an event sets the bit
     - ``irq_o`` follows the new enable and the set bit one cycle later, so
       it rises and stays high while the bit is set and enabled (Interrupts).
   * - ``ECC_COUNT`` written in the cycle that a correction counts
     - The order is free, so the count ends at zero or one.
   * - A register access in flight when ``rst_ni`` falls
     - Dropped, with no response after the reset and no register written
       (Reset).
   * - A register request held valid while ``rst_ni`` is low
     - Neither accepted nor answered, and no register is written (Reset).
   * - A register access in the first cycle after reset
     - Served normally.
   * - ``CQ_HEAD`` written with a value outside the occupied span
     - The value is taken, and the ring of that queue is corrupted. The
       queue accepts no job while its accepted jobs need more entries than
       the ring has free from the new head. Jobs already accepted still
       complete and write their records at ``CQ_TAIL``, over records the host
       may not have read, and the queue resumes once a later ``CQ_HEAD``
       write or its own records free an entry. Other queues are unaffected.
   * - ABORT of a queue whose jobs wait behind a large job of another queue
     - The large job runs on. The waiting jobs complete as ``ABORTED`` after
       it, and the queue enters STOPPED only then (Large jobs).
   * - ABORT of a large job's queue while jobs of other queues wait behind it
     - The large job stops at its next safe point and completes as
       ``ABORTED``, and the other queues' jobs then run as usual (Large
       jobs).
   * - Errors found in two steps of a large job, or an error and an abort of
       its queue
     - The record carries one of them, and which one is free. With no abort
       it carries one of the errors (Large jobs).
   * - A scratch area that overlaps a ring, the job's own operands or result,
       or an operand, a result or the scratch area of another job in flight
     - The engine still completes each accepted job with one record and does
       not hang. The contents of the overlapped memory, and the results and
       statuses of the jobs in flight, are undefined.
