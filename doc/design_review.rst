Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and kept only the faults they could
show. A second round reviewed the write-back room rule and the ordering of
memory between jobs after they were added (R16 to R19), with the same method
and only the requirements and the documents to hand. This table keeps every
serious finding and every finding that changed the design or the
specification, with the case that fails, the fix, and the test or run that
covers it. An empty last column means no test
covers the case yet. The known-issues list in the README names what is still
open. Rows R20 to R24 were found later by reading the RTL, and R25 to R27
by directed tests and the sequencer's proof harness.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Single-datapath build: the fused pointwise product of B either wrote
       scratchpad 1, which the next job's load already owns, or read A's word
       later and so collided with A's reads in scratchpad 0's single-port
       banks every cycle.
     - serious
     - A's word is read in the same cycle and at the same address as B's,
       delayed alongside the butterfly (the ``side`` path of ``mk_bu``), and
       the product goes to scratchpad 0 through the reorder buffer.
     - ``int_mul_256_ones``, ``int_mul_256_rand``, ``poly_256``,
       ``poly_512`` and ``chained`` in the single-datapath build, and the
       schedule model (``make unit-agu``)
   * - R2
     - Negacyclic twist had no multiplier: nothing sat between the unpacker
       and the scratchpad, and in the single-datapath build datapath 0 is
       busy during the overlapped inverse phase.
     - serious
     - The twist is applied by the lane multipliers of the loading
       scratchpad's datapath with the butterfly bypassed, fed by a load-twist
       channel of ``mk_twg``. A single-datapath negacyclic load waits for
       datapath 0.
     - ``poly_256``, ``poly_512`` (negacyclic after cyclic, both builds)
   * - R3
     - A bus error on a completion write left a consumed descriptor without a
       completion, and later records of that queue went to the wrong slots.
     - serious
     - Record writes of a queue are serialized on B responses. ``CPL_ERROR``
       latches the failing SQ index and status and counts later jobs retired
       without ring writes.
     - ``make unit-jobq`` (record write error, ``CPL_ERROR``)
   * - R4
     - Reset in mid-traffic left AXI transactions spanning the reset: stray R
       beats, W beats joined to the wrong burst, an AXI4-Lite read never
       answered.
     - serious
     - The interconnect is reset with ``rst_ni``, and the specification says
       so. The testbench resets its models with the engine.
     - ``reset_midflight``
   * - R5
     - A ``DESC_ERROR`` record, or one aborted during its descriptor fetch,
       could not raise an interrupt because the descriptor's IRQ flag was
       never read.
     - serious
     - Such records set the COMPLETION bit regardless of flags. Entering
       STOPPED or ERROR sets a bit of its own.
     - ``desc_error``
   * - R6
     - The reference's butterfly counter does not alternate banks every
       cycle, so the in-place stage with a fixed odd delay read and wrote one
       bank in the same cycle (counts 1 and 22 at delay 21).
     - serious
     - Every write, in-place stages and the single-datapath product included,
       goes through the reorder buffer of ``mk_swr``, which holds a word while
       its bank is being read.
     - ``make unit-agu`` (every mode, N = 16 to 65,536), ``make unit-swr`` and the switcher proof, the scratchpad assertion in every top-level test
   * - R7
     - ``NTT_FWD`` and ``NTT_INV`` at N = 512 and 2,048 came out permuted,
       because no transposition gathered natural-order words after a radix-r'
       last stage.
     - serious
     - ``NTT_INV`` is a forward-structured transform with inverse roots.
       ``mk_swr`` has block-exchange modes, and the final transposition works
       on the location bits that hold the low output digit.
     - ``ntt_512``; ``make unit-agu`` (exact transforms at 512 and 2,048)
   * - R8
     - With ω = g^5 the forward transform was a permutation of the customary
       one used by galois and the usual Goldilocks libraries.
     - serious
     - ω_N = 7^((p−1)/N). The butterfly's outputs are wired in the order
       13k mod 16 (radix 8: 5k mod 8), and twist and table shifts use 2^78.
     - ``ntt_256`` against the model, which is checked against galois; ``make unit-bu``
   * - R9
     - Two-operand point loads at N = 65,536 reached about 75 % of the bus,
       because one 32-lane round filled the whole gather buffer.
     - serious
     - Rounds hold one operand at a time, and the buffer holds three rounds
       (see R14).
     - ``make unit-dma`` (point load at N = 65,536, 200-cycle latency)
   * - R10
     - The first stage of a phase had no time to run the twiddle generator
       ahead, which pushed N = 65,536 over its cycle figure.
     - serious
     - Twiddles reach the multipliers through a FIFO, and the generator runs
       ahead from the start of the job.
     - ``make perf-event`` (perf_ntt_256 to perf_ntt_65536)
   * - R11
     - The mixed-radix cycle figure read literally (log16 N = m/4) is below
       the streaming time: at N = 32,768 it allows 15,720 cycles for 16,384
       cycles of streaming alone.
     - serious
     - None possible. Listed as a known miss, and the cycle counts are
       reported against both that figure and 2·⌈m/4⌉·(N/16 + 48).
     - ``make perf-event``, reported against both figures in the README
   * - R12
     - A queued job could read an earlier job's result buffer before the
       result was written: job 2 loading B from job 1's result while job 1 is
       still in its inverse phase.
     - serious
     - A job's operand reads wait while they overlap the result range of an
       older job in the table, until that job's last result B response or
       its end without writes. The specification states the rule.
     - ``chained``
   * - R13
     - A completion could be announced before its record was in memory: the
       tail and interrupt moved at issue, so a host reading the slot at once
       found the previous lap's record.
     - serious
     - ``CQ_TAIL`` and the COMPLETION bit change only at the record's OKAY B
       response. STOPPED is entered only after outstanding record responses.
     - ``cpl_visible``
   * - R14
     - A gather buffer of two rounds limits point loads to about 77 % of the
       bus at 200 cycles of read latency, because a round waits for its last
       lane and is then unpacked before the next can be requested.
     - serious
     - Three rounds (48 KiB) in two-port register-file macros, so one beat
       write and one lane read fit every cycle.
     - ``make unit-dma``
   * - R15
     - The inverse twiddles of mixed-radix multiplies need a different base
       per butterfly of a word (N = 512: the first inverse stage leaves three
       bits of k0 in the lanes), which one base and its lane powers cannot
       give.
     - serious
     - The inverse-phase factors are ψ^(E + 512·e_l) with a per-lane exponent
       e_l (request ``TwRho``), and every lane of ``mk_twg`` forms its own
       power of ψ from its own tables.
     - ``poly_512``; ``make unit-twg`` (TwRho at every radix)
   * - R16
     - Job 1 is aborted while 16 of its result writes are in flight, and
       job 2 of another queue reads job 1's result range. Its loads were
       released when job 1's status changed, so they raced job 1's writes.
     - minor
     - An older job counts as writing until its store has drained, whatever
       its status. A job that fails before its store releases the wait at
       once. The specification states both.
     - ``chained`` (release without abort), ``abort_store_wait`` (abort in
       the store with a job of another queue waiting)
   * - R17
     - The specification gave no outcome for a younger result range over an
       older job's operands or result, nor whether one operand may load while
       the other waits.
     - minor
     - Stated: reads never overtaken by younger writes, the younger result
       wins, and the wait is per operand.
     - ``chained``
   * - R18
     - The write-back rule did not say in which cycle the room is sampled,
       which left open a read whose factor was claimed just before the room
       cleared.
     - minor
     - The room is sampled with the factor claim, and a claimed read goes.
       The datapath notes state it.
     - ``dv/formal/backlog`` (assertion ``ReadsHonourRoom``)
   * - R19
     - The backlog proof closes one address generator through one switcher,
       so the default build's wait on both switchers and the one-datapath
       route are shown only in simulation, where the backlog stays near
       10 words.
     - minor
     - None in the design. The margin of three words covers up to three more
       register stages on the room signal.
     - ``make unit-agu`` (one-datapath pair with write-back holds),
       assertion ``ReadOnlyWithRoom`` in every top-level test
   * - R20
     - A twisted load is stopped by a read error while its next word waits
       for a twist factor. The DMA withdraws the offered word at once, but
       the load pass only ends when the DMA has drained, and the address
       generator's checks required the word to stay offered until then.
     - minor
     - A load word may be withdrawn while the pass runs. The job has failed
       and writes no result, so the specification asks for no further
       operand word, and the load stops at its next safe point. Once
       withdrawn, nothing is offered until the pass ends
       (``Ld0StaysWithdrawn``, ``Ld1StaysWithdrawn``). A word still offered
       must not change (``Ld0Hold``, ``Ld1Hold``).
     - ``make unit-agu`` (withdrawal during a twisted load, which fails
       the old checks)
   * - R21
     - Job 1's record write is outstanding and job 2 is in flight. A host
       that found job 1's record by its phase writes ``CQ_HEAD`` one past
       ``CQ_TAIL``. The free-entry count wrapped to a full ring and the
       reservation check of the queue failed. A head written beyond every
       record with a job in flight failed the same check.
     - minor
     - The occupied span reaches one past ``CQ_TAIL`` while a record write
       is outstanding, and the free-entry count is taken from there. A head
       outside that span is taken as written, as the specification allows,
       and the reservation check holds from the first cycle in which the
       ring again covers the jobs in flight.
     - ``make unit-jobq`` (head past the tail with jobs in flight, which
       fails the old check)
   * - R22
     - A point job's result write fails just as its store pass issues its
       last reads. The DMA ends the store at once, and the store ends two
       cycles after the last read, before the last two words leave the
       scratchpad. They were routed by the next job's type, and an
       ``INT_MUL`` behind the failed job received them in its idle carry
       resolution.
     - minor
     - A store ends only when no store read is between the address
       generator and the scratchpad output (``StoreWordInItsStore``). A
       draining store aborts its pass only while the pass runs, because the
       next job's load can already use address generator 0. A drain that
       began after the pass had ended, on an abort or a late write error,
       aborted that load, which then never finished. A job of another queue
       that waited for the aborted job's result hung that way.
     - ``store_error_late`` (fails the carry resolution's
       ``InputExpected`` without the fix); the hang was reproduced in the
       event simulator with an abort 150 cycles after the first result
       burst and 300-cycle B responses, and no top-level test covers it yet
   * - R23
     - The DMA's point packer gave its ready on the assumption that a word
       arrives exactly four cycles after it (the address generator's read
       register and three cycles of scratchpad). With six more cycles of
       latency and write stalls, more words were in flight than its FIFO
       holds.
     - minor
     - The packer counts the reads in flight from the address generator's
       read register to their arrival and gives its ready only while the
       FIFO has room for all of them and one more. Carry resolution had the
       same fixed charge and now also charges each word from its read until
       the gearbox takes it, so neither depends on the read latency.
     - ``make unit-dma`` (point stores with one and six more cycles of read
       latency, one of them ending in a write error) and ``make unit-crr``
       (3 and 17 more cycles of read latency with jitter)
   * - R24
     - A stage pass is aborted while its twiddle request waits for the
       generator, whose queue is full. The address generator drops the
       request at once, and the handshake checks of both sides required it
       to stay offered until taken.
     - minor
     - A waiting request may be withdrawn on an abort. The job has failed,
       no pass is handed out while the aborted ones drain, and the
       sequencer's flush then clears the generator's queue, its words in
       flight and its credits before the next job starts. After a withdrawal
       the generator must see no request until that flush
       (``NoRequestBeforeFlush``), and a request still offered must not
       change (``TwReqHold``, ``RequestHold``).
     - ``make unit-agu`` (abort with a request held off) and
       ``make unit-twg`` (withdrawals followed by a flush), which fail the
       old checks. In the top-level tests the queue never filled (at most 46
       words in ``ones_4096``), so ``abort_compute`` does not reach the case.
   * - R25
     - A queue whose ENABLE was cleared drains its last job, and the host
       sets ENABLE again in the cycle that the last record write's response
       makes the queue quiet. The write saw RUNNING and set ENABLE, while the
       drain moved the queue to IDLE in the same cycle, so the queue read
       IDLE with ENABLE at one and never fetched again.
     - serious
     - An ENABLE write in that cycle keeps the queue RUNNING, and an IDLE
       queue must have ENABLE at zero (``IdleDisabled``).
     - ``drain_enable_clear`` (ENABLE swept one cycle at a time over the
       last response), which failed on the old queue logic
   * - R26
     - A reset of one or two cycles falls while the store reads the
       scratchpad. The scratchpad drops the reads in flight, and the check
       that every store read returns after the scratchpad's latency looked
       back across the reset and failed.
     - minor
     - The check waits for the scratchpad's latency after a reset. The
       design was right; the check was too strict.
     - ``reset_sweep`` and ``reset_sweep_poly``, ``reset_sweep_int_mul``
       (``make random-long``), which failed on the old check
   * - R27
     - An abort of a queue comes while the sequencer offers a finished job
       of that queue to the queues and they are not ready. The job's status
       turns from OK to ABORTED before the completion is taken, which the
       interface allows, but the completion's handshake check required the
       whole completion to stay unchanged.
     - minor
     - The check holds every field of a waiting completion but lets its
       status turn to ABORTED.
     - ``make formal-sim-seq`` (the sequencer's proof harness in
       simulation), which failed on the old check


Review of the four-step plan
----------------------------

The plan for large jobs, which runs 2^(MaxLogN+1) and 2^(MaxLogN+2) points by
the four-step method through memory, got the same review from one reviewer
who had no part in it, with the requirements and the whole plan. The reviewer
checked the four-step identities, the negacyclic split and the digit bounds
numerically and found them right. R28 to R31 were fixed in the plan before
the units were changed. A second reviewer, also new to the plan, then went
through the revised lane plans, factor forms, store runs and cycle model
against the RTL of the existing units and found R32 to R39. Their fixes are
now in the plan as well (the datapath document, section "Four-step
transforms"), and the units are still to be changed. Where the schedule
model gives other figures than the reviewer's, the Fix column says so. The
last column names the test or run that checks each case, or that must check
it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R28
     - ``INT_MUL`` at N = 262,144. The carry pass loaded the convolution
       from the scratch area with the lane placement of an ordinary load, so
       word 0 held points 0, 4,096, 8,192 and so on, and ``mk_crr`` would
       have carried between digits 4,096 apart.
     - serious
     - Carry chunks are loaded linearly, two consecutive beats to a word, so
       each word holds sixteen consecutive digits.
     - ``large_int_mul_ones`` (layout build, N = 8,192 and 16,384, all-ones
       operands at b_max) and ``perf_large_mul`` (default build,
       N = 262,144, all-ones operands at b = 23 and 1,179,648-bit operands)
   * - R29
     - Forward cross pass in the default build. A chunk computed on
       datapath 1 would have taken datapath 0's factor stream, because
       datapath 1 has none of its own, and so used the twiddles of the
       neighbouring chunk.
     - serious
     - Chunk work runs on datapath 0 in every build and reaches scratchpad 1
       through the one-datapath route.
     - ``large_jobs`` (every job type at both large sizes, layout build) and
       the large-job tests of the performance list on the default build
   * - R30
     - ``POLY_NEGACYCLIC`` at N = 4·N1. The sub-products' final factor
       N^−1·ψ_N^(−n1·(2k2+1)) changes from lane to lane by a root of order
       128, which is not a power of two, so a base times a shift per lane
       gave wrong factors in lanes 1 to 15.
     - serious
     - Factors whose lane ratio is not a power of two are formed per lane
       from their own exponents, as the stage twiddles' lane powers are.
     - ``large_negacyclic`` (layout build, N = 16,384) and
       ``perf_large_negacyclic`` (default build, N = 262,144)
   * - R31
     - A chunk held its scratchpad for its load, compute and store, about
       20,500 cycles for 8,192 cycles of bus traffic, so the passes ran at 57
       to 72 % of the bus. The estimate of 330,000 cycles for an ``INT_MUL``
       of two 1,179,648-bit operands at N = 262,144 was low (about 366,000).
     - serious
     - The cross work and the reordering happen as the chunk loads, through
       the datapath, so a chunk holds a scratchpad for its load and its store
       only. Chunks are N1/4 points and consecutive passes follow on. The
       estimate is restated at about 345,000 cycles.
     - ``perf_large_mul`` (cycles and the passes' bus use, reported beside
       the estimate of about 345,000 cycles) and the schedule model's figure
       (``make fstep-model``)
   * - R32
     - Forward cross pass of A in an ``INT_MUL`` at N = 262,144, chunks 0
       and 1, in any build where chunks reach scratchpad 1 through
       ``mk_dp_route`` (R29). Both scratchpads are free when the pass
       starts, so both chunk loads issue together, and chunk 1's first beat
       arrives in the cycle after chunk 0's last. The cycle model has 24 such
       changes without a gap among the job's 63 chunk changes. Chunk 0's last
       words are then still in datapath 0, about 36 cycles deep, when chunk 1
       needs the route turned to address generator 1. The route is a single
       setting for tags, modes, twiddle claims and pops and the written
       scratchpad, and it may only change between passes. Turning it for
       chunk 1 drops chunk 0's words that have not reached the switcher,
       because their tags now come from address generator 1, writes those
       already in the switcher to scratchpad 1, leaves chunk 0's last
       factors in the stage FIFO for chunk 1's first words to pop, and fails
       ``TagsOfRouted`` and ``TwiddlesOfRouted``.
     - serious
     - The sequencer hands a chunk load to the other address generator, and
       so turns the route, only after every write of the previous chunk has
       been counted. The next chunk's beats wait in the gather buffer
       meanwhile. By the cycle model this costs 608 cycles on that job
       (342,582) and less than 0.9 % on each job of the table of other jobs.
       In the plan. With the unpacker modelled (R36), datapath 0 already
       serves one chunk at a time, and the hold costs 36 cycles on that
       job and at most 81 on the other jobs.
     - ``large_jobs`` in the one-datapath and default builds, with a check
       that each chunk's words are written to its own scratchpad only
   * - R33
     - Chunk 1 of any pass in the default build. The table of new modes
       names no change to ``mk_engine``, but there datapath d is wired to
       scratchpad d (``g_direct``), ``mk_dp_route`` exists only in the
       one-datapath build, and ``RouteFixed`` requires ``RouteSpm0``, so
       datapath 0 cannot write scratchpad 1. Stores are tied to scratchpad 0
       in every build. Only address generator 0 gets a store ready
       (``st_ready[1]`` is zero), and the point packer and ``mk_crr`` both
       take ``spm_st_data[0]``. The odd chunks of every pass therefore have
       no way into scratchpad 1 in the default build and no way out of it in
       any build, and the carry pass needs its chunks from both
       scratchpads in order.
     - serious
     - ``mk_engine`` and ``mk_dp_route`` join the table. The default build
       gets a route for datapath 0 that keeps datapath 1 on scratchpad 1 for
       sub-products. The packer and ``mk_crr`` take the store word of the
       scratchpad being stored, and the sequencer's store phase counts the
       store reads of either address generator for
       ``StoreWordInItsStore``. In the plan's table of new modes.
     - ``large_jobs`` on the default build (every job type, so every pass
       has odd chunks), with the scratchpad's ``OneAccessPerBank``
   * - R34
     - ``INT_MUL`` at N = 262,144 with b = 23 and A of 376,832 bytes. The lane
       plan and the ``mk_dma`` row derive lane bases from strides of 8·N1
       bytes between segments, 8·R between groups and 8·Q per chunk, which
       hold for points only. Lane 1 (g = 0, n2 = 1) of chunk 0 must start at
       digit 65,536, which is byte 188,416. The segment stride puts it at
       byte 524,288, past A's end, so it becomes a zero lane and the upper
       half of A is lost. Lane 4 (g = 1) must start at byte 2,944, not 8,192.
       The lane positions of ``mk_dma_issue`` are also relative and
       MaxLogN + 4 bits wide, while a point lane of segment 3 at N2 = 4
       starts 24·N1 bytes into its source.
     - serious
     - An integer operand uses strides of b·N1/8, b·R/8 and b·Q/8 bytes,
       whole bytes because N1, R and Q are multiples of 8. The relative lane
       positions grow by two bits, and ``LoadSizeRange`` admits the large
       log_n of chunk loads. The schedule model already places lanes by
       digit, so only the text and the DMA change. In the plan. The model
       now forms every lane base from the byte strides and checks it at
       b = 23 and 9 with N2 = 4, and checks the lane positions' width.
     - ``large_int_mul_ones`` and ``perf_large_mul`` (b = 23 and b = 9), and
       a ``make unit-dma`` case of an integer chunk load at b = 23 with an
       odd length
   * - R35
     - A forward cross factor at N = 262,144 whose lane exponent is 4096.
       ``mk_twg`` looks up x[11:0] in two 64-entry tables and turns the top
       bits into the rotation 78·x[16:12], which works because
       ψ^4096 = 2^78. With the root ρ of order 2^19 the bits above the
       tables are x[18:12], and ρ^4096 has order 128. No power of two has
       that order (2 has order 192), so x[12] cannot go to the shift unit.
       Only x[18:13] can, as a rotation of 39·x[18:13]. The ``mk_twg`` row
       asks only for wider exponents.
     - minor
     - The lane tables cover x[12:0], for example 128 entries for x[6:0]
       and 64 for x[12:7], and the rotation is 39·x[18:13] plus the TwShift
       amount. That is 64 more constants per lane, 1,024 in all and half as
       many again as now, in ``mk_twg_rom`` and its generator. The existing
       requests scale their ψ exponents by 4. The layout build's area and
       the lookup stage's timing are to be checked again. In the plan's
       table of new modes, and the model checks that ρ^8192 = 2^39.
     - ``make unit-twg`` with requests whose lane exponents set x[12], and
       the synthesis and layout runs of the layout build
   * - R36
     - Inverse cross pass of the ``INT_MUL`` of the cycle table. The cycle
       model gives the unpacker 2 of the 38 cycles from a chunk's last beat
       to its last word in the scratchpad. ``mk_dma_unpack`` refills one
       lane beat per cycle into two-beat lane windows and starts a round
       only when the round's last lane has its first beat, 240 beats into a
       round of 256. A chunk's last word therefore leaves the unpacker about
       230 cycles after the last beat, 133 for an integer chunk and about 220
       for a sub-job's load. Negacyclic cross chunks fill 8 lanes of the
       16-beat rounds of point loads, so the three round slots hold only 384
       beats and the tail grows to about 350 cycles. Charging these tails in
       the cycle model gives about 2,300 cycles per chunk for a point pass
       (84.6 % of the bus instead of 88.8 %) and 344,809 cycles for the job
       instead of 341,974.
       The other default-build jobs take 0.8 to 2.6 % more and the layout
       build's large jobs 8 to 14 % more than the figures of the datapath
       document.
     - minor
     - The cycle model charges the round tail to chunk loads and sub-job
       loads, and the figures are restated from it. Negacyclic cross loads
       use rounds of 32 beats for their eight lanes, as integer loads do,
       which brings their tail back to about 230 cycles. In the plan, with
       the unpacker run cycle by cycle in the model: 236 cycles for a point
       chunk, 232 for a sub-job's load and 1,009 for an integer chunk at
       b = 9, which datapath 0 takes at one word per cycle. The job takes
       345,801 cycles. Rounds of 32 beats leave a negacyclic tail of 354,
       because the unpacker needs one lane read per word, and save only
       0.25 % in the default build while costing 1.0 to 1.2 % in the
       layout build, so negacyclic loads keep rounds of 16 beats.
     - ``make fstep-model``, ``perf_large_mul`` and ``perf_large_negacyclic``
       against the restated figures, and a ``make unit-dma`` case of a
       negacyclic chunk load at 200 cycles of read latency
   * - R37
     - ``POLY_CYCLIC`` at N = 16,384 in the layout build. A chunk of N1/4 is
       1,024 points there, 128 beats each way, so every chunk pays the read
       latency and the store start for little traffic. The schedule model's
       own figures favour the largest chunk in this build, with 25,328 cycles
       at N1/4, 22,300 at N1/2 and 20,978 at N1. ``INT_MUL`` at 2^14 takes
       27,448 against 22,351 and ``NTT_FWD`` 17,172 against 14,784. The
       chunk size was chosen from the default build's table alone. A chunk of
       N1 at N1 = 4,096 passes the model's data check (every job type, full
       and short operands).
     - minor
     - Chunks of 16,384 points, or N1 where that is smaller, which is N1/4
       in the default build and N1 in the layout build. The lane plans and
       store maps are written in C, R and Q and stay as they are. In the
       plan, with both builds' figures at each size. The data check runs
       N1 = 4,096 with chunks of N1 and of N1/4.
     - ``make fstep-model`` with the layout build's chunk size, and
       ``large_jobs`` in the layout build
   * - R38
     - ``POLY_CYCLIC`` at N = 2·N1. Sub-product 1 finds a double-bit error in
       its inverse phase, before its store, while the inverse cross pass
       waits in the sequencer for segment 1 of R0. Under the ordinary rule
       of R16 a job that fails before its store releases the wait when its
       status is set, so the inverse cross starts reading R0 while
       sub-product 1 drains, before its done record has reached
       ``mk_fstep`` and so before ``seq_abort_o`` rises. The interface says
       that after the first error the steps not yet started make no access.
       The inverse cross's first result write is held behind the abort only
       by its first chunk's load, about 2,500 cycles, or about 500 in the
       layout build.
     - minor
     - A failed step of a large job keeps the later steps waiting until its
       done record has reached ``mk_fstep``, so ``seq_abort_o`` is raised
       before they can read. The job has failed, so no time is lost. In the
       plan, as a rule for the sequencer.
     - No test yet. A large-job test with a double-bit flip in a
       sub-product's inverse phase must check that no later step issues a
       read after the error
   * - R39
     - Inverse cross pass of a ``POLY_CYCLIC`` at N = 131,072, default build.
       The pass starts with both scratchpads free, so chunk 0 (load channel
       0) and chunk 1 (load channel 1) request round slots together, each
       needing 8 rounds of 256 beats. ``mk_dma_rd`` alternates the grants
       between two active loads, so the three slots go to chunk 0, chunk 1
       and chunk 0. Datapath 0 serves one chunk at a time, so chunk 1's
       rounds cannot be unpacked before chunk 0 ends. Each slot that chunk 0
       releases goes alternately to chunk 1 and chunk 0, and after chunk 0's
       round 2 all three slots hold rounds of chunk 1. Chunk 0's round 3
       then never gets a slot and the job hangs. The same happens at the
       start of every pass whose chunks take more than three rounds, which in
       the default build is every cross pass of points and the interleave.
       The cycle model's beats, which arrive chunk by chunk, do not match the
       alternating grants either.
     - serious
     - Chunk loads take round slots in chunk order. A chunk's load gets its
       first slot only after the previous chunk's last round has been
       granted, which is the order that the cycle model assumes. Ordinary A
       and B loads keep the alternating grants. In the plan's table of new
       modes, and the cycle model now holds each chunk's reads for it.
     - ``large_jobs`` on the default build with a cycle limit on every job,
       and a ``make unit-dma`` case of two chunk loads started together whose
       words are taken one chunk after the other

Review of the unit borders
--------------------------

Release 1.1 registers every signal between units that are laid out apart, so
that a whole build closes timing from the units' own layouts. The plan for
that change got the same review from one reviewer who had no part in it,
with the requirements and the whole plan. R40 to R45 were fixed in the plan
before the units were changed. The last column names the test or run that
checks each case.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R40
     - A register is added on the route's multiplier select and factor but
       not on the data that they meet. In a product's last forward stage
       multiplier 0 then computes BU0[j]·BU1[j−1], and in every stage
       datapath 0 multiplies by the twiddle of the previous word.
     - serious (corruption)
     - Signals that meet in one cycle downstream get the same number of
       added registers, or the route stays a feed-through whose select is
       budgeted at both of its ends. The tags that travel with the words are
       checked by assertion where the paths meet.
     - Every job type at N = 256 and 4,096 on every build
       (``operand_ends_256``, ``operand_ends_4096``, ``poly_256``,
       ``ntt_256``, ``int_mul_256_rand``), and at 65,536 in
       ``job_types_65536`` (default build in ``perf_tests.txt``, all three
       builds in ``random_long.txt``)
   * - R41
     - The latency allowance was taken from the measured margin of 65 cycles
       at N = 65,536. By the plan's own stage bound the margin there is 47
       cycles, and eight added cycles on each pass exceed the target at
       65,536 and at 256, where four passes share 32 cycles.
     - serious (target)
     - Registers added on a pass's read-to-write path and on its stage loop
       together cost at most four cycles per pass, for the whole engine.
       Every cycle figure is measured again.
     - ``perf_ntt_256`` to ``perf_ntt_65536`` and ``perf_mul_65536``
       (``make perf-event``), which print each target and the figure read
       literally
   * - R42
     - Records cross two registered borders, from the sequencer to the step
       expander and on to the job queue, so the job queue's ready reaches
       the sequencer two or three cycles late. A two-entry skid buffer at the
       step expander loses the third record launched in that time. An abort
       of a queue with four jobs in the table, while its record writes wait
       for their B responses, launches such a run.
     - serious (lost record)
     - Skid buffers and credit pools are sized to every register around
       their loop, or records travel on credits returned by the job queue.
     - ``abort_held_records`` on the default, one-datapath, no-carry and
       layout builds
   * - R43
     - The carry unit's abort is registered. A credit returned in the
       abort's gap cycle is counted twice if the count is restored on the
       abort, and words flushed without a credit leak the pool until a later
       store hangs.
     - serious (corruption or hang)
     - Every word that enters a credited consumer returns exactly one
       credit, whether it is taken or flushed, and no count is restored by
       an abort. The same holds for the write-back room, the twiddle room
       and the gather buffer's reservations.
     - ``abort_store_sweep`` on every build, the every-cycle sweeps
       ``abort_store_sweep_int_mul`` to ``_ntt_inv`` (``make random-long``
       on three builds) and ``large_abort_store_sweep`` (layout build). In
       each, a job of another queue follows every abort and each sweep ends
       with a run without one
   * - R44
     - A high-fan-out select that is registered again inside its receiver
       lags its data. Chunk stores from alternate scratchpads that run back
       to back take the first word of the next chunk from the wrong
       scratchpad.
     - serious (corruption)
     - Fan-out is served by replicas at the sender. A select is registered
       in the receiver only together with its data, or is issued a cycle
       early, and an assertion checks that it changes only with the first
       word from its new source.
     - ``large_stores_2n1`` and ``large_stores_4n1``, whose passes are bound
       by their stores (layout build in ``fstep_tests.txt``, default build by
       name), with ``large_jobs`` and ``perf_large_mul``
   * - R45
     - The budget condition for an exception left out the unit in the
       middle of a path. Ends of 1,200 ps each meet it, and a 150 ps select
       in the route then misses.
     - minor
     - The condition counts every wire on the path and the middle unit's own
       delay.
     - ``make synth`` of the four builds, and the layout estimate on every
       path between units
