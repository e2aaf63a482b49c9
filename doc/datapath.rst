Transform schedule
==================

A transform of N = 2^m points is held as N/16 words of 16 points in the two
single-port banks of a scratchpad. Each word has a location ``loc`` of
W = m − 4 bits, and the word sits in bank XOR(loc) at address loc >> 1, which
is the merged-bank placement of "Low-Complexity VLSI Design of Large Integer
Multipliers for Fully Homomorphic Encryption", section II-B. A load puts point
n in lane n[m−1:m−4] of the word at loc = n[m−5:0]. mk_agu produces every
address of a job: the load placement, the read order and switcher mode of each
pass, one twiddle request per word and the store order.

Read order
----------

Every pass reads one word per cycle from a counter i = 0 … N/16 − 1. We take
the Gray code g = i ^ (i >> 1) and rotate it left by the pass's switcher field
f inside the W loc bits, so loc[(b + f) mod W] = g[b]. This is the rotated
butterfly counter of the reference (section II-B, eq. (6), and Fig. 10),
except that the whole counter is Gray-coded and not only its slow part.

Two properties follow. The low four counter bits land on loc[f+3:f] and run
through all 16 values while the other bits stay fixed, so every group of 16
consecutive reads is one transposition group, and likewise every r' reads form
an exchange group when f = 0. The bank of a read is XOR(g) = i[0], so reads
alternate between the banks every cycle, and a written word never waits more
than a few cycles for its bank to be free.

A stage's first read waits until the previous pass has written its last
word. The next pass command is taken as soon as the current pass has issued
its last read, so its twiddle requests, which come from a second copy of the
counter, run ahead while the current pass drains.

Passes
------

Let S = ⌈m/4⌉, s' = m mod 4 and b' = s' (or 4 when s' = 0). The forward
structure (the multiply's forward phase, NTT_FWD and NTT_INV) runs stages
v = 0 … S − 1. The inverse phase of a multiply runs passes i = 0 … S − 1,
where pass i undoes forward stage S − 1 − i.

.. list-table::
   :header-rows: 1

   * - Pass
     - Butterfly
     - Switcher
     - Lane multiplier
   * - forward v < S − 1
     - radix 16
     - transpose, f = W − 4 − 4v, or exchange forward r', f = 0, when
       v = S − 2 and s' ≠ 0
     - TwPower, E = J·2^(17−m+4v), J = loc[W−4v−1:0]
   * - forward v = S − 1, multiply
     - radix r'
     - bypass, in place
     - partner (datapath 1's butterfly output), datapath 1 writes nothing
   * - forward v = S − 1, NTT_FWD
     - radix r'
     - final transposition
     - one
   * - forward v = S − 1, NTT_INV
     - radix r'
     - final transposition
     - TwShift, shift 192 − m, step 0
   * - inverse i = 0 < S − 1
     - radix r', inverse
     - exchange inverse r', f = 0 (transpose, f = 0, when s' = 0)
     - TwRho, E = 0, k = loc[b'−1:0]
   * - inverse 0 < i < S − 1
     - radix 16, inverse
     - transpose, f = b' + 4(i − 1)
     - TwRho, E = −(k·J)·2^(9−f), k = loc[f+3:f], J = loc[f−1:0]
   * - inverse i = S − 1
     - radix 16, inverse
     - transpose, f = 0
     - TwShift, shift 192 − m, step 0, or for a negacyclic job
       exp = −loc·2^(16−m) and step 114

NTT_INV uses the inverse butterfly and negates every TwPower exponent. The
final transposition of a forward-structured job is a transpose over
f = W − 4, the loc bits that hold k_0. All exponents are taken mod 2^17. At
N = 16 (one word) the last pass needs no switcher, and at N = 64 the final
regrouping is an exchange of radix 4 (inverse after a forward structure,
forward after a multiply).

A negacyclic load sends each word through the datapath with the butterfly
bypassed. Word j asks for TwShift with exp = j·2^(16−m), shift 0 and step 78,
which is ψ_N^(j + l·N/16) on lane l.

Store order
-----------

Store reads take word w (points 16w to 16w + 15) in increasing order. After a
multiply, loc is w rotated left by 4 bits inside W. After a forward-structured
job the loc bits hold, from the bottom: the top b' bits of digit k_{S−2},
digits k_{S−3} down to k_1, digit k_{S−1} and the low 4 − b' bits of k_{S−2}.
With s' = 0 this keeps the top digit of w and reverses the order of the
others.

Example at N = 512
------------------

Here m = 9, W = 5, S = 3 and r' = 2.

.. list-table::
   :header-rows: 1

   * - Pass
     - Switcher
     - First reads (loc, hex)
     - Requests
   * - forward 0
     - transpose, f = 1
     - 00 02 06 04 0c 0e 0a 08 18 1a … 10, then 11
     - TwPower, E = loc·2^8
   * - forward 1
     - exchange forward r = 2, f = 0
     - 00 01 03 02 06 07 05 04 …
     - TwPower, E = loc[0]·2^12
   * - forward 2, multiply
     - bypass
     - 00 01 03 02 …
     - none
   * - inverse 0
     - exchange inverse r = 2, f = 0
     - 00 01 03 02 …
     - TwRho radix 2, E = 0, k = loc[0]
   * - inverse 1
     - transpose, f = 1
     - 00 02 06 04 …
     - TwRho radix 16, E = −(loc[4:1]·loc[0])·2^8
   * - inverse 2
     - transpose, f = 0
     - 00 01 03 02 …
     - TwShift, shift 183

The first 16 reads of forward stage 0 differ only in loc[4:1] and alternate
banks. The multiply stores word w from loc = {w[0], w[4:1]}, so the store
reads 00, 10, 01, 11, 02 and so on. NTT_FWD ends with a transpose over
loc[4:1] and stores w from loc = {w[2:0], w[4], w[3]}, that is 00, 04, 08, 0c.

One datapath
------------

The build with ``NumDatapaths = 1`` keeps both scratchpads and both address
generators but has only datapath 0, which transforms the two operands of a
product one after the other. The sequencer marks every pass of such a job
with ``solo`` and the passes that finish operand B with ``operand_b``.

.. list-table::
   :header-rows: 1

   * - Passes
     - Address generators
     - Butterfly reads
     - Writes
     - Lane multiplier in the last stage
   * - A, forward 0 … S − 1
     - 0
     - scratchpad 0
     - scratchpad 0
     - one, in place
   * - B, forward 0 … S − 2
     - 1, which requests and claims the twiddles
     - scratchpad 1
     - scratchpad 1
     -
   * - B, forward S − 1, fused
     - 0 and 1 in lockstep
     - scratchpad 1
     - scratchpad 0
     - A's word from the side path (``MmDelayed``)
   * - inverse 0 … S − 1
     - 0
     - scratchpad 0
     - scratchpad 0
     -

In the fused pass both address generators start in the same cycle, as the two
datapaths of the default build do, so B's word and A's word are read at the
same address in the same cycle. B's word goes through the butterfly while A's
word travels beside it on the butterfly's side path, which delays it by
exactly ``BuStages`` cycles. The product goes to scratchpad 0 through the
reorder buffer, which keeps off the bank being read, the same bank in both
scratchpads. Address generator 1 writes nothing in this pass, and scratchpad
1 is released when the pass ends.

``mk_dp_route`` connects datapath 0 to one side or the other.

.. list-table::
   :header-rows: 1

   * - Route
     - Butterfly input
     - Side path
     - Controls, tags, twiddles, write count
     - Writes to
   * - ``RouteSpm0``
     - scratchpad 0
     - unused
     - address generator 0
     - scratchpad 0
   * - ``RouteSpm1``
     - scratchpad 1
     - unused
     - address generator 1
     - scratchpad 1
   * - ``RouteFused``
     - scratchpad 1
     - scratchpad 0
     - address generator 0
     - scratchpad 0

The route is a register in the sequencer (``dp_route_o``), set whenever a
compute pass or a twisted load is handed to an address generator. We take it
from the sequencer and not from the address generators because the sequencer
already knows which pass it issues and never runs two passes on datapath 0 at
once. An address generator would need a new output that holds from its first
twiddle request to its last write.

A twisted load also goes through datapath 0 in this build. A negacyclic load
therefore starts only while no compute pass runs and no other twisted load
holds the datapath, and a compute phase waits for a running twisted load to
finish. The next job's twisted B load no longer overlaps the previous job's
inverse phase, but a plain one still does.

Timing
------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - stage factor claimed (``tw_claim_o``), needs ``tw_avail_i``
     - t
   * - read (``rd_valid_o``)
     - t + 1
   * - factor popped (``tw_pop_o``)
     - t + 12
   * - tag at the switcher (``swr_valid_o``)
     - t + 19
   * - twisted load word (``tl_valid_o``) and its claim
     - u
   * - load factor popped (``tw_ld_pop_o``)
     - u + 8
   * - load tag at the switcher
     - u + 15

A pass ends (``done_o``) when its writes have been counted. Datapath 1's fused
stage writes nothing and ends when its reads have drained, a store ends after
its last read, and an aborted pass ends 32 quiet cycles after its pipeline has
emptied. Datapath 1 stalls on the same ``tw_avail_i`` as datapath 0, so the
two stay in lockstep without claiming factors.

The schedule model (``dv/unit/agu/schedule.py``) replays every pass through a
write-back queue that holds a word while its bank is read. With reads
starting 19 to 38 cycles ahead of the switcher output, at most 1 word waits
without read stalls and at most 2 with random stalls, at every N from 16 to
65,536.

Switcher group store
--------------------

The switcher (``mk_swr``) collects a group of words, one row per value of the
pass's field, and sends out one regrouped word per cycle. A group has 16 rows
for a transpose, r rows for a block exchange of radix r and one row for a
bypassed pass. Output word d of a transpose takes lane d of every row, the
forward exchange gives output lane l = a·r + c the point (row c, lane
d·16/r + a), and the inverse exchange gives output lane l = a·16/r + c the
point (row a, lane c·r + d).

Each output word reads one point from up to 16 rows, so the group cannot sit
in a RAM of whole words. We keep it in 16 point RAMs of 32 entries by 64 bits
(``mk_ram_2p``), one half for the group being filled and one for the group
being drained. Point (row i, lane l) goes to RAM (l + i·K) mod 16 at address
{half, i}, with K = 16/r in the forward exchange and K = 1 otherwise. A row
then spreads over all 16 RAMs, and so does every output word, because output
lane l of word d sits in RAM (p(l) + d·K) mod 16. Here p(l) is l for a
transpose or a bypass, and rotates the four lane bits right by log2 r in the
forward exchange and left in the inverse one. For example, in a forward
exchange of radix 4 (K = 4) output word 1 takes its lane 5 = 1·4 + 1 from
row 1, lane 4 + 1 = 5, which sits in RAM (5 + 4) mod 16 = 9, and p(5) + 4 = 9.

Row i is rotated by i·K lanes on its way into the RAMs. A drain cycle gives
every RAM its own row address and registers the 16 lane selects, and in the
next cycle each output lane picks its RAM's read data. The RAM read adds a
cycle ahead of the bank FIFO, so a group's first write follows its last input
word by three cycles (``make unit-swr``).

Write-back
----------

Every switcher output word waits in a 32-entry FIFO of its destination bank
(``mk_swr``), and in every cycle the older head whose bank is not being read
is written. A word that arrives while nothing can be written adds to the
backlog of the two FIFOs, and that happens only when a stage read blocks the
one bank with words waiting (or, for a cycle after a refill from the FIFO's
RAM, while each FIFO holds at most two words). The backlog therefore grows
by at most one word per cycle, and beyond five words only in a cycle with a
stage read.

The switcher turns this into a rule for the address generator. Its
``room_o`` is a register that is set while at most 29 words (the depth
minus three) wait in the two FIFOs together, and a stage read is issued
only in a cycle in which ``room_o`` is set (``wb_room_i`` on ``mk_agu``).
The room is sampled in the cycle in which the read claims its twiddle
factor, so a read that has claimed its factor is never held back.
A read issued on one sample of the backlog can only add to it three cycles
after that sample (the ``room_o`` register, the read register and the blocked
write), so the backlog never passes 32 words and no FIFO overflows, whatever
the twiddle stalls, radix, mode or build. The 32-word bound is also what keeps
a push from finding a bank FIFO's RAM full. In the default build both address generators wait on
the room of both switchers, because they share the leader's twiddle factors.
In the one-datapath build both wait on datapath 0's switcher, which keeps
the fused pass in lockstep. Twisted loads and store reads are not held,
because no stage read of the same switcher runs beside them.

Normal passes keep the backlog far below the limit (the schedule model above,
and at most 10 words in the switcher's unit testbench with extra reads), so
``room_o`` stays set and the rule costs no cycles. The bound is proved by
k-induction on one address generator closed through one switcher at
N = 512 and 4,096 with free twiddle stalls (``dv/formal/backlog``).

Twiddle generator
-----------------

``mk_twg`` turns each request into sixteen lane factors. Every lane works out
its own ψ exponent x (E·l for TwPower, E + 512·e_l for TwRho, E for TwShift),
reads ψ^x[5:0] and ψ^(64·x[11:6]) from its own copy of the two 64-entry tables
of ψ powers, multiplies them in one lane multiplier, and shifts the product by
2^(78·x[16:12]) together with the TwShift amount (shift + step·l) in one
shift-and-reduce unit. The plan had one base multiply followed by a tree of
lane powers. We take the per-lane tables instead, because with the same count
of sixteen multipliers it needs no delay lines, has the same latency for every
request kind, and brings the latency down to 15 cycles. The price is sixteen
copies of two 64 × 64-bit constant tables (``rtl/mk_twg_rom.sv``, generated
by ``rtl/gen/mk_twg_rom.py``).

The request stage only works out the exponents. The rotation amount of each
lane is summed in the next cycle, beside the table lookup, and waits for the
multiplier in a delay line, so the latency stays at 15 cycles. The shift unit
takes five stages. Because 2^192 = 1 (mod p), the shift is a rotation of the
product inside a 192-bit field. The field's six 32-bit limbs a to f (a on top)
are reduced as (f + a − c − d) + 2^32·(e + d − b − a), and we sum it on
16-bit digits, four sums of four digits each. The third stage passes each
digit's carry, between −2 and 1, one digit up, and the carry out of the top
digit comes back into digits 2 and 0 because 2^64 = 2^32 − 1 (mod p). The
digits then carry only −1, 0 or 1. The fourth stage resolves these carries:
every digit works out from its own bits what it passes up for each incoming
carry, the carries pick their way up through these small tables, and each
digit is adjusted by its incoming carry. That leaves a value in
(−2^50, 2^64 + 2^49), and the last stage adds or takes off 2^32 − 1 on
16-bit digits to make it canonical. No carry chain in the unit is longer than
18 bits. We keep the carry resolution in tables on purpose, because the
synthesis tool turns a choice between digit sums by the carry of the digit
below back into one 66-bit adder.

The factor words wait in a 64-word FIFO built on a two-port register-file
macro. Requests are accepted only while the FIFO has room for every request
in flight, so the generator runs ahead of the datapath from the start of a
job and the first read of a pass never waits for it. Each scratchpad has a
separate load-twist channel of its own, with one multiplier for the base,
shift units for the lanes and an 8-word FIFO on the same kind of macro, so a
negacyclic load overlaps the previous job's inverse phase.

Butterfly and lane multiplier
-----------------------------

``mk_bu`` has ``BuStages`` = 8 stages and ``mk_mulmod`` has
``MulModStages`` = 7, both at the limit of the specification. In no stage
does a carry run through more than one segment of at most 24 bits, apart from
a short chain of segment carries. The synthesis tool builds an add as a ripple
chain wherever its own estimate shows spare time, and that estimate is more
hopeful than the netlist report. A 67-bit add in one stage missed the clock on
the netlist report whether it was written as a plain sum, as a carry-select
add or as a prefix tree of gates, because the tool rebuilt each of them as a
ripple chain. Wide adds are therefore segmented across a register
(``mk_bu_adder``). The first stage adds the segments with carry-in zero and
registers a generate and a propagate flag per segment, and the next stage
resolves the segment carries and increments each segment.

.. list-table:: Butterfly stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input word (read or load)
   * - 2
     - slot selection, carry-save rows of the trees (only the first rows
       of tree 0)
   * - 3
     - last carry-save rows of tree 0, segment sums of every tree (24 bits)
   * - 4
     - segment carries, reduction terms and their carry-save sum
   * - 5
     - fold above 2^64, V, V − p and V − 2p in carry-save form, segment sums (17 bits)
   * - 6
     - segment carries, choice of the canonical candidate
   * - 7
     - result register
   * - 8
     - output lane order

The reduction (``mk_bu_reduce``) adds the terms of the congruence with the
negative ones complemented, which leaves a 67-bit sum T = A + B in carry-save
form below 5 · 2^64. With k = ⌊A/2^64⌋ + ⌊B/2^64⌋ ≤ 4, the folded sum
V = (A mod 2^64) + (B mod 2^64) + k · (2^32 − 1) is congruent to T and below
2^65 + 2^34 < 3p. V, V + 2^66 − p and V + 2^66 − 2p are formed side by side,
and bit 66 of the last two tells whether V ≥ p and V ≥ 2p, so stage 6 only
picks the one that lies in [0, p). For example, A = 2^64 − 1 and
B = 2^64 + 2^32 give k = 1 and V = 2^64 + 2^33 − 2, which lies between p and
2p, so the result is V − p = 3 · 2^32 − 3. A random search over a model of the
carry-save rows found no input with V ≥ 2p (the largest V it found, 2p − 1,
is driven by the unit testbench), but the third candidate is kept so that
the result does not depend on how the rows split T.

.. list-table:: Lane multiplier stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - operand select, sixteen 16 × 16 tiles to carry-save form
   * - 2
     - tile rows placed in fourteen rows and compressed to two
   * - 3
     - segment sums of the 128-bit product (16 bits)
   * - 4
     - segment carries, reduction terms of the product as a 192-bit value
       whose top 64 bits are zero
   * - 5 to 7
     - as stages 5 to 7 of the butterfly

With these stages ``make synth-unit-bu`` gives a worst setup slack of
+500 ps (stage 4) and ``make synth-unit-mulmod`` +293 ps (stage 1, from the
select input) on the netlist report.

Store reads
-----------

A store pass reads one word per cycle while its consumer is ready: carry
resolution for an ``INT_MUL``, the DMA's point packer for a point job. The
address generator registers each read (``st_valid_o``), and the word leaves
the scratchpad ``SpmReadLatency`` (3) cycles later, so it arrives four cycles
after the ready it was read on.

Both consumers count every read from its ready until its word arrives,
learning of each read from the address generator's register, so neither
relies on the latency. The point packer holds words in a FIFO of 7 and never
takes more reads than the FIFO has room for. Carry resolution charges each
read the 16 digits of b bits that it adds to the output queue, from the
ready until the gearbox has taken the word, and gives its ready only while
the queue has room for every word charged. Both depths are chosen so that
four cycles keep the store at full rate, and a longer path only slows it.
``make unit-dma`` runs point stores with up to six more cycles, and ``make
unit-crr`` runs its cases again with 3 and 17 more cycles and random jitter.
The store read count in the sequencer's store phase (``mk_seq_store``) is
sized for the present latency, and its assertion ``StoreReadLatency`` checks
the scratchpad part of it in every top-level test.

The address generator ends a store pass two cycles after its last read,
while up to two of its words are still on their way. In normal operation the
store waits for its consumer, which needs every word, but a write error can
end the store at once, and the words left over then reached whatever the
next job's store uses, for example an idle carry resolution. The sequencer
therefore counts the reads between the address generator's register and the
scratchpad output, and a store ends only when none is left. The assertion
``StoreWordInItsStore`` checks that every store word arrives while its store
runs (``store_error_late`` in ``make top-event`` ends stores in that window).

Scratchpad 0 is released as soon as the store pass ends, so the next job's
load can start on address generator 0 while the store still waits for its B
responses. A store that drains after an error therefore aborts its pass only
while that pass is running.


Carry resolution of long products
---------------------------------

An ``INT_MUL`` past 2^MaxLogN points has N2 = 2 or 4 times 2^MaxLogN
coefficients, more than one store pass reads. Carry resolution takes them as
N2 chunks of 2^MaxLogN coefficients each, read in order, and treats them as
one product. Each chunk is started with ``start_i`` as usual, with these two
flags beside it:

.. list-table:: Chunk flags of ``mk_crr``
   :header-rows: 1

   * - Input
     - Meaning at ``start_i``
   * - ``chain_i``
     - this chunk goes on from the one before: the carry bit, the high part
       passed between groups, the byte count and the gearbox are kept, and
       ``out_bytes_i`` is not read
   * - ``more_i``
     - another chunk follows, so no carry past the result is checked at the
       end of this one

Ordinary jobs tie both to zero. A chunk with ``more_i`` set ends (``done_o``)
as soon as its last group is in the gearbox, without waiting for its output
queue to empty, and the next chunk can start in the following cycle. A chunk of
2^MaxLogN digits of b bits is a whole number of bytes, so the gearbox needs
nothing at the boundary. The byte count is that of the whole product
(len_a + len_b), so the result can end in any chunk, and the later chunks then
write nothing and only check that their digits are zero. ``overflow_o`` is
valid at the end of the last chunk, where it covers the whole product. For
example, coefficients that are all 2^b − 1, with one more added to the first,
carry through every chunk boundary, and with a byte count of b·N/8 they set
``overflow_o`` only at the end of the last chunk. An abort ends the whole chain,
and the next start must not be chained.
