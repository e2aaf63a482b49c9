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

Everything that meets a word at the lane multipliers leaves a register. The
route registers datapath 0's butterfly word, the partner word from datapath 1
(the side word in the one-datapath build), a valid and a select per lane, and
the factor, and datapath 1's feed (``mk_dp1_route``) gives datapath 1 the same
register so that the two datapaths stay in lockstep. The switcher's mode, tag, valid and flush take
that register too, so a switcher sees the tag one cycle after the generator's
``swr_valid_o`` and every pass is one cycle longer. The switcher's read valid
and bank, the scratchpad writes, the write count, the write-back room and the
twiddle request, claim and pop stay plain selects. The switcher must see the
read of the same cycle, because it picks its next write against that read,
and a registered write count would add a further cycle to every pass. Each group of receivers takes
its own copy of the route register (``DpRouteCopies``), and the factor, the
butterfly words and scratchpad 1's write word use one copy per four lanes.

Word tags made from each scratchpad's reads run beside the words in
simulation. Assertions in the route check that a factor pop meets its word at
the multipliers (``FactorWithItsWord``, ``WordWithItsFactor``), that the
partner or side word was read at the same location (``PartnerWithItsWord``)
and that the generator's tag names the product it meets at the switcher
(``ProductWithItsTag``). The engine checks that the partner word equals the
word datapath 1 takes in the same cycle (``PartnerAlignedWithWord``).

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
   * - read (``rd_valid_o``) and its stage factor claimed (``tw_claim_o``), which needs ``tw_avail_i``
     - t
   * - the switcher picks a write against the read's bank
     - t
   * - the read and that write reach the banks
     - t + 2
   * - read word at the butterfly (``SpmStageReadLatency``)
     - t + 4
   * - factor popped (``tw_pop_o``)
     - t + 12
   * - tag leaves the generator (``swr_valid_o``)
     - t + 19
   * - tag at the switcher, behind the route's register
     - t + 20
   * - twisted load word (``tl_valid_o``) and its claim
     - u
   * - load factor popped (``tw_ld_pop_o``)
     - u + 8
   * - load tag leaves the generator
     - u + 15

A pass ends (``done_o``) when its writes have been counted. Datapath 1's fused
stage writes nothing and ends when its reads have drained, a store ends after
its last read, and an aborted pass ends 32 quiet cycles after its pipeline has
emptied. Datapath 1 stalls on the same ``tw_avail_i`` as datapath 0, so the
two stay in lockstep without claiming factors.

The sequencer sends a pass abort (``pass_abort_o``) from a register, so the
address generator, the route of datapath 0 and the switcher of datapath 1
see it one cycle after the phase raised it, and a generator may issue one
more read in that cycle. The abort is held until the aborted pass has ended,
so it stays one cycle past that done at the generator, which is then idle.
No pass is offered to a generator while its abort is raised or still on its
way (``OfferApartFromAbort`` in ``mk_seq``), so a late abort never reaches
the next pass. The phases that free a generator or a scratchpad on a done
offer the next pass two cycles later at the earliest, for example a load
after the store pass's release of scratchpad 0.

The schedule model (``dv/unit/agu/schedule.py``) replays every pass through a
write-back queue that holds a word while its bank is read. With reads
starting 20 to 39 cycles ahead of the switcher output, at most 1 word waits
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
cycle ahead of the bank FIFO and the write register one behind it, so a
group's first write follows its last input word by four cycles (``make
unit-swr``).

Write-back
----------

Every switcher output word waits in a 32-entry FIFO of its destination bank
(``mk_swr``), and in every cycle the older head whose bank is not being read
is popped into the write register, which drives the scratchpad's write port
in the next cycle. The pick needs the stage read of its own cycle, which
arrives late through the route, so the write leaves a register and the pick
has the rest of the period. The scratchpad in turn gives stage reads one
more register before its banks than writes, loads and store reads, so a
stage read reaches its bank in the same cycle as the write picked against
it, two cycles after the read left the address generator. A write on the
scratchpad's port therefore never shares a bank with the stage read of the
cycle before (``BankRule`` in ``mk_swr``, ``StageWriteOtherBank`` in
``mk_spm``), and no bank is asked twice in one cycle (``OneAccessPerBank``).
Stage and store reads share the scratchpad's read pipeline behind that
register. A stage pass drains its whole pipeline before the next pass reads,
so the two never meet there (``OneReadInPipeline``). The extra register and
the write register cost two cycles per pass.

A word that arrives while nothing can be written adds to the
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
pick), so the backlog never passes 32 words and no FIFO overflows, whatever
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

A flush stops the picks at once, but a word already in the write register
still leaves in the flush cycle. It belongs to the aborted pass and lands in
the scratchpad long before that pass ends, 32 quiet cycles later, so no later
pass can see it. The switcher's ``empty_o`` leaves a register too. It is set
one cycle after the last write has left, and cleared in the cycle after the
first word comes in.

Twiddle generator
-----------------

``mk_twg`` turns each request into sixteen lane factors. Its exponents count
in ψ' = 7^((p−1)/2^19), the ψ of the largest four-step job at 2^18 points, so
ψ = ψ'^4. The table above gives exponents in ψ, and the request formers
(``mk_agu_twreq`` and the twist requests of ``mk_agu_load``) multiply them by
four on the way out, which leaves every factor as it was. Every lane works out
its own ψ' exponent x (E·l for TwPower, E + 2,048·e_l for TwRho, E for
TwShift), reads ψ'^x[5:0] and ψ'^(64·x[12:6]) from its own copy of a 64-entry
and a 128-entry table of ψ' powers, multiplies them in one lane multiplier,
and shifts the product by 2^(39·x[18:13]) together with the TwShift amount
(shift + step·l) in one shift-and-reduce unit. The tables have to cover 13
exponent bits, because ψ'^4096 has order 128 and only roots of order up to 64
are powers of two, and 64 + 128 entries is the least that one multiplier
allows. The plan had one base multiply followed by a tree of lane powers. We
take the per-lane tables instead, because with the same count of sixteen
multipliers it needs no delay lines, has the same latency for every request
kind, and brings the latency down to 15 cycles (16 in the stage channel,
whose request register is described below). The price is sixteen copies
of the two constant tables (``rtl/mk_twg_rom.sv``, generated by
``rtl/gen/mk_twg_rom.py``).

The request stage only works out the exponents. The rotation amount of each
lane takes the next two cycles, beside the table lookup: the first sums
shift + step·l mod 192 and looks up 39·x[18:13] mod 192 in a small table, and
the second adds the two. Done in one cycle with six bits of turns, the sum
left at most 40 ps of slack in the load channels, and missed the clock when
written with the table, because the synthesis tool built it as ripple
chains. The amount then waits for the multiplier in a
delay line, so the latency stays the same. The shift unit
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

Two more requests serve the passes of the four-step jobs, and only the stage
channel takes them. A request names N2 = 2^split, the count of segments, and
every lane gets ψ'^x with x taken mod 2^19:

.. list-table::
   :header-rows: 1

   * - Request
     - Exponent of lane l
     - Fields used
   * - ``TwCross``
     - x = m·(exp + g·2^step), with m = l mod N2 and g = l div N2, or when
       negacyclic m = l mod 2·N2 where that is odd (and 0 where it is even)
       and g = l div 2·N2
     - exp, step, split, negacyclic
   * - ``TwFinal``
     - x = exp − l·m·2^(14−split), with m = 2·segment + negacyclic, and the
       factor times 2^shift
     - exp, shift, split, segment, negacyclic

``TwCross`` is the cross twiddle of a chunk load word, with exp = E and
step = log2 D of the table "Lane factors" below. For example, word j of
chunk c of a cyclic forward cross at N = 2^18 (u = 2, R = 1,024) asks for
exp = 2·(4,096·c + j) and step 11, and lane 6 (g = 1, m = 2) gets
ω_N^(2·(4,096·c + 1,024 + j)). The even lanes of a negacyclic word get one,
since the switcher drops what they hold. A step of 19 or more makes the
group term vanish, which gives the inverse cross shift of a negacyclic job,
ψ_N^(−N1·(l mod N2)), from exp = −2^(18−split) and step 19.

``TwFinal`` is the final factor x = E + F·l of a sub-job, with
F = −m·2^(14−split), and it serves every final factor of the table. Those of
the cyclic and NTT_INV sub-jobs, and the negacyclic ones at N2 = 2, have
lane ratios that are shifts, so they can also go as ``TwShift``. At N2 = 4
the negacyclic lane ratio ψ_64^(−m) has order 128 and is not a power of two,
so only ``TwFinal`` forms it. For example, sub-job k2 = 1 of a
POLY_NEGACYCLIC job at N = 2^18 (N1 = 2^16, N2 = 4) asks in word j of its
last inverse stage for ``TwFinal`` with exp = −3j, shift 174, split 2,
segment 1 and negacyclic set, and lane l gets N^−1·ψ_N^(−3·(4,096·l + j)),
since ψ_N = ψ' at this size.

Every request gives lane l the exponent x = exp·i + b, with a power index i
and an offset b: i = l for ``TwPower`` and m for ``TwCross`` (1
otherwise), and b the ``TwRho`` offset, the ``TwCross`` group term or the
``TwFinal`` ramp (0 otherwise). The stage channel takes the request into a
plain register as it arrives and decodes i and b from that register into a
second one. The next cycle picks exp·i from the sixteen shared products by a
one-hot index and adds b, in one adder per lane. The decode has to sit in
front of the register that feeds the adders, because decoded behind it the
op's selects reached the adders that synthesis shares between the ops
290 ps too late. It cannot sit at the port either. The route's request
arrives 1,100 ps into the cycle (its split budget), and the unit's clock
tree reaches its registers about 670 ps after the port, so every input path
carries about 570 ps of hold buffers. With the decode behind those buffers,
the request missed setup by 47 ps at the slow corner. The request and
decode registers load in every cycle, since only the cycle after an accept
reads them, which keeps the flush and credit logic off their inputs. The
load channels take their requests into a register in the same way.

The factor words wait in a 64-word FIFO built on a two-port register-file
macro. Requests are accepted only while the FIFO has room for every request
in flight, so the generator runs ahead of the datapath from the start of a
job and the first read of a pass never waits for it.

The route's request valid, claim and pop are late as well, and we keep them
off the count logic. The ready flag is a register of its own, which picks
among compares of the credit count worked out a cycle ahead, and the count
follows a cycle behind from the registered accept and pop. A claim is
counted from its own register a cycle after it comes, so the avail flag
takes the avails of the last two cycles as claims still on their way, and it
may drop a cycle earlier when only a few words wait. The FIFO decides its
RAM reads and its bypass from registered counts, which keeps the pop off the
RAM enables and off the select in front of the head registers, and its head
of three registers still gives one pop a cycle. Its push and pop are not
gated by the flush, which clears every count and the FIFO in the same
cycle, so the flush stays off the head registers. A load channel can see a
pop in the cycle of an abort's flush after its FIFO has emptied, so the
FIFO takes a pop only while it holds a word. Gated by the flush instead, the
pop missed setup by 11.6 ps at the slow corner on the head registers. Each scratchpad has a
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
consumer's ready goes through a register in the sequencer's store phase
before it reaches the address generator, which registers each read
(``st_valid_o``). So a ready given in cycle t lets the generator read in
cycle t + 1, the consumer sees that read on its issue input in cycle t + 2,
and the word leaves the scratchpad ``SpmReadLatency`` (3) cycles after the
read, in cycle t + 5. Store reads skip the extra register that stage reads
take before the banks (section Write-back).

Both consumers count every read from its ready until its word arrives,
learning of each read from the address generator's register, so neither
relies on the latency. When a consumer gives its ready it cannot yet tell
whether its ready of the cycle before was used, so it charges three reads in
advance: the one its issue input shows now, the one its last ready may have
granted, and the one the new ready may grant. The point packer holds words
in a FIFO of 7 and never takes more reads than the FIFO has room for. Carry
resolution charges each read the 16 digits of b bits that it adds to the
output queue, from the ready until the gearbox has taken the word, and gives
its ready only while the queue has room for every word charged. Both depths
are chosen so that five cycles from ready to word keep the store at full
rate, and a longer path only slows it. The assertions ``PointIssuedOnReady``
and ``IssueOnReady`` check that every read shows two cycles after a ready.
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


Four-step transforms
--------------------

A job of N = N1·N2 points, with N1 = 2^MaxLogN and N2 = 2 or 4, runs as
chunk passes through external memory and N2 ordinary sub-jobs of N1 points.
Point n = n1 + N1·n2 sits in segment n2, and output k = N2·k1 + k2. The
scratch area holds R0 and, for two-operand jobs, R1, each of N points. Every
pass works in chunks of C points, 16,384 or N1 where that is smaller, which
is N1/4 in the default build and N1 in the layout build. Chunk c takes the
Q = C/N2 consecutive points c·Q … c·Q + Q − 1 of every segment. A chunk is
loaded through datapath 0 into one scratchpad and then stored, and chunks
alternate between the two scratchpads, so one chunk's store runs beside the
next chunk's load. Datapath 0 serves one chunk at a time. Its route to a
scratchpad turns for the next chunk only after every write of the previous
chunk has been counted, because the route also selects the tags, modes,
twiddle claims and pops of the words still in the datapath. The next chunk's
beats wait in the DMA's gather buffer meanwhile.

.. list-table:: Steps of a large job
   :header-rows: 1

   * - Job
     - Steps, in order
   * - INT_MUL
     - forward cross A → R0, forward cross B → R1, for each k2 a POLY_CYCLIC
       sub-job at N1 on segment k2 of R0 and R1 into segment k2 of R0,
       inverse cross R0 → R1, carry R1 → result bytes
   * - POLY_CYCLIC, POLY_NEGACYCLIC
     - forward cross A → R0, forward cross B → R1, N2 sub-products as above,
       inverse cross R0 → result
   * - NTT_FWD
     - forward cross x → R0, NTT_FWD sub-jobs in place, interleave R0 → result
   * - NTT_INV
     - de-interleave x → R0, NTT_INV sub-jobs in place, inverse cross R0 → result

The schedule model (``dv/unit/agu/fstep_schedule.py``, ``make fstep-model``)
runs every step of every job type word by word at N2 = 2 and 4, with full and
short operands, and compares the results with Python's integer product and
with a radix-2 transform and direct sums at a few points. It runs N1 = 256
with chunks of N1, and N1 = 4,096 both with chunks of N1, as in the layout
build, and with chunks of N1/4, as in the default build. ``INT_MUL`` runs at
b_max and at a random width, and at N2 = 4 also at b = 23 and 9. The sub-jobs
in it are ideal N1-point transforms, except that their final factor is
formed word by word from the requests below. The same requests are also run
through the last pass of ``schedule.py`` at both sizes. ``make test`` runs
the quick form, N1 = 256 only.

Lane plans
~~~~~~~~~~

The DMA fills each lane of a load word from a byte run of its own, as it does
for an ordinary load. A lane of a cross or interleave pass reads R points per
chunk (R = C/16, or R' = C/8 for the negacyclic forward cross) and the chunk
has that many load words. In the table, g is the lane's group within the
chunk. Lane base addresses follow from three strides, of N1 points between
segments, R (or R') points between groups and Q points per chunk. A point
takes 8 bytes, so the strides of a point source are 8·N1, 8·R and 8·Q bytes.
A digit of an integer operand takes b bits, so there they are b·N1/8, b·R/8
and b·Q/8 bytes, whole bytes because N1, R and Q are multiples of 8.

.. list-table:: Load words of a chunk
   :header-rows: 1

   * - Pass
     - Lane l
     - Lane reads
     - Zero lanes
   * - forward cross, cyclic, and inverse cross
     - l = N2·g + n2, g < 16/N2
     - segment n2, n1 = c·Q + g·R + j in word j
     - integer operands: every lane with n2 ≥ N2/2
   * - forward cross, negacyclic
     - l = 2·N2·g + i, g < 8/N2
     - segment i, n1 = c·Q + g·R' + j, for i < N2
     - i ≥ N2
   * - interleave
     - l = (16/N2)·k2 + g
     - segment k2, k1 = c·Q + g·R + j
     - none
   * - de-interleave, carry
     - linear
     - word w holds points c·C + 16·w … c·C + 16·w + 15 (two consecutive beats)
     - none

For example, an ``INT_MUL`` at N = 262,144 with b = 23 has operands of up to
376,832 bytes. Lane 1 of chunk 0 (g = 0, n2 = 1) starts at digit 65,536,
which is byte 188,416, and lane 4 (g = 1) at byte 2,944. Every lane is cut at
the operand's end and zero-filled past it, as ordinary lanes are, and a lane
that starts past the end is a zero lane. The model forms every lane base from
the strides and checks it against the lane's first digit.

Lane positions relative to the source's first beat reach 8·N bytes plus the
start offset inside a beat, which is MaxLogN + 6 bits, two more than an
ordinary load needs (the model checks the width at N1 = 4,096 and 65,536).

Lanes could also start a sixteenth of N apart (n1 = g·N/16 + c·R + j), which
the model runs as well. The results are the same, but a chunk then stores 16
runs of R points instead of N2 runs of Q, and the cross twiddle still needs
per-lane exponents, so we keep the groups inside the chunk.

Datapath and switcher
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Modes of a chunk load word
   :header-rows: 1

   * - Pass
     - Butterfly
     - Lane multiplier
     - Switcher, groups of consecutive load words
   * - forward cross, cyclic
     - forward radix N2, groups of N2 neighbouring lanes
     - cross twiddle
     - transpose, f = 0
   * - forward cross, negacyclic
     - forward radix 2·N2 on the half-filled word
     - cross twiddle on odd lanes
     - transpose, f = 0, even output words dropped
   * - inverse cross
     - inverse radix N2
     - one, or the segment shift of a negacyclic job
     - transpose, f = 0
   * - interleave
     - bypass
     - one
     - exchange inverse, radix 16/N2, f = 0
   * - de-interleave
     - bypass
     - one
     - exchange inverse, radix N2, f = 0
   * - carry
     - not used, words go straight to the scratchpad at loc = w
     -
     -

Each load word goes to the switcher tagged with its row j in the chunk as its
loc. The radix 2 and 4 butterflies put output k2 of the group starting at
lane N2·g on lane N2·g + k2, so word j leaves the multipliers with point n1 =
c·Q + g·R + j of output segment k2 in lane N2·g + k2, and the transposition of
16 words gives words of 16 consecutive n1 of one (g, k2).

A negacyclic job has to multiply segment n2 by ψ_N^(N1·n2) before the cross
butterfly. No unit sits there, and the trees of ``mk_bu`` cannot take that
shift (tree 0 has no rotation at all), so we use
Σ ψ_N^(N1·n2·(2k2+1))·x_n2, which is output 2k2 + 1 of a radix-2·N2 transform
of x_0 … x_(N2−1) followed by N2 zeros. The DMA leaves lanes 2·N2·g + N2 …
2·N2·g + 2·N2 − 1 zero, and the forward radix-4 (N2 = 2) or radix-8 (N2 = 4)
butterfly, whose outputs are in natural order, puts A'_k2 on the odd lane
2·N2·g + 2·k2 + 1. A word then carries 8 points, which is exactly one beat,
so this pass needs datapath 0 at one word per cycle to keep up with the bus.
After the transposition only the odd output words q hold points, and they
are written at loc = 8·(j >> 4) + (q >> 1).

The exchange inverse of radix r builds lane a·(16/r) + e of output word d
from lane e·r + d of row a. For the interleave, r = 16/N2, and lane e·r + d
of row a of the group starting at row j0 holds segment e at
k1 = c·Q + d·R + j0 + a, so output word d holds the 16 consecutive result
points from N2·(c·Q + d·R + j0). For the de-interleave, r = N2 and output
word d holds 16 consecutive points of segment d.

Chunk loads run on datapath 0 in every build, so the default build has
``mk_dp_route`` as well, with the routes ``RouteSpm0`` and ``RouteSpm1``
only and no side path. Datapath 1 stays on address generator 1 and
scratchpad 1. While the route is ``RouteSpm1``, address generator 1 drives
chunk load words into datapath 0, and scratchpad 1's write port, address
generator 1's write count and write-back room and the stage twiddle channel
follow datapath 0. Datapath 1's feed holds its valids off on that route,
because it sees the same tags and load words. A chunk is stored from either
scratchpad. The sequencer names the one being stored (``st_spm_o``), only
its address generator gets the store ready, and the point packer and carry
resolution take its store word through the store select
(``mk_store_select``).

Factors
~~~~~~~

Every factor is ρ^x·2^s, where ρ = 7^((p−1)/2^19) is the root of order
2^(MaxLogNLimit + 3) in every build. With u = 2^19/N we have ω_N = ρ^u and
ψ_N = ρ^(u/2). In the table, k = l mod N2 and g = l div N2 for a cyclic cross
word, and l = 2·N2·g + 2·k + 1 for a negacyclic one.

.. list-table:: Lane factors
   :header-rows: 1

   * - Factor
     - Lane exponent x, shift s
     - Form
   * - forward cross, cyclic, word j of chunk c
     - x = k·(E + g·D), E = u·(c·Q + j), D = u·R, s = 0
     - per-lane exponents (new request TwCross)
   * - forward cross, negacyclic
     - x = (2k + 1)·(E + g·D), E = (u/2)·(c·Q + j), D = (u/2)·R', s = 0, on
       odd lanes only
     - per-lane exponents (TwCross, odd lanes)
   * - inverse cross, negacyclic
     - x = −(l mod N2)·2^(18 − log2 N2), which is 2^(−48·n2) for N2 = 2 and
       2^(−120·n2) for N2 = 4
     - a shift per lane, but not shift + step·l (TwCross with D = 0)
   * - final factor, cyclic and NTT_INV
     - x = −u·k2·base, s = 192 − log2 N + σ·l, 2^σ = ω_N^(−k2·N1/16), that is
       σ = −78·k2 (N2 = 2) or −39·k2 (N2 = 4) mod 192
     - base times lane shift (TwShift)
   * - final factor, negacyclic, N2 = 2
     - x = −(u/2)·(2k2 + 1)·base, s = 192 − log2 N + σ·l, σ = −39·(2k2 + 1)
       mod 192
     - base times lane shift (TwShift)
   * - final factor, negacyclic, N2 = 4
     - x = −(u/2)·(2k2 + 1)·(base + l·N1/16), s = 192 − log2 N
     - per-lane exponents (TwFinal, x = E + F·l)

The cross twiddle is never a base times lane shifts, because k changes from
lane to lane inside a group. D is a power of two, so each lane forms its
exponent from E with a shift and an add, much as TwPower forms E·l.

The final factor replaces N1^−1 in the sub-job's last pass, where lane l of
the word read at loc holds n1 = base + l·N1/16. After a product, base = loc.
After NTT_INV, whose last pass is forward-structured, base is loc with its
radix-16 digits in reverse order. The model checks both rules at
N1 = 256, 4,096 and 65,536. For the negacyclic factor at N2 = 4 the lane
ratio ψ_N^(−(2k2+1)·N1/16) has order 128, so it is not a power of two. Its
square is, so the factor can also be formed from two bases, E on even lanes
and E + F on odd lanes, with the shift 192 − log2 N + σ'·(l >> 1) and
σ' = −39·(2k2 + 1) mod 192. The model runs both forms.

Store runs
~~~~~~~~~~

A chunk's store reads its words from the scratchpad in the order below and
writes them as runs of consecutive points. The store counter w runs from the
first run to the last, and inside a run over the groups and then the words
of a group.

.. list-table:: Store of a chunk
   :header-rows: 1

   * - Pass
     - Runs
     - Run address
     - loc of the next word
   * - forward cross, cyclic, and inverse cross
     - N2 runs of Q points
     - destination + 8·(N1·k2 + c·Q)
     - 16·i + N2·g + k2, g outer, i < R/16 inner
   * - forward cross, negacyclic
     - N2 runs of Q points
     - as above
     - 8·i + N2·g + k2, g < 8/N2 outer, i < R'/16 inner
   * - interleave
     - one run of C points
     - destination + 8·c·C
     - w rotated left by log2(16/N2) bits
   * - de-interleave
     - N2 runs of Q points
     - destination + 8·(N1·d + c·Q)
     - w rotated left by log2 N2 bits
   * - carry
     - words in order into ``mk_crr``
     -
     - w

For example, at N1 = 65,536 and N2 = 4 a chunk holds 16,384 points, Q is
4,096 and R is 1,024. Lane 5 of a forward cross (g = 1, n2 = 1) reads
points 65,536 + 4,096·c + 1,024 … 65,536 + 4,096·c + 2,047, and its store
writes four runs of 32 KiB.

Cycle model
~~~~~~~~~~~

The cycle model replays the steps at the bus level. Reads return one beat per
cycle 200 cycles after issue, in issue order, and the 32 reads in flight
cover that latency. Writes take one beat per cycle, and the write response
comes with the last beat, as in the testbench's memory model
(``--b-latency`` changes it). ``make fstep-model`` gives the figures below.

In ``mk_dma`` a lane read returns its beat three cycles after the unpacker
picks the lane. The pick loads the unpacker's request register, the read path
reads the slot's RAM in the next cycle, and it registers the selected data in
the cycle after that, so that the data leaves the read path from a register.
Each unpacker keeps up to three reads in flight on credits, one for each of
these cycles, so the reads still go at one per cycle. The model returns a
beat in the cycle after its read.

Each load is run cycle by cycle through the rules of ``mk_dma_unpack``. A
round takes one of the gather buffer's three slots before its reads issue,
and its beats arrive lane by lane. Each lane keeps a window of two beats,
refilled by one lane read per cycle, and a step is taken once every lane
holds its next bits. A chunk load steps one word per cycle into datapath 0,
while an ordinary load steps two words into the scratchpad. A round's slot is
released when every lane has read its beats of it. The unpacker cannot start
a round before the round's last lane has its first beat, so the last word of
a load leaves the unpacker well after the last beat:

.. list-table:: Last beat to last word, beats back to back
   :header-rows: 1

   * - Load
     - Beats
     - Cycles after the last beat
   * - point chunk, 16 lanes, rounds of 16 beats
     - 2,048
     - 236
   * - negacyclic cross chunk, 8 lanes, rounds of 16 beats
     - 2,048, spread over 2,328 cycles
     - 122
   * - integer chunk, 8 lanes, rounds of 32 beats, b = 9
     - 144
     - 1,009
   * - integer chunk, b = 23
     - 368
     - 883
   * - sub-job load of 65,536 points
     - 8,192
     - 232

The figures are for the default build's chunk of 16,384 points. An integer
chunk is bound by datapath 0, which takes its 1,024 words at one per cycle
from only 144 beats at b = 9. Only the first chunk of the pass shows it,
because every chunk's store writes 2,048 beats. The negacyclic chunk is bound by the unpacker, which
needs one lane read per word there, and by its slots, which hold only 384
beats of 8 lanes.

A word reaches the scratchpad 36 cycles after it leaves the unpacker
(butterfly, multipliers, one switcher group and the write-back). The chunk's
store starts when its last word is written, and its first W beat follows 25
cycles later. The scratchpad is free again when the store ends. A chunk load
issues its reads once its scratchpad is free, the step's read-after-write
wait is over and the previous chunk's last round has its slot. Its words
enter the datapath once the previous chunk's writes have been counted. A
step waits for the write responses of every earlier step that wrote what it
reads, and a pass starts while the previous one drains. Sub-jobs take the
measured 33,087 cycles for NTT + INTT at N1 = 65,536 and 1,777 at 4,096 (a
single transform half of that), with loads and stores at the bus rate and
the ordinary rules, so a sub-product's B load runs under the previous
sub-product's inverse phase.

.. list-table:: INT_MUL of two 1,179,648-bit operands at N = 2^18, b = 9, default build
   :header-rows: 1

   * - Step
     - Cycles added
     - Estimate before the model
     - Bus use
   * - forward cross A and B
     - 34,182 + 32,768
     - 67,600
     - writes 95.9 % and 94.1 %
   * - sub-product 0
     - 56,106
     - 57,700
     -
   * - sub-products 1 to 3
     - 49,962 each
     - 49,500 each
     -
   * - inverse cross
     - 38,838
     - 34,800
     - reads and writes 84.4 %
   * - carry
     - 34,021
     - 36,900
     - reads 96.3 %
   * - whole job, first read to last write response
     - 345,801
     - about 345,000
     -

The descriptor fetch and the completion record are not in these figures. A
point pass settles at about (2·2,048 + 200 + 236 + 36 + 25)/2 ≈ 2,300 cycles
per chunk, 89 % of the bus, because a chunk cannot load before the store two
chunks back has emptied its scratchpad. The inverse cross pass, with its
first load and last store, uses 84.4 %. Holding the route until the previous
chunk's writes are counted costs 36 cycles on this job and at most 81 on any
job of the table of other jobs, against a route that waits only for the
previous chunk's last word to leave the unpacker. Issuing a chunk's reads
200 cycles before its scratchpad is free, with the beats held in the gather
buffer, would save 1,400 cycles (344,401), all in the inverse cross pass, so
we leave it out.

.. list-table:: The same job with other chunk sizes
   :header-rows: 1

   * - Chunk
     - Cycles
   * - N1/64 (1,024 points)
     - 462,558
   * - N1/32
     - 397,534
   * - N1/16
     - 358,811
   * - N1/8
     - 348,690
   * - N1/4
     - 345,801
   * - N1/2
     - 345,959
   * - N1
     - 349,061

Smaller chunks pay the latency, the unpacker's tail and the store start once
more per chunk, and larger ones leave more of the last store and the first
load exposed at the three points where a step must wait for the previous
one's writes (sub-product 0 after B's pass, the inverse cross after the last
sub-product, and the carry after the inverse cross). The best size depends
on the build and a little on the job:

.. list-table:: Chunk size by job (INT_MUL with N/2 digits of b_max bits)
   :header-rows: 1

   * - Job
     - 2^18, N1/8
     - 2^18, N1/4
     - 2^18, N1/2
     - 2^14 (layout), N1/4
     - 2^14 (layout), N1/2
     - 2^14 (layout), N1
   * - INT_MUL
     - 348,788
     - 345,899
     - 345,959
     - 30,070
     - 26,246
     - 24,273
   * - POLY_CYCLIC
     - 331,270
     - 320,366
     - 316,450
     - 28,830
     - 25,970
     - 23,378
   * - POLY_NEGACYCLIC
     - 331,462
     - 323,067
     - 322,357
     - 29,054
     - 25,186
     - 23,209
   * - NTT_FWD
     - 217,188
     - 211,284
     - 211,404
     - 19,880
     - 18,144
     - 16,716
   * - NTT_INV
     - 213,398
     - 209,366
     - 210,422
     - 18,978
     - 17,186
     - 16,202

We take chunks of 16,384 points, or N1 where that is smaller. In the default
build that is N1/4, the fastest size for ``INT_MUL`` and the NTT jobs. N1/2
saves up to 1.2 % on the polynomial jobs at 2^18 but costs up to 2.4 % on
the other jobs at 2^17 (the model prints every job at both sizes). In the
layout build a chunk of N1/4 would be only 1,024 points, 128 beats each way,
and chunks of N1 save 10 to 20 % on every job at 2^13 and 2^14. A layout-build chunk of 4,096 points gives each lane 256 points,
two rounds of 16 beats. The lane plans and store maps are written in C, R
and Q, so they stay as they are.

Negacyclic cross loads keep the rounds of 16 beats that point loads use.
Only 8 of their lanes carry points, so their three slots hold only 384 beats
and the reads wait for slots. Rounds of 32 beats on 8 lanes, as integer
loads use, keep the reads at the bus rate, but the unpacker then still
needs one lane read per word, and every lane empties its window in the same
step, so the last word comes 354 cycles after the last beat. They would save
0.25 % on ``POLY_NEGACYCLIC`` in the default build (322,254 cycles at 2^18)
and cost 1.0 to 1.2 % in the layout build, so the DMA keeps one round size
for points.

.. list-table:: Other jobs (INT_MUL with N/2 digits of b_max bits)
   :header-rows: 1

   * - Job
     - 2^17
     - 2^18
     - 2^13 (layout)
     - 2^14 (layout)
   * - INT_MUL
     - 178,451
     - 345,899
     - 12,914
     - 24,273
   * - POLY_CYCLIC
     - 165,326
     - 320,366
     - 12,247
     - 23,378
   * - POLY_NEGACYCLIC
     - 166,675
     - 323,067
     - 12,194
     - 23,209
   * - NTT_FWD
     - 107,736
     - 211,284
     - 8,916
     - 16,716
   * - NTT_INV
     - 106,754
     - 209,366
     - 8,636
     - 16,202

The NTT jobs run their sub-jobs one after another on scratchpad 0, each
loading only after the previous store has emptied it, as ordinary NTT jobs
do.

Failed steps
~~~~~~~~~~~~

A step of a large job that fails keeps the later steps waiting in the
sequencer until its done record has reached ``mk_fstep``. An ordinary job
that fails before its store releases the read-after-write wait as soon as
its status is set, but a later step then could read before ``mk_fstep`` has
seen the error and raised ``seq_abort_o``. For example, if sub-product 1 of
a ``POLY_CYCLIC`` at N = 2·N1 finds a double-bit error in its inverse phase,
the inverse cross would start reading R0 while sub-product 1 drains. The job
has failed already, so the longer wait costs nothing.

New modes per unit
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - New for large jobs
   * - ``mk_dma``
     - Chunk loads with per-lane bases from a segment stride, a group stride
       and a chunk stride of N1, R (or R') and Q points, 8 bytes a point or
       b/8 bytes a digit, in the lane orders of the lane plan table, with
       zero lanes set by the plan. Integer chunk loads use the lanes of
       segments below N2/2. Relative lane positions of ``mk_dma_issue``
       two bits wider (MaxLogN + 6), and ``LoadSizeRange`` admits the
       large log_n of chunk loads. Linear loads, two consecutive beats to a
       word, for the de-interleave and the carry. Chunk loads hand one word
       per cycle to datapath 0 instead of two to the scratchpad. Round slots
       of ``mk_dma_rd`` go to chunk loads in chunk order (``mk_dma_order``):
       a chunk's load gets its first slot only after the previous chunk's
       last round has been granted, while ordinary A and B loads keep the
       alternating grants. Stores of N2 runs (or one) with a base per run, and the point
       packer takes the store word of the scratchpad being stored. Scratch
       addresses as load source and store destination.
   * - ``mk_engine``, ``mk_dp_route``
     - A route for datapath 0 in the default build too (today ``g_direct``
       wires datapath d to scratchpad d and ``RouteFixed`` requires
       ``RouteSpm0``), so chunk loads reach scratchpad 1 while datapath 1
       stays on scratchpad 1 for sub-products. The point packer and
       ``mk_crr`` take ``spm_st_data`` of the scratchpad being stored
       instead of scratchpad 0's, and ``st_ready`` goes to both address
       generators.
   * - ``mk_agu``
     - Chunk loads tag word j with loc = j. Four store maps of the store
       table. The TwCross request of each chunk load word. In a sub-job's
       last pass, the final factor request: TwShift with the exponent from
       base(loc) and k2, or TwFinal, with base the digit-reversed loc after
       NTT_INV.
   * - ``mk_bu``
     - Forward radix 2, 4 and 8 and inverse radix 2 and 4 on load words
       (today a load word must bypass). The trees and lane order are
       unchanged.
   * - ``mk_twg``
     - Root ρ of order 2^19, 19-bit exponents. The lane tables cover
       x[12:0], for example 128 entries for x[6:0] and 64 for x[12:7], and
       the rotation is 39·x[18:13] plus the TwShift amount, because
       ρ^8192 = 2^39 while ρ^4096 has order 128 and is no power of two. That
       is 64 more constants per lane, 1,024 in all, in ``mk_twg_rom`` and
       its generator, and the existing requests scale their ψ exponents by
       4. The layout build's area and the lookup stage's timing are to be
       checked again. TwCross, x = m_l·(E + g_l·D) with m_l = l mod N2 (or
       2k + 1 on odd lanes) and D a power of two. TwFinal, x = E + F·l, for
       the negacyclic final factor at N2 = 4. Chunk factors come from the
       per-lane path into the stage FIFO of datapath 0, because the load
       channels form only a base times lane shifts.
   * - ``mk_swr``
     - Transpose and exchange inverse (radix 2, 4 and 8) on load words, which
       already arrive in group order. New: drop the even output words of a
       transpose and write output word q at loc = (group base >> 1) | (q >> 1).
   * - ``mk_crr``
     - Carry, gearbox bits and byte count kept from chunk to chunk of one
       step, with the overflow check after the last chunk only.
   * - ``mk_seq``
     - Chunk passes: each chunk a load through datapath 0 (to scratchpad 0 or
       1 by the route) and a store, alternating scratchpads, the next pass
       following on. A chunk load is handed to the other address generator,
       which turns the route, only after every write of the previous chunk
       has been counted. Stores from either scratchpad, with the store
       phase counting the store reads of either address generator for
       ``StoreWordInItsStore``. Read-after-write waits between steps by
       region, and a failed step of a large job holds the later steps until
       its done record has reached ``mk_fstep``. Sub-jobs as ordinary jobs
       with the final factor in the last pass.

Chunk commands
~~~~~~~~~~~~~~

A chunk pass reaches the address generator as an ordinary load or store
command whose ``chunk`` field (``mk_pkg::chunk_cmd_t``) is set. The command's
log_n is log2 N1, and a chunk of C points is C/16 words of the scratchpad
(1,024 in the default build, 256 in the layout build). The ``large_job``
field (``mk_pkg::pass_large_t``) carries what the factors of a large job
need, and every other field of the command is zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``chunk.pass``
     - ``ChunkCross``, ``ChunkCrossNegacyclic``, ``ChunkCrossInverse``,
       ``ChunkInterleave``, ``ChunkDeinterleave`` or ``ChunkCarry``, and
       ``ChunkOff`` for every ordinary pass
   * - ``chunk.split_log``
     - log2 N2, 1 or 2
   * - ``large_job.chunk``
     - the chunk index c of a chunk load
   * - ``large_job.negacyclic``
     - set for the inverse cross and the sub-jobs of a negacyclic job
   * - ``large_job.sub_job``, ``large_job.split_log``, ``large_job.segment``
     - set on the passes of a sub-job, which is an ordinary command otherwise,
       with N2 and its segment k2

A chunk load of any pass but the carry takes one word per cycle on load slot
0 and sends it straight to datapath 0, tagged with loc = j for the j-th word
of the chunk. The butterfly and switcher modes are set from the table "Modes
of a chunk load word". The negacyclic forward cross takes C/8 words and
writes C/16. A carry chunk is a plain load into both banks at loc = w. The
pass ends when the switcher has written every word of the chunk.

The forward cross passes and the inverse cross of a negacyclic job request
one ``TwCross`` per load word on the stage channel, and their lane
multipliers take the factor (``MmFactor``). The other chunk loads multiply
by one. A request counter of its own runs ahead of the words in load order,
and each word waits for its factor before it enters the datapath, as a stage
read does. Its factor pops eight cycles later, when the word reaches the
multipliers. Both address generators request for their own chunk loads,
since both reach datapath 0. With u = 2^19/N, word j of chunk c asks for

.. list-table::
   :header-rows: 1

   * - Pass
     - exp
     - step
   * - forward cross, cyclic
     - u·(c·Q + j)
     - log2(u·R)
   * - forward cross, negacyclic
     - (u/2)·(c·Q + j)
     - log2((u/2)·R')
   * - inverse cross, negacyclic
     - −2^(18 − log2 N2), the same for every word
     - 19

Since Q and R are powers of two, c·Q + j is the chunk index above the word
index, and the exponent is that times a power of two. For example, word 5 of
chunk 3 of a cyclic forward cross at N1 = 4,096 and N2 = 2 (u = 64, Q = 2,048,
R = 256) asks for exp = 64·(3·2,048 + 5) = 393,536 and step 14.

In a sub-job's last inverse pass (the last pass of a product's inverse or
of ``NTT_INV``), the request of the word read at loc carries the final
factor of segment k2 in place of N1^−1, following the table "Lane factors".
With m = 2·k2 + negacyclic and base = loc after a product or the
digit-reversed loc after ``NTT_INV``, exp = −(u/2)·m·base and shift =
192 − log2 N. The cyclic and ``NTT_INV`` sub-jobs, and negacyclic ones at
N2 = 2, send ``TwShift`` with step −39·m·2^(1 − log2 N2) mod 192. A
negacyclic sub-job at N2 = 4 sends ``TwFinal`` with its split, segment and
negacyclic fields. Every other pass of a sub-job requests what an ordinary
job of N1 points does.

A chunk store reads loc in the order of the table "Store of a chunk". Each
of the four orders is a fixed permutation of the counter bits, so it reads
every word once. With W = log2 C − 4 loc bits and s = log2 N2:

.. list-table::
   :header-rows: 1

   * - Pass
     - loc from the store counter w
   * - cross and inverse cross
     - loc[s−1:0] = w[W−1:W−s], loc[3:s] = g, loc[W−1:4] = w[W−5:0],
       with g the 4 − s counter bits above the low W − 4
   * - negacyclic forward cross
     - loc[s−1:0] = w[W−1:W−s], loc[2:s] = g, loc[W−1:3] = w[W−4:0],
       with g the 3 − s counter bits above the low W − 3
   * - interleave
     - w rotated left by 4 − s bits
   * - de-interleave
     - w rotated left by s bits
   * - carry
     - w

For example, with chunks of 1,024 points at N1 = 4,096 and N2 = 4 (one of
the schedule model's cases) a cross store reads loc 0x00, 0x10, 0x20, 0x30,
0x04, 0x14 and so on, which is run k2 = 0 over the groups g and the four
words of each group. The layout build's chunks hold all 4,096 points, so
there a group has sixteen words and the store reads 0x00, 0x10 … 0xF0 and
then 0x04.

A chunk's store and the next load of the same scratchpad never overlap, as
for ordinary passes, because the address generator starts a pass only after
the previous one has ended. The store of chunk c therefore runs beside the
load of chunk c + 1 on the other scratchpad only.

The switcher's packed transpose (``pack_odd`` in ``swr_mode_t``, used with
a transpose at f = 0) drains only the odd output words q of each group of 16
and writes word q at loc = (j0 >> 1) | (q >> 1), where j0 is the first row of
the group. It takes 16 words in and writes 8, so the switcher's buffers
empty twice as fast as they fill.

``make unit-agu`` also runs ``tb_mk_agu_chunk``, which issues four chunks of
each pass at N1 = 4,096 and 65,536 and N2 = 2 and 4 to both address
generators and checks the load tags, the datapath modes, every loc written
once and read once per chunk, the store order and that no bank is read and
written in one cycle. It compares every twiddle request of the chunk loads,
the negacyclic inverse cross included, with the model's requests, and checks
that each word claims its factor as it enters the datapath and pops it eight
cycles later. It also aborts three chunk loads and one chunk store halfway
and then runs a whole chunk on the same scratchpad. Last, it runs the last
inverse pass of every sub-job at both sizes, N2 = 2 and 4 and every k2
(cyclic and negacyclic products and ``NTT_INV``), on the first address
generator, and compares its reads and final factor requests with the
model's. ``make unit-swr`` replays two chunks of each of these loads through
the switcher, with and without gaps and competing reads. The vectors of both
come from ``dv/unit/agu/chunk_vectors.py``, which takes the modes, the
switcher's writes, the store orders and the requests from the schedule
model. Before writing a request it checks that the lane exponents the
twiddle generator forms from it, by the request table above, are the
model's.

Steps in the sequencer
~~~~~~~~~~~~~~~~~~~~~~

``mk_fstep`` hands the steps to ``mk_seq`` as items of its job table. A
sub-job is an ordinary job of N1 points, and every pass command of it (loads,
stages and store) carries ``large_job`` with ``sub_job`` set, the split, its
segment and the negacyclic flag. The address generator uses them only in the
last inverse pass. A chunk step skips the sequencer's own checks, because its
log_n is the large job's and ``mk_fstep`` has checked that job already. The
load, compute and store phases stop at a chunk step until it has run and then
pass over it, so nothing behind it starts meanwhile.

The chunk engine ``mk_seq_chunk`` starts a chunk step once it is the oldest
item of the table, so every earlier step has had its writes answered. It
then owns both load slots, both address generators, the store, carry
resolution and the route. Chunk c uses DMA load slot, address generator and
scratchpad s = c mod 2, and each action waits as follows.

.. list-table::
   :header-rows: 1

   * - Action of chunk c
     - Starts when
   * - DMA load on slot s
     - chunk c − 1's load has been offered and scratchpad s is free, that
       is, chunk c − 2's store has ended
   * - load pass on address generator s
     - its DMA load has been offered, address generator s is idle and, except
       in the carry step, chunk c − 1's load pass has ended. The route turns
       to scratchpad s in the same cycle.
   * - store
     - chunk c's DMA load and load pass have ended and chunk c − 1's store has
       ended. The DMA store (or, in the carry step, ``crr_start_o``) comes
       first and the store pass of address generator s follows.
   * - end of the store
     - the store pass has ended, the DMA store (in the carry step, carry
       resolution's chunk) is done and no store read is in flight. Scratchpad
       s is free again.

So chunk c's store runs beside chunk c + 1's load, and the route never turns
while datapath 0 holds a word, because a load pass ends only after its last
write. ``st_spm_o`` names scratchpad s from the start of a chunk's store to
its end and is 0 otherwise. The carry step issues its one integer store when
it starts, then per chunk a linear load into the scratchpad and a store pass
into carry resolution with ``crr_chain_o`` on every chunk but the first and
``crr_more_o`` on every chunk but the last. A carry past the result is an
ECC_ERROR only at the end of the last chunk. The de-interleave's linear
loads stop at the operand's end, so a chunk past the end of a short operand
has a shorter length, down to zero.

An error of any load, store, read or carry check, or an abort of the step's
queue, stops the issue in the next cycle, once the step's status register
holds it, which keeps the error inputs off the wide command registers. In
the cycle of the error itself no pass offer is granted and carry resolution
is not started, and a DMA load or store offered then is aborted like the
rest. Offers not yet taken by an address generator are withdrawn, and loads,
passes and the store that were taken are aborted and waited for, along with
the store reads in flight. The abort of the store
also ends carry resolution's chain, and it is held until the store reads have
landed. The twiddle channel is then flushed and the step gives its record.
The chunk engine's outputs are flops, and the sequencer selects them by a
flop that is set while the engine runs, so the select adds one gate to the
existing paths.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The data check does not split lanes into AXI bursts, 4 KiB pages or DMA
rounds, and it starts every operand on a 64-byte boundary. It does not model
the scratchpad banks or the write-back FIFOs of chunk passes, ECC, errors or
aborts, and it has no notion of the one-datapath and no-carry builds.

The cycle model has no datapath or twiddle stalls and takes the sub-jobs'
times from the measurements above. It treats the two operand loads of a
sub-product as one stream, runs each load through the unpacker on its own
with every lane a whole number of beats, and lets a held chunk start its
lane reads only when its words may enter the datapath. Linear loads have no
lane rounds in it, because their DMA mode is still to be designed. It leaves
out 4 KiB page splits and the descriptor and completion traffic.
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
