LDPC decoder
============

The decoder ``kr_ldpc`` runs one decoding round of a sector at a time. A round
loads the sector's channel LLRs from the interleave buffer, runs up to four
layered normalized min-sum iterations over the 24 block rows of the code, and
ends either with the hard decisions of the payload circulants (the round
converged) or with the extrinsic LLRs written back to the interleave buffer
for the next detector pass. The decoder processes ``DEC_CPC`` whole circulants
per cycle with 192 check-node lanes, one lane per check of the current block
row.

The code is the one of the sector format specification (section Code), and
the base matrix ``BASE_SHIFT`` is read from the package ``kr_code_pkg``. This
document defines the arithmetic bit for bit, so that a model written from it
matches the hard decisions, the extrinsic output and the iteration count of
the RTL exactly.

Parameters
----------

=============  =======  =======  ================================================
Parameter      Default  Range    Meaning
=============  =======  =======  ================================================
``LLR_W``      6        5 to 7   Channel LLR width in bits, written ``W`` below
``DEC_CPC``    2        1 or 2   Circulants read and written per cycle
=============  =======  =======  ================================================

Ports
-----

Every port is on ``clk``. A beat of ``DEC_CPC`` circulants carries circulant
``circ + d`` in element ``d``, and element ``[d][i]`` is offset ``i`` of that
circulant. With ``DEC_CPC = 2`` the beat index ``circ`` is always even.

============================  ===  ========================  ====================================================
Port                          Dir  Width                     Description
============================  ===  ========================  ====================================================
``clk``                       in   1                         Channel clock
``rst_n``                     in   1                         Asynchronous reset, active low
``sched_ldpc_start``          in   1                         Start a round, one cycle, only while not busy
``sched_ldpc_local_iters``    in   3                         Maximum iterations of the round, sampled with start
``sched_ldpc_abort``          in   1                         End the round at once, without a result
``ldpc_sched_busy``           out  1                         A round is in progress
``ldpc_sched_done``           out  1                         One cycle at the end of a round that was not aborted
``ldpc_sched_converged``      out  1                         Valid with done: the round converged
``ldpc_sched_iters``          out  3                         Valid with done: iterations run, 1 to 4
``ldpc_ilv_load_req``         out  1                         High while the decoder takes channel LLRs
``ilv_ldpc_load_valid``       in   1                         Load beat valid
``ilv_ldpc_load_circ``        in   8                         Load beat index
``ilv_ldpc_load_llr``         in   DEC_CPC x 192 x W         Channel LLRs, two's complement
``ldpc_ilv_export_valid``     out  1                         Extrinsic beat valid
``ldpc_ilv_export_circ``      out  8                         Extrinsic beat index
``ldpc_ilv_export_llr``       out  DEC_CPC x 192 x W         Extrinsic LLRs, two's complement
``ilv_ldpc_export_ready``     in   1                         Extrinsic beat accepted
``ldpc_sched_hd_valid``       out  1                         Hard-decision beat valid
``ldpc_sched_hd_circ``        out  8                         Hard-decision beat index
``ldpc_sched_hd``             out  DEC_CPC x 192             Hard decisions, 1 for a bit decided as 1
``sched_ldpc_hd_ready``       in   1                         Hard-decision beat accepted
============================  ===  ========================  ====================================================

The export and hard-decision ports are valid/ready streams. Valid, index and
data stay stable while valid is high and ready is low, except when the round
is aborted.

Round
-----

A round starts with ``sched_ldpc_start`` while ``ldpc_sched_busy`` is low.
The decoder samples ``sched_ldpc_local_iters`` in the same cycle. Values 1 to
4 set the maximum iteration count ``K``, and 0 or a value above 4 gives
``K = 4``, as in the DECODE field of a zone profile. Busy rises in the next
cycle and falls in the cycle in which done is asserted, so a new start can
come in that same cycle.

Loading
~~~~~~~

``ldpc_ilv_load_req`` rises in the cycle after start and stays high until the
cycle after the last load beat. The interleave buffer must send exactly
``196 / DEC_CPC`` beats while it is high (98 at ``DEC_CPC = 2``), at most one
per cycle, each beat index once, in any order. There is no ready, so the
decoder takes every beat.

The channel LLR ``L`` of a bit is a ``W``-bit two's complement value in the
symmetric range ``-LMAX`` to ``LMAX`` with ``LMAX = 2^(W-1) - 1``. A positive
LLR means the bit is more likely 0. An erased bit has ``L = 0``. The value
``-2^(W-1)`` is never meant to be sent, and the decoder takes it as
``-LMAX``. The posterior of every bit starts as ``P = L``.

Circulant 171 holds the shortened bits, which are known zeros. A known zero is
a min-sum input of infinite magnitude and positive sign, which changes no
check message, so the decoder leaves circulant 171 out of decoding
altogether. Its load data is ignored, it is never read in an iteration, its
hard decisions are 0 and its extrinsic output is 0. This gives the same result
as loading the most positive LLR and keeping it there, without relying on
saturation to hold it.
The checker asserts that the posterior of circulant 171 is never read and
never written by an update.

Iterations
~~~~~~~~~~

An iteration processes the block rows (layers) in the order 0 to 23. The
round runs iterations 1, 2 and so on until it converges or has run ``K``
iterations. Each round starts from the loaded channel LLRs with every check
message at 0, and nothing carries over from an earlier round of the same
sector.

Result
~~~~~~

When the round converges, the decoder sends the hard decisions of circulants
0 to 170 on the hard-decision port in ascending beat order. That is 171 beats
at ``DEC_CPC = 1`` and 86 beats with indices 0, 2, 4 and so on to 170 at
``DEC_CPC = 2``, where the last beat carries circulant 171 as zeros in
element 1. Then done is asserted with converged high.

When the round ends without converging, the decoder sends the extrinsic LLR
of every bit on the export port in ascending beat order, all ``196 / DEC_CPC``
beats, circulant 171 as zeros. Then done is asserted with converged low. The
iteration count is ``K`` in this case.

Arithmetic
----------

Widths and ranges
~~~~~~~~~~~~~~~~~

================================  ===========  ==============================================
Quantity                          Bits         Range
================================  ===========  ==============================================
Channel LLR ``L``                 ``W``        ``-LMAX`` to ``LMAX``, ``LMAX = 2^(W-1) - 1``
Posterior ``P``, message ``Q``    ``W + 2``    ``-PMAX`` to ``PMAX``, ``PMAX = 2^(W+1) - 1``
Check message magnitude           ``W``        0 to ``2^W - 1``
Extrinsic ``E``                   ``W``        ``-LMAX`` to ``LMAX``
================================  ===========  ==============================================

For ``W = 6`` these are 31, 127 and 63. ``satP(x)`` clips an integer to
``[-PMAX, PMAX]`` and ``satL(x)`` to ``[-LMAX, LMAX]``. Every sum below is
formed exactly and then clipped.

Layer update
~~~~~~~~~~~~

Take layer ``j`` and let ``N(j)`` be the columns ``c`` with
``BASE_SHIFT[j][c] >= 0``, without column 171. The layer contains 192 checks
``(j, i)``. For check ``(j, i)`` and column ``c`` in ``N(j)`` with shift ``s``
the bit is ``v = (c, (i + s) mod 192)``, as in the sector format
specification. Every bit of the code appears at most once in a layer.

For each check ``(j, i)`` the decoder does the following, with ``R_old`` the
check message of the same check and column from the previous iteration, or 0
in iteration 1:

1. For every column ``c`` in ``N(j)``: ``Q_c = satP(P_v - R_old_c)``, the
   sign bit ``s_c = 1`` if ``Q_c < 0`` else 0, and the normalized magnitude
   ``m_c = min((7 * |Q_c|) >> 3, 2^W - 1)``. This is 7/8 of ``|Q_c|``
   rounded down and saturated to ``W`` bits, so magnitudes 1, 2, 8 and 9
   become 0, 1, 7 and 7, and every magnitude from 1 to 8 loses exactly one.
2. ``min1`` is the smallest ``m_c``, ``k`` is a column where it occurs, and
   ``min2`` is the smallest ``m_c`` over the columns other than ``k``.
   ``S`` is the XOR of all ``s_c``.
3. For every column ``c`` in ``N(j)``: the new message has magnitude
   ``min2`` for ``c = k`` and ``min1`` otherwise, and it is negative when
   ``S xor s_c = 1``. Call it ``R_new_c``. Then ``P_v = satP(Q_c + R_new_c)``.

Because every ``Q_c`` of a layer is formed from the posteriors as they stood
before the layer, the result does not depend on the order in which the
columns of a layer are processed. The choice of ``k`` among equal minima does
not matter either, because then ``min2 = min1``. Normalizing each ``|Q_c|``
before taking the minima is the same as normalizing the minima, since the
map is monotonic.

The rounding matters more than the factor. On the read channel's LLRs the
smallest magnitudes must lose a whole step, so a check whose smallest input
has magnitude 1 sends nothing, and one at magnitude 2 sends 1. Any rule that
passes 1 or 2 at full weight (rounding 0.75 up or to the nearest value, or
13/16 to the nearest) fails nearly every sector near the operating points
(section Results). Among the rules that keep this property, the larger the
factor on large magnitudes, the fewer global iterations the read chain runs,
and 7/8 gives as few as a plain offset of one. The price of the dead zone is slower convergence where
most checks hold a channel LLR of magnitude 1. With ``W = 5``, magnitudes
drawn evenly from 1 to 15 and 150 weak wrong-sign bits, a round needs more
than four iterations, so that round of the exact tests (unit tests
``ldpc_exact_w5_c1`` and ``ldpc_exact_w5_c2``) ends without converging.

The saturation to ``W`` bits is needed for stability, not for storage alone.
Once posteriors sit at ``PMAX``, a large old message can exceed the
posterior it is subtracted from, and ``Q`` changes sign. With 7/8 and
messages of ``W + 1`` bits, strong LLRs with 12 flipped bits (``W = 7``)
and noisy rounds at 5 dB (``W = 6``) in the model's unit tests
(``dv/tests/test_ldpc_model.py``) then fail to converge. In one of those
rounds 30,662 hard decisions change in the third iteration. Messages of
``W`` bits keep every old message at or below half of ``PMAX``.

A new message is negative for ``S xor s_c = 1`` even when its magnitude is 0,
and then ``R_new_c = 0`` all the same. Example for ``W = 6``: ``P_v = 40`` and
``R_old = -70`` give ``Q = satP(110) = 110`` and ``m = min(770 >> 3, 63) =
63``. If another column of the check holds ``min1 = 10``, this column gets
magnitude 10. With ``S = 1`` and ``s_c = 0`` the new message is ``-10``, and
``P_v = 100``.

Hard decisions and stopping
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hard decision of a bit is 1 when its posterior is negative and 0 when it
is zero or positive.

The syndrome is checked layer by layer during the iteration. Layer ``j``
fails when some check ``(j, i)`` has odd parity over the hard decisions of
the posteriors ``P_v`` as they stand just before layer ``j`` is applied, that
is after layers 0 to ``j - 1`` of the same iteration. A hard decision changes
in layer ``j`` when the sign test above gives a different result for the new
``P_v`` than for the old one.

The round converges after iteration ``n`` when no layer of iteration ``n``
failed and no hard decision changed during iteration ``n``. The hard
decisions then form a codeword, because they stayed the same through the
whole iteration and every check was satisfied when its layer was visited.
The test is made after every iteration, the last one included. A round whose
last layer changes a hard decision does not converge in that iteration even
if the new hard decisions happen to form a codeword. ``ldpc_sched_iters`` is
``n`` on convergence and ``K`` otherwise. The checker forms each layer's parity
from the hard decisions as the layer reads them, apart from the decoder's own
tracking, and asserts that a round which converges after iteration ``n`` had
all 24 layers of that iteration checked with zero parity and no changed
decision.

Note that an input of all zero LLRs (a fully erased sector) converges in
iteration 1 to the all-zero word, because every posterior stays 0 and 0
decides as bit 0. Such a sector is rejected later by its CRC and tag check.

Extrinsic output
~~~~~~~~~~~~~~~~

After the last iteration of a round that did not converge, every bit gets
``E = satL(P - L)``, with ``P`` its final posterior and ``L`` its loaded
channel LLR after the ``-2^(W-1)`` correction.

Floating-point model
~~~~~~~~~~~~~~~~~~~~

The floating-point read model, which sets the operating points of use case 1,
decodes with the same algorithm and schedule as the decoder, in floating
point and with one rule for every ``LLR_W``. It runs the layers in the same
order with the same stopping rule, leaves circulant 171 out in the same way
and exports ``E = P - L``. The check message is the layer update above with
``m_c = 0.875 * |Q_c|``, that is the decoder's factor of 7/8 with no offset.
The model neither rounds nor saturates anything, so ``Q``, the messages, the
posteriors and the extrinsic are real numbers.

The rounding down of ``m_c`` and the saturation to ``W`` bits belong to the
fixed point. Whatever they cost or gain on a sector shows up as a difference
between the block and the model, which is what use case 1 bounds. A change of
the decoder's factor must be made in the model as well, and the read model's
test ``test_decoder_scale_is_seven_eighths`` fails until it is. For example, a
check whose other inputs have magnitudes 3.2, 5 and 9 sends 2.8 in the model,
where the decoder at ``W = 6`` with inputs 3, 5 and 9 sends 2.

Schedule and pipeline
---------------------

Each layer gets the same number of issue cycles, ``T_L``. At
``DEC_CPC = 2`` a cycle takes one even and one odd column of the layer, so
``T_L`` is the largest count of even or odd columns in any row. At
``DEC_CPC = 1`` it is the largest row degree. Circulant 171 is not counted.
Layers with fewer columns get empty issue slots. Within a layer the columns of
each parity are taken in ascending order, except the dual-diagonal parity
columns described below. The schedule and its rotation amounts are constants
that the RTL derives from ``BASE_SHIFT`` when it is elaborated. For the
project's base matrix ``T_L`` is 16 at ``DEC_CPC = 2`` and 32 at
``DEC_CPC = 1``.

The posterior of a column is read in the cycle after its issue cycle and
written back ``T_L + 6`` cycles after the read, once the whole layer has
passed the check-node minimum tree, and a read in the cycle after the write
sees the new value. An
info column is never in two cyclically adjacent rows, so it is read again at
least two layers later. That read is safe as long as the column sits no more
than ``T_L - 7`` issue slots earlier in the later layer than in the first.
The ascending order keeps every such pair of the project's matrix inside this
bound, at both values of ``DEC_CPC``, and a new base matrix must be checked
against it. The dual-diagonal columns do appear in adjacent layers: column
``173 + k`` is in rows ``k`` and ``k + 1``, and column 172 is in rows 23 and
0 of the next iteration. We place the column that the next layer shares in
the first issue slot of a layer and the column shared with the previous layer
in the last slot, so the next layer reads it ``2 * T_L - 1`` cycles after
the previous read, which is after the write whenever ``T_L`` is at least 8.
No stall is ever needed, and the checker asserts in every simulation that no
posterior is read while its update is in flight.

Posteriors are kept in the frame of the last layer that updated them (lane
``i`` holds offset ``(i + s) mod 192`` for that layer's shift ``s``), so a
read needs one rotation by the difference of the two shifts and the write
needs none. The rotator is a 192-lane barrel shifter in two stages of four
mux levels. Hard decisions and extrinsic output are read through the same
rotator back to natural order.

The pipeline stages, counted from the issue cycle of a column, are:

=========  ==========================================================
Cycle      Work
=========  ==========================================================
0          Schedule ROM read, read addresses and enables registered
1          Posterior read, minima of the layer read on its first slot
2          Rotation, low four levels, message signs read
3          Rotation, high four levels, old check message built
4          ``Q`` with saturation
5          Magnitude and normalization, layer parity, ``Q`` buffered
6          Minimum, second minimum, index and sign product
7          Minima of the layer stored on its last slot
T_L + 4    ``Q`` read back
T_L + 6    New message, new posterior, hard-decision change
T_L + 7    Posterior and message signs written
=========  ==========================================================

Cycle 0 exists for timing. The schedule ROM has 24 ``T_L`` entries, and the
read ports of the posterior and minima RAMs are tiled over many macros, so we
give the ROM its own cycle and drive every macro read pin from a flop. For the
same reason a load beat is registered before it is written into the
posteriors and the channel LLR copy, and the channel LLR reads of the output
pass are registered one stage ahead. The write of the last load beat lands one
cycle after the beat, which is still ahead of the first posterior read.

The posterior and sign RAMs are deeper than one register-file macro, so each
is built from several banks of macros. They take every address one cycle
before its access and register it, one copy per bank, because a single flop
driving the address pins of every bank misses the clock. The posterior read
address is therefore the column issued in cycle 0, the sign read address is
taken in cycle 1, and both write addresses in cycle ``T_L + 6``. A load write
takes its address straight from the load beat. The enables keep the timing of
the access.

The next iteration is issued right behind the current one, before the
early-stop decision is known. The decision of an iteration is taken in the
write cycle of its last slot and acts from the next cycle, which is the write
cycle of the first slot of the next iteration. When the round has converged,
that write and every later one are dropped, so the posteriors stay as they
were at the end of the converged iteration.

Memories
~~~~~~~~

=============================  ============================================  =========
Memory                         Words x bits                                  Ports
=============================  ============================================  =========
Posteriors                     ``DEC_CPC`` x (196 / DEC_CPC) x 192(W+2)      1R1W
Channel LLR copy               ``DEC_CPC`` x (196 / DEC_CPC) x 192W          1RW
Layer minima                   24 x 192(2W + index bits)                     1R1W
Check-message signs            24 T_L x 192 DEC_CPC                          1R1W
``Q`` buffer                   T_L' x 192 DEC_CPC (W+3)                      1R1W
=============================  ============================================  =========

``T_L'`` is ``T_L`` rounded up to a power of two. The ``Q`` buffer holds the
``Q`` of each slot from cycle 5 until the slot's second pass, at most ``T_L``
slots at a time. The index of the first minimum is the slot number within the
layer, which needs ``log2(T_L * DEC_CPC)`` bits (5 for the project's matrix).
The channel LLR copy lets the export compute the extrinsic without reading
the interleave buffer, so the export pass only writes there.

Cycle counts
------------

The timing of a round is fixed once its last load beat has been taken. Take
that cycle as ``t_L``, let ``T = T_L`` and let ``B`` be the number of output
beats (``196 / DEC_CPC`` for the export, ``ceil(171 / DEC_CPC)`` for hard
decisions). With ready held high:

* Iteration ``n`` issues in the cycles ``t_L + 1 + 24T(n - 1)`` to
  ``t_L + 24Tn``, so an iteration takes ``24T`` cycles.
* The early-stop decision of iteration ``n`` is taken in cycle
  ``t_L + 24Tn + T + 7``.
* A round that converges after iteration ``n < K`` first drains the part of
  iteration ``n + 1`` that was issued. Its first output beat is valid in
  cycle ``t_L + 24Tn + 2T + 21``.
* A round that ends after iteration ``K``, converged or not, has its first
  output beat valid in cycle ``t_L + 24TK + T + 14``.
* The beats follow in consecutive cycles, and done is asserted two cycles
  after the last beat is taken. Done therefore comes ``24Tn + 2T + 22 + B``
  or ``24TK + T + 15 + B`` cycles after ``t_L``.

When ready is low the output beats and done move later by the cycles lost.
The load takes ``196 / DEC_CPC`` cycles when the interleave buffer sends a
beat in every cycle.

Abort and special cases
-----------------------

``sched_ldpc_abort`` may be asserted in any cycle. The decoder stops issuing,
drops the load request and every output beat, and lowers busy once its
pipeline has drained, at most ``T_L + 9`` cycles after the abort. Done is
not asserted for an aborted round, and the next round starts from scratch.
An abort while idle has no effect.

A reset ends a round at once. The decoder is idle in the first cycle after
the reset is released and takes a start in that cycle.

A start while busy, a load beat while the request is low and a load beat
index that is odd at ``DEC_CPC = 2`` or above 195 are protocol errors. The
checker flags them, and the decoder ignores the start and the beats outside
the request.

Results
-------

The figures below were measured by the decoder's bring-up testbench (unit
test ``ldpc`` of ``make test``), with back-to-back load beats and ready held
high. Round lengths are counted from the last load beat to done, and they
agree with the formulas of the section Cycle counts.

========================================  =============  =============
Measurement                               DEC_CPC = 2    DEC_CPC = 1
========================================  =============  =============
``T_L``                                   16             32
Load, one beat per cycle                  98             196
One iteration                             384            768
Converged in iteration 1 of ``K = 4``     524            1,025
Converged in iteration 3 of ``K = 4``     1,292          2,561
Failed round, ``K = 1``, with export      513            1,011
Failed round, ``K = 4``, with export      1,665          3,315
Abort to busy low, longest seen           25             41
========================================  =============  =============

Fixed-point loss
~~~~~~~~~~~~~~~~

We measure the fixed-point loss on the read chain with ``make codec-study``.
Each sector is written by the codec model, played through the plant, sampled
through the floating-point model's timing loop as ``make operating-points``
samples it, and equalized by the floating-point front end. The floating-point
read model decodes the equalized samples, and so does the chain of the
bit-exact detector and decoder models after the samples are rounded to 8
bits, with three global iterations of four local ones in both. The same
samples are also decoded by the read model with a check scale of 0.75, the
model's earlier rule, for comparison.

The operating points of use case 1 are 17.75, 17.81 and 17.92 dB, where the
floating-point model fails about 30%, 10% and 1% of the sectors. The search
ran ``make operating-points OP_SNR=...`` on 30 sectors at 17.70, 17.75, 17.85
and 17.90 dB (15, 9, 1 and 0 failures). The points and two SNRs near the 1%
point were then measured on 100 sectors each, not on the 200 of use case 1,
with ``make codec-study CODEC_SNR=... CODEC_SECTORS=100 CODEC_RULES=model``,
which gives the table below. On the same samples ``make operating-points
OP_SNR="17.75 17.81 17.92" OP_SECTORS=100`` gives the same counts (30, 12
and 1), and no lock loss. Only the 1% point was also run on 200 sectors
(``make operating-points OP_SNR=17.92``), where the model fails 1 sector
(0.5%) with 7/8 and none with 0.75 (``OP_CHECK_SCALE=0.75``).

=========  ==================  ==================  ======================
SNR        Floating-point      Floating-point      Bit-exact chain, 7/8,
           model, 7/8          model, 0.75         ``W`` = 5, 6, 7
=========  ==================  ==================  ======================
17.75 dB   30 fail, 292 it.    4 fail, 269 it.     1, 1, 1 fail,
                                                   275 it. each
17.81 dB   12 fail, 273 it.    0 fail, 237 it.     0, 0, 0 fail,
                                                   253 it. each
17.89 dB   3 fail, 237 it.     0 fail, 214 it.     0, 0, 0 fail,
                                                   219 it. each
17.92 dB   1 fail, 231 it.     0 fail, 207 it.     0, 0, 0 fail,
                                                   212 it. each
17.94 dB   0 fail, 221 it.     0 fail, 203 it.     0, 0, 0 fail,
                                                   208 it. each
=========  ==================  ==================  ======================

At every SNR and width the chain fails no more sectors than the model, and
it fails no sector that the model decodes. It also runs fewer global
iterations than the model.

The model with 7/8 fails far more sectors than the model with 0.75 and the
chain. We think the reason is the dead zone that the rounding down gives the
chain. The model has none, so a check at 7/8 passes its small and unreliable
magnitudes at nearly full weight, which is how the rules without the dead
zone fail on the chain in the table of candidate rules below. This was not
measured on the model separately. The points therefore sit 0.13 to 0.16 dB
higher than the points of the model at 0.75 (17.62, 17.67 and 17.76 dB).

At the 1% point (17.92 dB) the counts per sector are these, the same at every
width:

===============================  ==================  ======================
Sectors of 100 that used         Floating-point      Bit-exact chain, 7/8,
                                 model, 7/8          ``W`` = 5, 6, 7
===============================  ==================  ======================
2 global iterations              69                  88
3 global iterations              31                  12
1 iteration in the final round   0                   0
2 iterations                     4                   1
3 iterations                     56                  53
4 iterations                     40                  46
===============================  ==================  ======================

The engine loads at the 1% point come from the chain's iteration counts on
the first 64 of these sectors, played as a full-rate stream with the plan's
job times (``make engine-load ENGINE_SNR=17.92``). Every engine stays under
the limit of 85%, and no sector misses its deadline.

=============================  ===========  ==========  ==========  ==============
Iteration counts from          Global bank  Decoder 0   Decoder 1   Decoder rounds
=============================  ===========  ==========  ==========  ==============
Chain, ``W`` = 5, 6 and 7      48.2%        35.9%       36.2%       132
Floating-point model, 7/8      56.0%        41.5%       36.1%       143
=============================  ===========  ==========  ==========  ==============

In the chain 60 of the 64 sectors take two global iterations and 4 take
three, and the final rounds run 3 iterations on 32 sectors and 4 on 32.

The normalization itself was chosen earlier, at the points of the model with
0.75 (17.62, 17.67 and 17.76 dB). The table compares the candidates over the
first 60 sectors of each of those points at ``W = 6`` (``make codec-study
CODEC_SNR="17.62 17.67 17.76" CODEC_WIDTHS=6`` with the rules named in
``dv/model/codec_study.py``). Rules that pass a magnitude of 1 or 2 at full
weight fail nearly every sector, and a different rule in the first
iteration of a round gains nothing.

==============================================  =====================  ==================
Normalization                                   Fails at 17.62,        Global iterations
                                                17.67 and 17.76 dB     at 17.76 dB
==============================================  =====================  ==================
Floating-point model at 0.75                    14, 3, 1               154
0.75 rounded down                               6, 2, 0                164
0.75 to nearest                                 60, 55, 35             179
0.75 rounded up                                 60, 60, 57             180
13/16 rounded down                              8, 2, 0                160
13/16 to nearest                                60, 56, 35             179
Offset of one, no scale                         6, 2, 0                158
0.75 to nearest, rounded down in iteration 1    58, 55, 33             178
0.75 rounded down, 7/8 in iteration 1           8, 2, 0                161
7/8 rounded down                                6, 2, 0                158
7/8 rounded down, saturated to ``W`` bits       6, 2, 0                158
==============================================  =====================  ==================

A fraction bit on the posteriors and messages was not tried again, because
it would widen the posteriors past ``W + 2`` bits (8 bits at ``W = 6``).

Synthesized alone at the default parameters and the slow corner, with
``clk`` constrained at 2,046 ps and 40% of the cycle at every port, the
decoder meets timing with 272.3 ps of worst setup slack (``make
synth-ldpc``). The worst path runs from the control pipeline into the new
posterior of the variable-node update.
