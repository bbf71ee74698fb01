Detector bank
=============

The detector bank ``kr_det`` turns a sector's equalized samples into channel
LLRs and hard decisions. It contains ``DET_CORES`` max-log-MAP cores over a
16-state trellis for a programmable 5-tap target. The bank cuts the sample
stream into segments of 256 bits, hands them to the cores round-robin, and
returns one LLR per sample in stream order. The same unit is instantiated
twice. The inline bank has 16-lane streams and a zero a-priori input. The
global bank has 24-lane streams and more cores, and gets the decoder's
extrinsic LLRs.

This document defines the arithmetic bit for bit and the windowing exactly,
so that a model written from it can be compared with the RTL. A floating-point
max-log-MAP with the same windowing should agree with the RTL on nearly every
hard decision and on the LLRs within the rounding described below.

Parameters
----------

=============  =======  ========  ================================================
Parameter      Default  Range     Meaning
=============  =======  ========  ================================================
``LLR_W``      6        5 to 7    LLR width in bits, written ``W`` below
``DET_CORES``  10       6 to 24   Cores in the bank
``IO_LANES``   16       16 or 24  Samples per beat on every stream, written ``L``
=============  =======  ========  ================================================

The inline bank is built with ``DET_CORES`` of the design (6 to 12) and 16
lanes, and the global bank with ``GLOBAL_CORES`` (6 to 24) and 24 lanes.

``LMAX = 2^(W-1) - 1`` is the largest LLR magnitude.

Ports
-----

Every port is on ``clk``. A beat carries ``L`` consecutive samples, and lane 0
is the earliest in time.

================  ===  ============  ==============================================================
Port              Dir  Width         Description
================  ===  ============  ==============================================================
``clk``           in   1             Channel clock
``rst_n``         in   1             Asynchronous reset, active low
``start``         in   1             With an input beat: the beat is the first of a record
``target``        in   5 x 8         Target taps ``t0`` to ``t4``, signed, sampled with the start beat
``llr_scale``     in   8             LLR scale ``S``, unsigned, 5 fraction bits, sampled with the start beat
``in_valid``      in   1             Input beat valid
``in_ready``      out  1             Input beat accepted
``in_sample``     in   L x 8         Equalized samples, two's complement
``in_erasure``    in   L             Erasure flag per sample
``in_apriori``    in   L x W         A-priori LLR per sample, two's complement
``out_valid``     out  1             Output beat valid
``out_ready``     in   1             Output beat accepted
``out_llr``       out  L x W         Extrinsic LLRs, two's complement, ``-LMAX`` to ``LMAX``
``out_hard``      out  L             Hard decisions, 1 for a bit decided as 1
================  ===  ============  ==============================================================

Both streams are valid/ready. Data stays stable while valid is high and ready
is low. ``in_ready`` does not depend on ``in_valid`` in the same cycle. It is
low while ``rst_n`` is low and in the first cycle after reset, and
``out_valid`` is low in reset.

Stream
------

The input stream is a sequence of whole read records. A record is 37,792
samples (4,724 words of 8) counted from the first sample of the read, and
sample ``k`` is record bit ``k``. Every record starts with a new beat. At 16
lanes a record is 2,362 beats. At 24 lanes a beat is three words and a record
is 1,575 beats, so its last beat carries only two words. Lanes 16 to 23 of that
beat are padding (sample 0, erasure 1, a-priori 0), which the bank ignores
whatever their value. It holds the 37,712-bit sector (sector format
specification, section Sector on the media) with the read-gate lead before
it and the rest of the record after its postamble. The bank does not care
where the sector lies in the record. ``start`` must be set on the first beat
of every record and on no other beat. The bank counts beats
itself from reset, and ``start`` only marks where ``target`` and
``llr_scale`` are sampled. These two values hold for the whole record, even if
the ports change while the record is still in the cores.

The output stream carries exactly one LLR and one hard decision per input
sample, in the same order and in beats of the same ``L`` samples, with no gap
between records. Output beat ``n`` belongs to input beat ``n``. In the last
beat of a record at 24 lanes, lanes 16 to 23 are 0.

Trellis
-------

Let ``a[k]`` be the NRZ bit of sample ``k`` and ``x[k] = 2a[k] - 1``, so bit 1
is +1. The noiseless sample for the target is

.. code-block:: text

   yhat[k] = t0*x[k] + t1*x[k-1] + t2*x[k-2] + t3*x[k-3] + t4*x[k-4]

in the units of ``in_sample``. The target (16, 40, 40, 16, 0), used in the
examples below, gives noiseless samples from -112 to 112. The reset target of
the zone profiles, (16, 32, 0, -32, -16), gives -96 to 96.

The state after bit ``k`` is ``s[k] = a[k] + 2a[k-1] + 4a[k-2] + 8a[k-3]``.
A branch into step ``k`` is numbered by the five bits it spans,

.. code-block:: text

   j = a[k] + 2a[k-1] + 4a[k-2] + 8a[k-3] + 16a[k-4]      (0 to 31)

and it leaves state ``j >> 1`` and enters state ``j & 15``. Its ideal sample
``yhat_j`` follows from the formula above with the bits of ``j``. The bit
decided at step ``k`` is ``a[k] = j & 1``.

Branch metrics
--------------

Metrics are maximized. Path metrics count in half LLR units (one fraction
bit). For sample ``k`` with value ``y``, erasure flag ``e`` and a-priori LLR
``La``, the metric of branch ``j`` is

.. code-block:: text

   err_j = min(|y - yhat_j|, 255)
   D_j   = min((err_j * err_j * S) >> 13, 255)          (0 if e = 1)
   A_j   = +La  if j & 1 = 0,   -La  if j & 1 = 1
   BM_j  = A_j - D_j

Every operation is exact integer arithmetic, and ``>>`` rounds toward minus
infinity. ``S`` is the sector's ``llr_scale`` (0x20 is 1.0). An a-priori value
of ``-2^(W-1)`` is read as ``-LMAX``. ``A_j`` differs by ``2La`` half units
between the two bit values, so an a-priori LLR weighs as much as an output
LLR of the same value.

As an example, with the target (16, 40, 40, 16, 0) and ``S = 0x20``, a sample off by 64
from a branch's ideal value gives ``D = (64*64*32) >> 13 = 16``, that is 8 LLR
units. A single bit error against a noiseless sequence costs
``4 * (16^2 + 40^2 + 40^2 + 16^2) / 256 = 58`` half units summed over the
four samples it touches.

The branch range inside one step is ``R = 255 + 2*LMAX``, which is 285, 317
and 381 for ``W`` = 5, 6 and 7.

Recursions
----------

The forward metric of state ``s`` after step ``k`` is

.. code-block:: text

   alpha_k(s') = max over the two branches j into s' of  alpha_{k-1}(j >> 1) + BM_j(k)

and the backward metric before step ``k`` is

.. code-block:: text

   beta_{k-1}(s) = max over the two branches j out of s of  beta_k(j & 15) + BM_j(k)

An all-equal start sets every state of a recursion to 0. The LLR of bit ``k``
is

.. code-block:: text

   m_j = alpha_{k-1}(j >> 1) + BM_j(k) + beta_k(j & 15)
   P   = max over even j of m_j  -  max over odd j of m_j       (posterior, half units)
   E   = P - 2*La                                                (extrinsic, half units)

``E`` equals the same difference of maxima taken with ``-D_j`` alone, because
``A_j`` is the same in every term of each maximum.

Output
~~~~~~

The output LLR is ``E`` halved, rounded half away from zero and clipped:

.. code-block:: text

   L = clip((E + (E > 0 ? 1 : 0)) >>> 1, -LMAX, LMAX)

A positive LLR means the bit is more likely 0, the convention of the LDPC
decoder specification (section Loading). The hard decision is 1 when
``P < 0`` and 0 otherwise, so it includes the a-priori input and a tie gives
0. An erased sample still gets an LLR from its neighbours and its a-priori
input. The interleave buffer forces erased positions to 0 later.

Path-metric arithmetic
~~~~~~~~~~~~~~~~~~~~~~

Path metrics are 12-bit values modulo 4,096, and the add-compare-select
compares two candidates by the sign bit of their 12-bit difference. Nothing is
subtracted to normalize them. This is exact as long as two compared candidates
never differ by 2,048 or more.

The trellis has memory 4, so every state can be reached from every state in
exactly four steps. Take the best state four steps back. Every state now has a
path from it, so its metric is at least that best metric plus the four
smallest branch metrics, and no metric is larger than that best metric plus
the four largest. The spread of a metric vector (largest minus smallest,
taken as true integers) is therefore at most ``4R`` once four steps have run
from any start. It is at most ``nR`` during the first ``n < 4`` steps from
an all-equal start. The backward recursion continues the warm-up recursion
without a restart (next section), so it never starts from an arbitrary
vector. Two candidates of one compare differ by at most ``4R + R = 5R``, which
is 1,905 for ``W = 7``, below 2,048.

For the LLR, each metric vector is first made relative to its state 0
(``alpha(s) - alpha(0)`` read as a signed 12-bit value), which is exact
because the spread is below 2,048. The sums ``m_j`` are then formed in 14 bits
and never wrap.

Windowing
---------

Segment ``g`` of a record covers bits ``256g`` to ``256g + 255``. A record has
148 segments, and the last (``g = 147``) covers only bits 37,632 to 37,791,
160 bits. Within a segment we use positions ``p`` relative to its first bit,
in blocks of 32 (block ``b`` covers ``p = 32b`` to ``32b + 31``). A core
works on positions -32 to 287, blocks -1 to 8.

================================  =====================================================
Recursion                         Positions
================================  =====================================================
Forward                           -32 to 255, in rising order, from an all-equal start
                                  at ``p = -32``
Backward warm-up for block ``b``  ``32b + 63`` down to ``32b + 32``, from an all-equal
                                  start, for ``b`` = 0 to 7
Backward for block ``b``          ``32b + 31`` down to ``32b``, starting from the end
                                  of the warm-up for block ``b``
================================  =====================================================

The forward metrics at positions -32 to -1 and the warm-up metrics are used
only as starting values. The LLRs of block ``b`` come from the forward metrics
of the same segment run and the backward recursion of block ``b``. Two
neighbouring segments therefore overlap by 32 positions at each end, and the
overlap is computed twice, once by each core.

Positions that lie outside the record have no sample and no a-priori input:
``D_j = 0`` and ``La = 0`` there, so every branch metric is 0. This covers the
32 positions before bit 0 of a record and, in the last segment, every
position from 160 on. The forward recursion of segment 0 therefore reaches bit
0 with all-equal metrics, and the backward warm-up behind the last bit of the
record ends in all-equal metrics. The bank produces LLRs for bits 0 to 159 of
the last segment only.

For example, bit 300 of a record is position 44 of segment 1, in block 1. Its
forward metric comes from a forward run that started at record bit 224 from
all-equal metrics. Its backward metric comes from a warm-up that started at
record bit 351 from all-equal metrics and ran down to bit 320, followed by the
backward run from bit 319 down to bit 288.

Core schedule
-------------

A core runs the three recursions side by side, one step each per cycle, in
periods of 32 cycles. In period ``n`` of a segment the forward recursion
works on block ``n - 1``, the warm-up on block ``n`` and the backward
recursion on block ``n - 2``, where those blocks exist. A segment takes
periods 0 to 9, and period 9 of one segment is period 0 of the next when the
next is ready, so a busy core delivers 256 LLRs every 288 cycles. The
forward metrics of two blocks are kept in a small RAM, one block being
written while the other is read backwards.

A core starts a segment at a period boundary once block -1 of the segment is
in its input buffer and its output buffer has room. The first segment of a
record has no block -1 and can start with its first beat. The rest of the
segment may still be arriving, so every later period waits at its boundary
until the blocks it reads are in: blocks -1 to ``n`` for period ``n``. While
a period waits, no recursion takes a step and every recursion keeps its
metrics. The blocks of the last segment that lie past the end of the record
count as in once the record's last beat is. Each core has two input buffers
and two output buffers of one segment, so it can take in the next segment
while it works on the current one.

The input port brings a block in two cycles (less at 24 lanes) and a period
uses one in 32, so a period waits only where the input stream has gaps. For
example, a first segment that starts with beat 0 finds block 0 in at its first
boundary, since beats 0 and 1 arrived while period 0 ran.

Bank
----

The bank numbers segments across sectors and gives segment ``n`` to core
``n mod DET_CORES``. It counts the input in words of 8 samples, 32 to a
segment and 4 to a block. Each word is written to the core of its own segment.
The first four words of a segment also go to the core of the previous segment
of the same sector (its warm-up block 8), and the last four also to the core
of the next segment (its block -1). ``in_ready`` is low while one of these
destinations still holds an older segment in the same buffer.

At 16 lanes a beat is two words of one segment. At 24 lanes the segment
boundaries fall inside beats, since 32 words are 10 2/3 beats. A beat that
starts at word 30 or 31 of segment ``n`` ends in segment ``n + 1``, and then
two cores take words from it. For example, a beat of words 30, 31 and 0
writes words 30 and 31 to core ``n`` as its block 7 and to core ``n + 1`` as
its block -1, and word 0 to core ``n + 1`` as its block 0 and to core ``n`` as
its block 8. A beat never reaches more than two cores, and the three words of a
beat always sit at different places in a block. The segment buffer of a core
is therefore split into one RAM per word of a block, and a core can take up to
four words in one cycle.

Each core writes its LLRs by position into its output buffer, a whole block
per word, so the order in which the backward recursion produces them does not
matter. The bank reads the buffers of the cores in segment order, one block a
cycle, as soon as the block is complete, into a queue of 16 words. A beat
leaves the queue as soon as its words are in. A block read is issued only while
the queue has room for it and for the block still in flight, so ``out_ready``
never reaches the read logic.

Throughput and latency
----------------------

A core delivers 256 LLRs every 288 cycles while it has work, so a bank with
all cores busy takes ``DET_CORES * 256 / 288`` samples per cycle (8.9 for 10
cores, 5.3 for 6, 10.7 for 12 and 21.3 for 24). The input port takes up to
``L`` samples per cycle while the segment buffers have room, and the output
port sends up to ``L``. With fewer than 9 cores the bank
cannot keep up with a stream at the media rate of 8 samples per cycle, and
``in_ready`` throttles the stream.

The last LLR of a sector waits for the second-to-last segment. That segment
starts once its block -1 has arrived and its core is free, which at the media
rate is about 36 cycles before the first beat of the last segment. Its last
block leaves the backward recursion 320 cycles after the start (period 9), and
its LLRs need another 13 cycles to reach the output buffer. When the input runs
ahead of the cores, the buffered segments add to this lag.

Pass length
~~~~~~~~~~~

A pass of the global bank is one record through an empty bank. The record has
148 segments at every core count, and segment 146 is its last full segment.
Let ``p = 146 mod DET_CORES`` be the position of that segment's core, counted
from the core of segment 0, and ``k = 146 div DET_CORES`` the number of earlier
segments on the same core. With the input always valid and the output always
ready, the last output beat comes at most

.. code-block:: text

   T = ceil(256p / L) + 288k + 338 + ceil(160 / L)

cycles after the first input beat is taken. The core at position ``p`` can
start its first segment once the beat that holds its block -1 is in, and it
then runs the ``k`` earlier segments and segment 146 back to back. The 338
cycles are the 320 cycles of segment 146, 13 cycles to its output buffer and
the registers at the input and output, and the last term counts the beats of
the short last segment (10 at 16 lanes, 7 at 24).

=============  =====  ===  ===  ===============
``DET_CORES``  ``L``  p    k    Bound (cycles)
=============  =====  ===  ===  ===============
6              16     2    24   7,292
10             16     6    14   4,476
12             16     2    12   3,836
6              24     2    24   7,279
24             24     2    6    2,095
=============  =====  ===  ===  ===============

No other hand-out of whole segments does much better, because the input
arrives in stream order. At 10 cores the record is 14 rounds and 8 segments,
so eight cores take 15 segments each, and the core of segment 146 has six
segments of input ahead of it. The bound is 15 rounds of 288 cycles, the 96
cycles of that input, and the 60 cycles by which a last segment outlasts its
round (period 9, the LLR pipeline and the short segment's beats).

At 24 cores the record is 6 rounds and 4 segments, so four cores take seven
segments and a pass alone lasts at least 7 x 288 = 2,016 cycles plus that
tail. The hand-out continues across records, though, so in a stream of records
every core takes 148/24 segments per record on average. Records that follow
each other therefore cost the bank ``148 * 288 / DET_CORES`` cycles each, which
is 1,776 at 24 cores, and that is the figure that sets the global bank's load.

An input gap before a core has started adds to ``T`` cycle for cycle, if the
core is one that takes ``k + 1`` segments. Once the cores run back to back, a
gap costs time only when a core reaches a block that has not arrived. A core
takes the next segment into its second buffer as soon as the segment before
the current one has left period 9, which is 256 cycles before it needs that
segment's block -1. At the top level the pass also contains the interleave
buffer's time to deliver the record and to store the last LLRs (interleave
buffer specification, section Global pass).

Buffers
-------

Each core has the memories below, all behind the two-port RAM wrapper.

=========================  =====  =========================  ===================================
Memory                     Count  Words x bits               Content
=========================  =====  =========================  ===================================
Segment buffer word        12     8 x 8(9 + W)               Word ``q`` of the blocks ``b`` with
                                                             ``(b + 1) mod 3`` equal to the bank,
                                                             both segments, for 3 banks of 4 words
Forward metrics            1      64 x 192                   Two blocks of 16 metrics of 12 bits,
                                                             each relative to its state 0
Output buffer              1      16 x 32(W + 1)             Two segments of LLR blocks
=========================  =====  =========================  ===================================

The three recursions always work on three consecutive blocks, so each reads
its own segment buffer bank in every cycle. The bank may write later blocks of a
segment while the core reads its earlier ones, and a period reads only whole
blocks that are already in, so a read never meets a write of the same word. The forward recursion writes the
metrics of a block while the backward recursion reads the previous block, in
the other half of the forward-metric RAM. The backward recursion reads the
last entry of a block one cycle after the forward recursion writes it, so a
read never meets a write of the same entry.

Stream rules
------------

The bank has no flush. A stream that stops in the middle of a record leaves
that record's last segments waiting in the cores, and only a reset clears
them. Reset clears every segment in flight and the beat count, so the first
beat after reset is the first beat of a record.

Only control state is reset. The sample, metric and LLR registers and the
core memories keep whatever they held, from before the reset or from power-up,
and no such value reaches a path metric or a valid output beat before it has
been written again. A masked position (outside the record, or before a first
segment) reads its buffer entry but replaces the sample, and the output queue and the cores' output buffers are
read only where a block has been written since reset. While ``out_valid`` is
low, ``out_llr`` and ``out_hard`` may show any value.

The path-metric bound of the section Path-metric arithmetic is checked by an
assertion on every recursion in simulation, as are the stream handshakes,
``start`` on the first beat of each record, no output beat ahead of its input
beat, the symmetric LLR range, the output queue's bounds and the zero
padding lanes of a record's last beat.

Measured results
----------------

The unit tests ``det`` and ``det_exact`` measured the figures below. Both run
in ``make test`` and compare every LLR and hard decision with a bit-exact model
of this document. ``det`` sends noiseless records of random data, and its
stress runs add erasures, a-priori inputs, a second target and scale, and a
reset in mid-traffic, with the beats before the reset compared as well. Where
every a-priori input agrees with the data, each hard decision and LLR sign is
also checked against the data. A run with a-priori inputs against the data is
checked against the model only. An error event that flips such an input can
run along a stretch of the default target's spectral null of any length, so
the LLR of a bit well outside the target span around it can be 0 or have the
wrong sign, and the model gives the same value. ``det_exact`` uses noisy
records with erasures and a-priori input. It
runs at 16 lanes on 6, 10 and 12 cores, and ``det_exact_global`` and
``det_exact_global6`` at 24 lanes on 24 and 6 cores. ``det_exact_gaps`` and
``det_exact_global_gaps`` repeat the comparison with input gaps of 120 cycles,
which make the cores wait at period boundaries, and the stress runs add
random input gaps and output backpressure. At 24 lanes the padding lanes of
the last beat are driven with random values in the random phases, and the
output's padding lanes are checked to be 0.

==========================================  =========  ==========================================
Measurement                                 Target     Result
==========================================  =========  ==========================================
Cycles per 256 LLRs per core                288        288.00 at 6, 10, 12 and 24 cores
LLR and hard-decision mismatches            0          0 in every run (377,920 samples in
                                                       ``det_exact``)
Hard decisions equal to the float model     \-         99.78% (windowed fixed point against an
                                                       unwindowed floating-point max-log-MAP)
Last LLR after last input, media rate       about 320  296 cycles at 10 and 12 cores, 294 at 24
Last LLR after last input, media rate       \-         545 cycles at 6 cores, which cannot keep up
                                                       (541 at 24 lanes)
Pass length, input always valid             ``T``      4,476 cycles at 10 cores, 3,836 at 12 and
                                                       7,292 at 6 (16 lanes), each equal to its
                                                       bound, 2,094 at 24 cores and 7,278 at 6
                                                       (24 lanes), one under the bound
Pass at 24 cores and 24 lanes               about      2,094 cycles alone, 1,770.7 per record in
                                            1,764      a stream (``det_exact_global``)
Cycles per record, records back to back,    1% over    1,770.7 at 24 cores, 4,245.3 at 10, 3,552.0
input always valid                          148 x      at 12 and 7,104.0 at 6, over three records
                                            288 / N
Setup slack of ``kr_det`` alone at 24       0 or more  -55.7 ps, 25 endpoints, all in the
cores and 24 lanes, slow corner                        backward recursion of one core, see below
==========================================  =========  ==========================================

The architecture gives a global pass at 24 cores about 2,150 cycles, of which
about 1,764 are on the cores. A pass alone takes 2,094 cycles, 330 more,
because four cores take seven segments of the record (section Pass length).
In a stream the bank costs 1,770.7 cycles per record, within 0.4% of the
plan's figure, as long as the next record follows without waiting for the last
LLRs of the one before.

The slack figure comes from ``make synth TOP=kr_det RTL_LIST=syn/kr_det.f
SYN_SDC=syn/kr_det.sdc SYN_PARAMS="DET_CORES=24 IO_LANES=24"``, with 40% of
the cycle given to the partners of every port. Every failing endpoint is a
backward path metric of core 23, on the path from the step's load flag through
its fan-out tree to the 16 metric selects and the add-compare-select. The same
logic meets the clock in the other 23 cores, and it is the same at 16 lanes.
An earlier run of the same flow missed by 17.0 ps in the branch-metric stage
instead, where the scale fanned out to 32 multipliers. That stage now forms
the product from selects of one, two and three times the scale, and
synthesized alone (``TOP=kr_det_bm``) it has 428.9 ps to spare, against 146.7
ps before.
