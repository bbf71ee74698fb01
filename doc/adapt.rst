Adaptation and statistics
=========================

The adaptation unit ``kr_adapt`` adapts the FIR taps and the detector target
by LMS, keeps the sample-capture buffer that a REDECODE replays, and counts
two histograms, one of the slicer error and one of the inline bank's LLR
magnitudes. The LMS runs on the words of every read and replay, pairing each
equalized sample and its FIR input with the decision that timing recovery made
for it. The adapted taps go to the front end as soon as they change, and the
adapted target goes to the detector banks and to timing recovery at the next
sector start. A READ whose descriptor has the capture flag set writes the raw
ADC words of its sector into the capture buffer, and a later REDECODE plays
them back into the front end, one per cycle with no gap, so the read path sees
the sector again with the timing loop held. Everything is controlled and read
through the registers from 0x800.

Parameters and ports
--------------------

======================  =======  =============================================================
Parameter               Default  Meaning
======================  =======  =============================================================
``FIR_TAPS``            12       Equalizer taps in use, 8 to 16
``LLR_W``               6        LLR width of the inline bank, 5 to 7
``DECISION_LATENCY``    5        Cycles from an equalized word to its decisions, set by the
                                 timing recovery specification
======================  =======  =============================================================

==========================  ===  ============  ==========================================================
Port                        Dir  Width         Description
==========================  ===  ============  ==========================================================
``clk``                     in   1             Channel clock
``rst_n``                   in   1             Asynchronous reset, active low
``seq_adapt_reg_valid``     in   1             Register request valid
``adapt_seq_reg_ready``     out  1             Register request ready
``seq_adapt_reg_req``       in   reg_req_t     Address, write flag, write data, byte strobes
``adapt_seq_rsp_valid``     out  1             One-cycle pulse, the response to the accepted request
``adapt_seq_rsp``           out  reg_rsp_t     Read data and error, valid with ``adapt_seq_rsp_valid``
``adc_sample``              in   8 x 7         Raw ADC word, lane 0 earliest
``read_gate``               in   1             Servo read gate
``seq_rx_start``            in   1             One-cycle pulse, a read or a replay starts
``seq_rx_cmd``              in   rx_cmd_t      Start command, ``capture`` and ``replay`` are used
``seq_rx_profile``          in   profile_t     Zone profile of the start, ``fir_tap`` and ``target``
                                               are used
``rx_seq_replay_busy``      out  1             A replay is running
``adapt_fe_replay_valid``   out  1             The replay word is valid
``adapt_fe_replay_sample``  out  8 x 7         Replayed ADC word
``fe_adapt_sample``         in   8 x 9         FIR input ``a`` of a front-end word, 9 cycles before
                                               the same word's ``fe_eq_sample``
``fe_eq_valid``             in   1             Equalized word valid
``fe_eq_first``             in   1             With ``fe_eq_valid``, the first word of the record that
                                               the last ``seq_rx_start`` began
``fe_eq_sample``            in   8 x 8         Equalized word
``fe_ta_flag``              in   1             The equalized word is flagged by the asperity detector
``tr_adapt_valid``          in   1             Decisions and errors valid
``tr_adapt_decision``       in   8             Tentative decisions, 1 for NRZ 1
``tr_adapt_error``          in   8 x 8         Slicer error, two's complement
``idet_sync_valid``         in   1             Inline bank LLR beat valid
``idet_sync_ready``         in   1             Inline bank LLR beat ready
``idet_sync_llr``           in   16 x LLR_W    Inline bank LLRs, two's complement
``adapt_fe_tap_valid``      out  1             One-cycle pulse, load ``adapt_fe_tap``
``adapt_fe_tap``            out  16 x 10       Adapted taps, same format as the profile
``adapt_rx_target_apply``   out  1             Use ``adapt_rx_target`` in place of the profile target
``adapt_rx_target``         out  5 x 8         Adapted target, same format as the profile
==========================  ===  ============  ==========================================================

All outputs leave from flops. The front end drives ``fe_adapt_sample`` from
its AGC output register, so a word taken by the front end at edge ``e`` is on
``fe_adapt_sample`` at edge ``e + 3`` and on ``fe_eq_sample`` at edge
``e + 12``. The top level places a mux on the target of the receive profile:
with ``adapt_rx_target_apply`` high, timing recovery, the inline bank and the
scheduler's job record (and through it the global bank) take
``adapt_rx_target`` where they would take ``seq_rx_profile.target``.

Register port
-------------

A request is taken at an edge where ``seq_adapt_reg_valid`` and
``adapt_seq_reg_ready`` are both high. We call that edge ``A``. A write takes
effect at edge ``A + 1``, and the response is driven from flops at the same
edge, so ``adapt_seq_rsp_valid`` is high for exactly the one cycle after
``A + 1``. A read returns the register as it stood before edge ``A + 1``, and
the response to a write carries zero read data.
``adapt_seq_reg_ready`` is low in the cycle after ``A``, so one request is in
flight at a time.

Capture
-------

A capture starts when ``seq_rx_start`` is sampled high with ``replay`` clear
and either ``capture`` set or the unit armed by ``ADAPT_CTRL.CAPTURE_ARM``. We
call that edge ``S``. The sequencer raises ``seq_rx_start`` two edges after the
first edge that samples ``read_gate`` high (see the interface specification,
section Gates and the sector pulse), so the unit keeps the ADC word and the
gate of the last two edges in a delay line. Word 0 of the capture is the ADC
word sampled at edge ``S - 2``, the first word that the front end takes for the
sector, and word ``w`` is the one sampled at edge ``S - 2 + w``.

Word ``w`` is stored if ``read_gate`` was high at the edge that sampled it and
the words before it were stored, up to 4,736 words (``FULL_RATE_CYCLES``). A
read takes a record of 4,724 words, and the 12 extra words cover a gate held a
little longer than that, so a REDECODE replays the whole record. The
capture ends at the first word sampled with ``read_gate`` low or after the
4,736th word. The buffer then holds exactly the words that the front end took
as valid during the read, and ``ADAPT_STATUS`` shows the capture as held with
its length in words.

A capture is kept until the next capture starts, a write of
``ADAPT_CTRL.CAPTURE_CLEAR`` or a channel reset. A READ without the capture
flag leaves it alone. The old capture is dropped as soon as the next one starts,
even if the new one is later cut short. The arm is used up by the next READ,
with or without its own capture flag.

The capture buffer is one ``kr_ram_1rw`` of 4,736 words of 56 bits (lane ``i``
at bits ``7i + 6`` to ``7i``). The RAM's contents are not reset, only the
length and the held flag.

Replay
------

A replay starts when ``seq_rx_start`` is sampled high with ``replay`` set, at
edge ``R``. With a capture of ``L`` words held, the unit reads the words from
the buffer and drives them on ``adapt_fe_replay_sample`` with
``adapt_fe_replay_valid`` high for exactly ``L`` consecutive cycles, word 0 in
the cycle after edge ``R + 3``. ``rx_seq_replay_busy`` rises at edge ``R`` and
falls at the edge where ``adapt_fe_replay_valid`` falls, so it is high for
``L + 3`` cycles. The capture stays held after the replay and can be replayed
again.

For example, a READ with the capture flag and a read gate held for 4,730
cycles stores 4,730 words, and a REDECODE then holds
``rx_seq_replay_busy`` high for 4,733 cycles.

A REDECODE with no capture held replays 4,736 words of zeros with the same
timing. The read path then sees a silent sector, finds no sync mark and
completes the command with SYNC_LOST, and ``ADAPT_STATUS.REPLAY_EMPTY`` is set
until the next replay starts. We chose this over a replay of no words because
every later stage then ends the sector in its normal way.

The front end reloads its loops at ``seq_rx_start``, and words taken before a
start never update the loops after it. In a live read the first two words of
the sector come before the start, while in a replay every word comes after it,
so the two AGC and baseline runs can differ in their first two words.

Error histogram
---------------

Every lane of a word with ``tr_adapt_valid`` high is counted in one of 16
bins by the magnitude of its error ``e`` (8 bits, two's complement):

=======  ========================  =========================
Bin      Magnitude ``|e|``         Example errors
=======  ========================  =========================
0        0 to 3                    -3, 0, 3
k        ``4k`` to ``4k + 3``      bin 5 holds -23 and 20
15       60 and above (to 128)     -128, 60, 127
=======  ========================  =========================

The counters are 32 bits and saturate at 0xFFFFFFFF. A word sampled at edge
``E`` is in the counters from edge ``E + 3`` on. A write of 1 to
``ADAPT_CTRL.HIST_CLEAR`` at edge ``A + 1`` sets all 16 counters to zero and
drops the words in the pipeline, so exactly the words sampled after edge
``A + 1`` are counted.

The pipeline has four stages: the input word is registered, the bin of each
lane is found, each bin counts its lanes (0 to 8), and each counter adds its
count. No stage holds more than an 8-bit negate or a 32-bit add of a 4-bit
value. Both histograms share the last two stages (``kr_adapt_bin_hits`` and
``kr_adapt_bin_count``). The counter adds its low 16 bits and picks the high
half with or without the carry, which was formed in parallel, because a whole
32-bit carry chain with the saturation behind it came within a few
picoseconds of the channel clock in the LLR histogram.

LMS adaptation
--------------

The LMS minimizes the mean square of the slicer error ``e = y - yhat`` over
the FIR taps ``h`` and the target ``t`` together, where ``y`` is the
equalized sample and ``yhat`` the ideal sample of the decisions. Both move
against the gradient of ``e^2``, the taps with the FIR input ``a`` and the
target with the decisions. The target's main tap ``t0`` never adapts, which
keeps the pair from shrinking to zero and keeps the slicer margin of timing
recovery where the profile puts it. Every sample of a word adds to the
gradient, and the gradient of ``N`` words is summed before one update. All
arithmetic is integer and the update is exact, so a model that follows this
section matches the RTL update for update.

The unit computes the error itself from the decisions, the equalized samples
and its own copy of the target, rather than using ``tr_adapt_error``. With the
target adaptation off, the two are equal. With it on, the unit's error follows
the adapted target while timing recovery keeps the sector's target.

Stream
~~~~~~

At every edge ``c`` the unit forms one word of its stream from

* ``tr_adapt_valid`` and ``tr_adapt_decision`` sampled at ``c``,
* ``fe_eq_valid``, ``fe_eq_sample`` and ``fe_ta_flag`` sampled at ``c - L``,
  with ``L = DECISION_LATENCY``,
* ``fe_adapt_sample`` sampled at ``c - L - 9``.

Every edge gives a word, valid or not, and ``n = 8c + i`` numbers lane ``i``
of the word at edge ``c``. For each sample

.. code-block:: text

   x[n] = +1 if decision bit i is 1, else -1
   y[n] = lane i of fe_eq_sample                    (8 bits)
   a[n] = lane i of fe_adapt_sample                 (9 bits)

Samples before lane 0 (``x[n-j]``, ``a[n-k]``) come from the words of the
previous edges, whether those were valid or not.

A word is used if ``tr_adapt_valid``, ``fe_eq_valid`` and not ``fe_ta_flag``
hold for it and it belongs to the current run. A run begins with every start
``S`` (an edge that samples ``seq_rx_start`` high), and its words are the
record's first word, the word that comes with ``fe_eq_first``, and every word
after it. In a live read that is the word taken at edge ``S - 2``, the first
under the gate, which the unit samples at ``S + 11``, so the run's first
stream word is at edge ``S + 11 + L``. In a replay it is replayed word 0.
Words between ``S`` and the first word, which belong to the last record,
are dropped. Timing recovery already drops flagged words, and the flag test
makes the hold during an asperity independent of that.

Error and gradients
~~~~~~~~~~~~~~~~~~~

For each lane of a used word, with the error target ``u0`` to ``u4`` (8 bits
each, see Windows below):

.. code-block:: text

   yhat[n] = u0 x[n] + u1 x[n-1] + u2 x[n-2] + u3 x[n-3] + u4 x[n-4]
   e[n]    = sat(y[n] - yhat[n], -128, 127)
   q[n]    = e[n]                    with LMS_CTRL.SIGN_ERROR clear
             sgn(e[n]) in -1, 0, 1   with LMS_CTRL.SIGN_ERROR set

and the word's gradient terms are

.. code-block:: text

   P_k = sum over i = 0..7 of q[8c+i] * a[8c+i-k]    k = 0 .. FIR_TAPS-1   (20 bits)
   Q_j = sum over i = 0..7 of q[8c+i] * x[8c+i-j]    j = 1 .. 4            (12 bits)

Tap 0 pairs with the newest FIR input as in the front end, so ``P_k`` is the
correlation that tap ``k`` sees. None of these sums can overflow its width.

Windows
~~~~~~~

The used words of a run are counted from 0, and window ``m`` holds the used
words ``m N`` to ``m N + N - 1`` with ``N = 2^(DECIMATION + 3)`` (8 to 1,024
words). The unit keeps the count modulo 1,024 and ends a window with the word
whose count has its ``DECIMATION + 3`` low bits all set, so a change of
``DECIMATION`` within a run takes effect at once and may end one window early
or late. At the end of the window, that is with its last used word, the sums

.. code-block:: text

   A_k = sum of P_k over the window     (30 bits)
   B_j = sum of Q_j over the window     (22 bits)

update the working taps ``H_k`` and the working target ``T_j``:

.. code-block:: text

   r(v, s) = v                          for s = 0
             (v + 2^(s-1)) >>> s        for s = 1 .. 15
   H_k <- sat(H_k - r(A_k, TAP_MU), -2^23, 2^23 - 1)         k < FIR_TAPS
   T_j <- sat(T_j + r(B_j, TARGET_MU), -2^17, 2^17 - 1)      j = 1 .. 4

``H_k`` is 24 bits with 22 fraction bits and ``T_j`` 18 bits with 10
fraction bits. The taps and target in use are their integer parts,
``h_k = H_k >>> 14`` (10 bits, 8 fraction bits, the profile format) and
``t_j = T_j >>> 10`` (8 bits). The tap update is made only with
``TAP_EN`` set and ``TAP_FREEZE`` clear, and the target update only with
``TARGET_EN`` set and ``TARGET_FREEZE`` clear, each read when the update is
applied. ``H_k`` for ``k >= FIR_TAPS`` and ``T_0`` never change by LMS. A
start drops the window in progress and every update that would be applied at
or after it (see Pipeline below for the edge of an update).

The error target of window ``m`` is ``t`` as it stood after the update of
window ``m - 2``, and for windows 0 and 1 it is ``t`` at the start. We delay it
by a whole window so that the error of a word never depends on how many
cycles separate the words, which leaves the model free of cycle timing.

As a guide to the step sizes, one update moves a tap by about
``2^-(22 + TAP_MU)`` times the sum of ``e a`` over the window in units of 1.0,
so with an FIR input near its RMS of 64 a tap mode settles in about
``2^(10 + TAP_MU)`` samples. The target settles in about
``2^(10 + TARGET_MU)`` samples. In sign-error mode ``q`` stands for the error
divided by its mean magnitude, so the same shift gives a larger step by about
that magnitude.

Start, carry and software writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At a start ``S`` the window count returns to 0 and the error target is set to
the new ``t``. The working values are loaded from the start's profile unless
they carry over:

* ``H_k <- fir_tap[k] * 2^14`` for all 16 taps, unless ``TAP_EN`` and
  ``CARRY`` are both set,
* ``T_j <- target[j] * 2^10`` for all 5 taps, unless ``TARGET_EN`` and
  ``CARRY`` are both set.

With ``CARRY`` clear every sector therefore adapts from its own zone's values,
and with it set the adaptation continues across sectors and zones from where
it stopped. A set that is not enabled always follows the profile.

A write to ``LMS_TAPk`` sets ``H_k`` to the written tap times ``2^14``, and a
write to ``LMS_TARGET`` or ``LMS_TARGET4`` sets each written ``T_j`` to the
byte times ``2^10``, ``T_0`` included. The write takes effect at edge ``A + 1``
and wins over an update at the same edge. A start at the same edge wins over
the write for a set that it reloads. Software copies the adapted values into a
zone profile by reading ``LMS_TAP0`` to ``LMS_TAP15``, ``LMS_TARGET`` and
``LMS_TARGET4`` and writing them to the profile's words of the same layout.

Taps to the front end
~~~~~~~~~~~~~~~~~~~~~

With ``TAP_EN`` set the unit drives all 16 ``h_k`` on ``adapt_fe_tap`` with a
one-cycle ``adapt_fe_tap_valid``

* from edge ``S`` for a start, so the front end loads them at ``S + 1``, just
  after the profile taps, and they apply from word 0 of the sector,
* from edge ``c + 7`` for an update of a window whose last word is at edge
  ``c``, the edge at which the update is applied,
* from edge ``A + 1`` for a write to ``LMS_TAPk``.

With ``TAP_EN`` clear the port stays idle and the front end runs on the
profile taps. The taps change during a sector. A tap load reaches the errors
of the stream about 23 cycles later with the default latency, so with windows of 8 words
the gradient of the next window or two still comes from the old taps. Short
windows therefore want small steps.

Target to the detector and timing recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target changes only between sectors. The unit keeps a sector open from a
start ``S`` until the first later edge that samples both ``read_gate`` and
``rx_seq_replay_busy`` low. At every edge that finds no sector open and does
not sample ``seq_rx_start`` high, it loads ``adapt_rx_target`` with ``t`` as
it stands after that edge and ``adapt_rx_target_apply`` with ``TARGET_EN``. The two outputs therefore hold
from the edge before a start until the sector's input has ended, and every
unit that takes the target at the start, or later in the sector, sees the same
value. The applied target of a sector is ``t`` after the last update applied
before its start, so in a REDECODE that follows a failed read the replay runs
on the target learnt from that read.

For example, with ``TARGET_EN`` set, ``CARRY`` clear, ``TARGET_MU`` 2 and
``DECIMATION`` 3 (64 words), a read in zone 1 adapts ``t1`` to ``t4``
from zone 1's target in about 73 updates over its 4,714 words. The next
sector, a REDECODE of that read, runs with the adapted target, while its own LMS starts
again from zone 1's target.

Pipeline
~~~~~~~~

With the word of the stream at edge ``c`` the steps are registered as below.
No stage holds more than a 4 by 9 multiplier, an add of sixteen partial
products, or one wide add with its saturation. The rounding half of ``r`` enters the update
as the carry into the adder, and the step is clamped to one bit more than the
value it moves, which changes no result.

=======  =================================================================
Edge     Step
=======  =================================================================
c        Stream word, FIR input history, decision history
c + 1    Partial ideal sums ``u0 x[n] + u1 x[n-1] + u2 x[n-2]`` and
         ``u3 x[n-3] + u4 x[n-4]``, error target switch
c + 2    Error ``e`` and ``q``
c + 3    Products of ``a`` with the low and the high four bits of ``q``,
         and ``Q_j``
c + 4    ``P_k``
c + 5    Window sums ``A_k``, ``B_j``
c + 6    Rounded steps ``r(A_k, TAP_MU)``, ``r(B_j, TARGET_MU)``
c + 7    ``H_k``, ``T_j``, tap port
=======  =================================================================

The error target switch at ``c + 1`` for the last word of window ``m - 1``
takes ``t`` after window ``m - 2``, which was applied at least ``N - 6``
edges earlier. This is why ``N`` is at least 8.

Decisions at the operating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LMS learns only as long as each equalized word meets the decisions of its
own bits. The FIR can absorb an offset of a few samples by moving its taps,
but not a whole word. With decisions a word late, the cross term of the
gradient is gone and the update pulls every tap toward zero, because the best
equalizer for a goal that the input does not predict is no equalizer.
Decisions that come early ask the causal FIR to predict bits it has not seen,
which ends the same way. This is how use case 6 failed at every point when
timing recovery drove its decisions two cycles ahead of ``tr_adapt_valid``.
The stream must therefore be aligned exactly as the section Stream gives it,
and the checker asserts it on every word (see Assertions).

Decision errors are much milder. At the 1% point of use case 1 the windowed
Viterbi detector of timing recovery gets 3% to 5% of the bits wrong on the
default taps, and each wrong bit pulls its samples toward a wrong ideal
sample, so the taps settle slightly smaller than the Wiener solution of the
written bits. On the model this costs at most 0.04 dB. The AGC sits ahead of
the FIR and regulates the FIR input only, so it does not trade gain with the
LMS, and the fixed target keeps the scale of the goal. The step size matters
more: with ``TAP_MU`` 0 the gradient noise of 64-word windows holds the taps
0.2 to 0.4 dB off, while ``TAP_MU`` 3 settles within 0.05 dB. No update is
clamped at these points. We run use case 6 with ``DECIMATION`` 3 and
``TAP_MU`` 3.

The model study below plays a record of 36,000 random bits at the bit centres
through the plant model and closes the model's LMS around the FIR, starting
from the default taps, for three passes. The figures are dB above the Wiener
solution of the written bits after the last pass (``make uc6-model``).

=========  ======  ==========  ========  =========  ===========  ==========  ============
PW50/T     SNR     Viterbi     Default   Viterbi    Written      Viterbi,    Viterbi a
           (dB)    bit errors  taps      decisions  bits         TAP_MU 0    word late
=========  ======  ==========  ========  =========  ===========  ==========  ============
2.5        17.92   2.86%       0.15      0.02       0.01         0.23        10.99
2.5        30      0           0.09      0.04       0.04         0.39        22.24
2.8        17.92   4.67%       0.15      0.04       0.00         0.17        10.46
2.8        30      0           1.93      0.02       0.02         0.43        21.55
=========  ======  ==========  ========  =========  ===========  ==========  ============

At the top level, ``make uc6`` runs a live read from the default taps and six
replays of its capture at each point, with the timing loop's decisions, and
compares the read-back taps with the Wiener solution of the captured samples.
A capture whose Wiener error lies more than 3 dB above that of the same bits
played at the bit centres has slipped and fails the run. The table below was
measured at the earlier 1% point (``make uc6 UC6_SNR="17.76 30"``).

=========  ======  ===========  ===========  ========  =========  ===========
PW50/T     SNR     Wiener       Bit centres  Default   Live read  Last replay
           (dB)    error (dB)   (dB)         taps
=========  ======  ===========  ===========  ========  =========  ===========
2.5        17.76   -10.77       -10.83       0.25      0.03       0.03
2.5        30      -22.01       -22.17       0.49      0.16       0.15
2.8        17.76   -10.23       -10.29       0.24      0.03       0.05
2.8        30      -21.39       -21.55       2.07      0.19       0.15
=========  ======  ===========  ===========  ========  =========  ===========

Every point is within the 0.5 dB of use case 6, and no live read leaves the
taps worse than the default ones. ``top/adapt_lms_short`` runs the PW50/T 2.8
plant at 30 dB and 17.92 dB with two replays in CI.

LLR histogram
-------------

The LLR histogram counts the magnitudes of the inline bank's output LLRs,
sixteen per beat, one bin per magnitude. A beat is taken at an edge where
``idet_sync_valid`` and ``idet_sync_ready`` are both high, exactly as the
framer takes it. With ``LMAX = 2^(LLR_W - 1) - 1`` (31 for the default width),
LLR ``v`` goes to bin ``min(|v|, LMAX)``, so bins 0 to ``LMAX`` are used and a
value of ``-2^(LLR_W - 1)``, which the bank never sends, would land in the
last one.

Each bin has a live counter of 32 bits that saturates at 0xFFFFFFFF. The unit
counts the beats it takes modulo 2,357 (``SECTOR_BITS / 16``, one sector of
37,712 LLRs, as the framer does), and the beat that completes the count ends a
sector. ``LLR_HIST_CFG.ACCUMULATE`` picks what the bins show:

* Clear (sector mode, the reset value): at the end of each sector every bin
  copies its live count, this beat included, into a 16-bit snapshot,
  saturated at 0xFFFF, and the live counters restart from 0. ``LLR_HISTm``
  reads the snapshot, so the registers hold the last complete sector and
  change only at a sector's end.
* Set (accumulated): the live counters never restart and ``LLR_HISTm`` reads
  them.

The mode can change at any time. The snapshot is taken only in sector mode,
and a switch to it lets the live counts so far run into the first snapshot.
A beat taken at edge ``E`` is in the counters from edge ``E + 3`` on, and an
end of sector at ``E`` makes its snapshot at ``E + 3``.
``ADAPT_CTRL.LLR_HIST_CLEAR`` at edge ``A + 1`` sets the live counters and the
snapshots to zero and drops the beats in the pipeline, so exactly the beats
taken after edge ``A + 1`` are counted. It does not move the sector count,
which only ``rst_n`` clears. With no LLR at 0 in a sector, for example,
``LLR_HIST0`` reads 0 after it, and the 64 addresses always answer, bins above
``LMAX`` reading 0.

The pipeline matches that of the error histogram: the beat is registered, the
bin of each LLR is found, each bin counts its LLRs (0 to 16), and each counter
adds its count in the shared counter module.

Registers
---------

The unit answers the addresses 0x800 to 0xFFF. An address not listed below,
or with bits 1:0 not zero, completes with ``apb_pslverr``. A write to a
read-only register is ignored without error. Byte strobes apply as in the
rest of the map, so a control bit is written only with ``apb_pstrb[0]`` set.

==========  =================  ====  ==========  ========================================================
Address     Name               Type  Reset       Fields
==========  =================  ====  ==========  ========================================================
0x800       ADAPT_CTRL         WO    0           [0] CAPTURE_ARM, [1] CAPTURE_CLEAR, [4] HIST_CLEAR,
                                                 [5] LLR_HIST_CLEAR, write 1 to act, reads 0
0x804       ADAPT_STATUS       RO    0           [0] capture held, [1] capturing, [2] armed,
                                                 [3] replaying, [4] REPLAY_EMPTY, [28:16] capture
                                                 length in words
0x808       LMS_CTRL           RW    0           [0] TAP_EN, [1] TAP_FREEZE, [2] TARGET_EN,
                                                 [3] TARGET_FREEZE, [4] SIGN_ERROR, [5] CARRY,
                                                 [10:8] DECIMATION, [19:16] TAP_MU, [27:24] TARGET_MU
0x80C       LMS_STATUS         RO    0           [0] target applied (``adapt_rx_target_apply``),
                                                 [1] sector open, [31:16] windows ended in the current
                                                 run, saturating at 0xFFFF
0x810       LLR_HIST_CFG       RW    0           [0] ACCUMULATE
0x900 ..    ERR_HIST0 .. 15    RO    0           Error histogram bin 0 to 15, at ``0x900 + 4 * bin``
0x93C
0xA00 ..    LMS_TAP0 .. 15     RW    see below   [9:0] ``h_k``, signed, 8 fraction bits, at
0xA3C                                            ``0xA00 + 4 * k``
0xA40       LMS_TARGET         RW    0xE0002010  [7:0] ``t0``, [15:8] ``t1``, [23:16] ``t2``,
                                                 [31:24] ``t3``, signed
0xA44       LMS_TARGET4        RW    0xF0        [7:0] ``t4``, signed
0xB00 ..    LLR_HIST0 .. 63    RO    0           LLR histogram bin 0 to 63, at ``0xB00 + 4 * bin``
0xBFC
==========  =================  ====  ==========  ========================================================

The LMS registers have the
layout of the zone profile's FIR_TAP, TARGET and TARGET4 words, and reset to
the profile's reset values (``LMS_TAPk`` resets to the nominal equalizer of
the interface specification), so a word read from one can be written to the
other unchanged.
A byte strobe that is clear keeps the byte, and for ``LMS_TAPk`` byte 1 holds
bits 9:8 of the tap.

``capturing`` is set from edge ``S`` until the capture ends, and the length
field then counts the words stored so far. ``replaying`` is
``rx_seq_replay_busy``.

Requests that meet
------------------

=====================================================  ======================================================
Requests                                               Outcome
=====================================================  ======================================================
CAPTURE_CLEAR and CAPTURE_ARM in one write             The capture is dropped and the unit is armed
CAPTURE_CLEAR during a capture                         The capture stops and nothing is held
CAPTURE_CLEAR during a replay or at edge ``R``         The replay runs to its end, nothing is held after it
CAPTURE_CLEAR at edge ``S``                            The clear wins, the capture does not start
CAPTURE_ARM at edge ``S``                              The start sees the old arm, the new one waits for the
                                                       next READ
Replay start during a capture                          The capture ends with the words stored so far, and
                                                       the replay plays them
READ start during a replay                             No capture starts (the sequencer refuses a read gate
                                                       during a replay)
HIST_CLEAR and counted words at the same edge          The clear wins, words sampled up to that edge are lost
LLR_HIST_CLEAR and counted beats at the same edge      The clear wins, beats taken up to that edge are lost
LMS register write and an update at the same edge      The write wins for the registers it writes
LMS register write and a start reloading the same set  The reload wins
LMS_CTRL write during a sector                         Enable, freeze and the fields apply from edge
                                                       ``A + 1``, the applied target and its select change
                                                       only after the sector
=====================================================  ======================================================

Resets
------

``rst_n`` clears the held flag, the length, the arm, a capture or replay in
progress, both histograms, the sector count of the LLR histogram, the LMS
pipeline and the register port, and sets the LMS registers, the working taps
and target and the applied target to their reset values with the select low.
A reset during a capture therefore leaves no capture held, and a REDECODE
after it replays zeros.

Assertions
----------

``kr_adapt_checker`` asserts that every accepted register request gets exactly
one response and that no response comes without one, that a capture starts
exactly two edges after a rising read gate and never during a replay, that the
buffer is never written during a replay and never addressed past its end, that
the replay word is valid only while ``rx_seq_replay_busy`` is high and has no
gap, that the capture length never exceeds 4,736, and that no histogram
counter decreases except at a clear or, for the LLR histogram in sector mode,
at a sector's end. For the LMS it asserts that ``adapt_fe_tap_valid`` is high
only with ``TAP_EN`` set, that ``adapt_rx_target`` and its select never change
while a sector is open or at a start, and that the unit's own error of every
used word equals the ``tr_adapt_error`` sent with it whenever the error target
is the sector's target and ``SIGN_ERROR`` is clear. A decision port off by
even one word fails that assertion at once, long before the taps shrink.

Synthesis
---------

The unit is synthesized on its own at the slow corner with
``make synth TOP=kr_adapt RTL_LIST=syn/kr_adapt.f SYN_SDC=syn/kr_unit.sdc``.
Those constraints put the channel clock on ``clk`` at the 2,046 ps of the
whole design and give every other input and output a fifth of the cycle. The
unit meets the clock with no timing exception: the worst setup slack is
+182.5 ps, on the LMS tap update, with none of the 10,842 endpoints failing.

Tests
-----

The unit testbench (``dv/unit/adapt``) drives the ports directly and compares
the taps, the target, the register reads and both histograms with its own
records and with the adaptation model, and the top-level tests in
``dv/tests/adapt`` cover the capture, the replay and use case 6. Among them,
``top/adapt_target_redecode_low_snr`` reads a sector under a reversed target
at 18.92 dB (the 1% point plus 1 dB), which fails, and recovers it on a
REDECODE of its capture after the target is corrected. The Python tests of the
model check the LMS on the windowed Viterbi's decisions at the 1% point on
both plants, and the collapse with decisions a word late. The test plan lists
the tests in its section Adaptation and use case 6.
