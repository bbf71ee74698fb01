Front-end conditioning
======================

The front end ``kr_fe`` takes the eight ADC samples of each ``clk_ch`` cycle
and turns them into eight equalized samples with an erasure flag each. Every
lane goes through the same steps: input select, baseline restoration, digital
AGC, and an 8-way FIR with ``FIR_TAPS`` taps. A thermal-asperity detector
watches the baseline-restored samples and marks whole cycles as erased. The
unit never stalls. A word (the eight samples of one cycle) leaves exactly 12
cycles after it enters, whatever the parameters and the profile.

This document defines the arithmetic, the loop equations and the timing
closely enough for a floating-point model. The FIR and the saturation are
exact integer operations, and a model that uses the integer formulas below
for them matches the RTL bit for bit once it is given the same AGC output.

Parameters and ports
--------------------

=============  =======  =======  =================================
Parameter      Default  Range    Meaning
=============  =======  =======  =================================
``FIR_TAPS``   12       8 to 16  Equalizer taps in use
=============  =======  =======  =================================

Every port is on ``clk`` (``clk_ch``). Lane 0 is the earliest sample.

===========================  ===  ===========  ===============================================
Port                         Dir  Width        Description
===========================  ===  ===========  ===============================================
``clk``                      in   1            Channel clock
``rst_n``                    in   1            Asynchronous reset, active low
``adc_sample``               in   8 x 7        ADC samples, two's complement
``read_gate``                in   1            Servo read gate
``seq_rx_start``             in   1            One-cycle pulse, a read or a replay starts
``seq_rx_replay``            in   1            The start is a replay, valid with ``seq_rx_start``
``seq_rx_profile``           in   profile      Read-active zone profile, stable between starts
``adapt_fe_replay_valid``    in   1            The replay word is valid
``adapt_fe_replay_sample``   in   8 x 7        Replayed ADC samples
``adapt_fe_tap_valid``       in   1            One-cycle pulse, load ``adapt_fe_tap``
``adapt_fe_tap``             in   16 x 10      New FIR taps, same format as the profile
``fe_eq_valid``              out  1            The output word is valid
``fe_eq_first``              out  1            The output word is the first of the latest start's record
``fe_eq_sample``             out  8 x 8        Equalized samples, two's complement
``fe_eq_erasure``            out  8            Erasure flag per sample
``fe_ta_flag``               out  1            OR of ``fe_eq_erasure``
``fe_adapt_sample``          out  8 x 9        AGC output ``a`` of the word at edge 3, for the LMS
===========================  ===  ===========  ===============================================

The profile fields in use are ``fir_tap``, ``agc_gain_init``, ``agc_shift``,
``agc_amplitude``, ``baseline_shift``, ``ta_threshold``, ``ta_guard_before``
and ``ta_guard_after`` (interface specification, section Zone profiles). The
unit copies the loop shifts and ``agc_amplitude`` at a start, and the FIR
taps into a working set. The other fields are read straight from
``seq_rx_profile``, which must be stable between starts.

Words and timing
----------------

A word is taken at a rising edge of ``clk``. If ``adapt_fe_replay_valid`` is
high at that edge the word is ``adapt_fe_replay_sample``, otherwise it is
``adc_sample``. The word is valid if ``adapt_fe_replay_valid`` is high at
the same edge, or if ``read_gate`` is high and not held by a replay (see
Replay below).

The output of a word taken at edge ``e`` is driven from flops at edge
``e + 12``: ``fe_eq_sample``, ``fe_eq_erasure``, ``fe_ta_flag`` and
``fe_eq_valid`` all belong to that word, and ``fe_eq_valid`` is its valid bit.
Invalid words still move through the pipeline and still fill the FIR's
history, so the unit never stalls or skips. Flags are only driven on valid
words. For example, a word taken at the first edge that samples ``read_gate``
high comes out 12 edges later with ``fe_eq_valid`` high.

Below, ``n`` counts samples and ``w`` counts words, so sample ``n`` is lane
``n mod 8`` of word ``n div 8``. A start is the edge that samples
``seq_rx_start`` high.

Record mark
-----------

``fe_eq_first`` marks the first word of the record that the latest start
began, so that the units that store or count a record begin it there. For a
read it is the word taken at the first edge that samples ``read_gate`` high,
and for a replay (``seq_rx_replay`` high with the start) the first word with
``adapt_fe_replay_valid`` high. A read starts two edges after its first word,
so every word that opens a gate or a replay carries a mark through the
pipeline, and the output passes the first mark of the started kind that
reaches it after the start. ``fe_eq_first`` comes exactly once for each
start, always after it and with ``fe_eq_valid`` high.

Words past the record still leave with ``fe_eq_valid`` high, so with a gate
held longer than the record and a short low time the next start comes while
the last words of the earlier gate are in the pipeline. For example, when a
gate is held 10 words past its record and low for 2 cycles, the last 8 of
those words reach the other units after the next start and before its mark.
A gate that starts nothing, such as a read gate ignored during a replay,
gives no mark.

Data path
---------

All values are integers in two's complement. ``sat(v, lo, hi)`` clamps ``v``
to ``[lo, hi]``, and ``>>>`` is an arithmetic shift right (floor).

================  =====  ==========================================================
Value             Bits   Definition
================  =====  ==========================================================
``x[n]``          7      Input sample
``D``             24     Baseline estimate, 16 fraction bits, ``D / 2^16`` LSB
``d``             8      ``(D + 2^15) >>> 16``, the estimate rounded to an integer
``b[n]``          8      ``sat(x[n] - d, -128, 127)``
``G``             24     Gain, unsigned, 20 fraction bits
``g``             12     ``G >> 12``, unsigned, 8 fraction bits (profile format)
``a[n]``          9      ``sat((b[n] * g + 128) >>> 8, -256, 255)``
``h[k]``          10     Working tap ``k``, signed, 8 fraction bits
``y[n]``          8      ``sat((sum over k < FIR_TAPS of h[k] * a[n-k] + 128) >>> 8, -128, 127)``
================  =====  ==========================================================

Tap 0 applies to the newest sample. With a single tap of 0x100 at index
``k`` the output is ``a[n-k]`` saturated to 8 bits. The reset taps, the
nominal equalizer, have their largest tap at ``FIR_TAPS/2`` and therefore
delay the signal by ``FIR_TAPS/2`` samples on top of the 12 cycles. ``y`` is
``fe_eq_sample``.

The AGC output ``a`` is one bit wider than the equalized sample, because the
AGC regulates the RMS and the data peaks sit about 2.3 times above it. With the
default target of 64 a data sample reaches about 150, and the FIR taps bring
the level down to the detector's target.

Baseline loop
-------------

The baseline estimate removes the mean of ``b``. After each word ``w`` that
updates the loops (see Loop updates below),

.. code-block:: text

   S_b[w] = sum of b over the 8 samples of word w          (11 bits)
   D     <- sat(D + S_b[w] * 2^(13 - s), -2^23, 2^23 - 1)  with s = baseline_shift

where a negative power of two is an arithmetic shift right. Per word the
estimate moves by the word's mean of ``b`` times ``2^-s``, so the time constant
is about ``2^s`` words (256 words, 2,048 samples, at the reset value 8). The
new ``D`` is first used for ``b`` of word ``w + 4``, and because of that delay
shifts below 2 make the loop unstable. The unit has no decision-error input, so the estimate
follows the mean of the restored signal.

AGC
---

The AGC holds the RMS of ``a`` at ``T = agc_amplitude``. It works in two
phases after each start.

**Preset.** At the start, ``G = agc_gain_init * 2^12``. The preset then
measures four words of the preamble. The read gate may rise up to
``READ_LEAD_MAX_BITS`` (64) bits before the first preamble bit, and the read
record allows ``SM1_SEARCH_BITS`` (16) more, so the preamble can begin as late
as record bit 80, in record word 10. Record words are counted from the first
valid word after a word that was not valid, which is the word taken at the
first edge that samples ``read_gate`` high, or the first replayed word. The
preset measures the first 4 words that update the loops from record word 12
on. The two words past record word 10 keep the measurement clear of the ramp of
the first preamble transition.

We count record words rather than words after the start because a read starts
two words after its first word and a replay four edges before it. A read and
its REDECODE therefore measure the same record words. For example, with the
preamble starting at record bit 8 the measured words hold preamble bits 88 to
119, and with a gate lead of 64 bits on top they hold bits 24 to 55.

The measured words give

.. code-block:: text

   P = sum of b[n]^2 over their 32 samples
   M = min(P >> 5, 16383)                  (mean square, 14 bits)

If a word in the measurement is held by an asperity, the measurement starts
again with the next updating word at or after record word 12. When it is complete and ``M`` is not 0,
the gain is set to ``T / sqrt(M)`` through a table:

.. code-block:: text

   j   = smallest of 0 .. 6 with M * 4^j >= 2^12
   i   = (M * 4^j) >> 8                      (16 to 63)
   R   = round(4096 / sqrt(i + 0.5))         (table of 48 entries, 514 to 1008)
   g   = min((T * R * 2^j) >> 8, 4095)
   G  <- g * 2^12

The table error is below 1.8% of the exact gain. If ``M`` is 0 the gain stays
at its initial value. For example, the plant's preamble at its default scale
has an RMS of about 19.5, ``M`` is about 380, ``j = 2``, ``i = 23``,
``R = 845``, and ``g = 845`` (3.30) for ``T = 64``, where the exact gain is
3.28. With continuous valid words and no asperity, the measurement ends with
record word 15 and the preset gain is applied to ``a`` from record word 21 on.
At a gate lead of 0 the preamble lasts to record word 24, so the preset gain is
in place before SM1 at every lead.

**Tracking.** From the first word that was scaled by the preset gain, every
word that updates the loops moves the gain:

.. code-block:: text

   E[w] = sum over the 8 samples of (T^2 - min(a[n]^2, 4 T^2))     (21 bits)
   G   <- sat(G + E[w] * 2^(4 - s), 0, 2^24 - 1)   with s = agc_shift

Clipping the square at ``4 T^2`` keeps a few overloaded words (an asperity
before it is detected, say) from pulling the gain far down. The new ``G`` is
first used for ``a`` of word ``w + 5``. Near the target the loop gain per word
is about ``2^(-12-s) T^2 / g``, which is 0.0047 for ``T = 64``, ``g = 3.3``
and the reset shift 6, a time constant of about 210 words. We keep it that
slow because the power of a single word of data varies a lot, and a faster
loop modulates the signal: at shift 3 the gain wanders by about 3% RMS on
random data, at shift 6 by about 0.5%. The loop gain must stay well below 0.3
(five words of delay), which limits short shifts to small ``T^2 / g``.

Note that the RMS of random data is about 10% below that of the preamble at
PW50/T 2.5, so after the preset the gain rises by that much over the first
200 words or so of data.

Asperity detector
-----------------

A thermal asperity adds a large, slowly decaying offset, so the detector
looks at the mean of ``b`` over the last 16 samples rather than at single
samples:

.. code-block:: text

   S16[w] = S_b[w] + S_b[w-1]
   det[w] = (ta_threshold != 0) and |S16[w]| > 4 * ta_threshold

The threshold is therefore in quarter LSBs of the 16-sample mean. The reset
value 100 detects a mean offset above 25 LSB, about half the peak of an
isolated transition at the plant's default scale, while random data at that
scale stays below 13 LSB. A threshold of 0 turns the detector off. The
detector runs on every word, valid or not, and does not restart at a start.

With ``Ga = ta_guard_after`` and ``Gb = min(ta_guard_before, 8)``, word ``w``
is flagged if any ``det[v]`` is set for ``w - Ga <= v <= w + Gb``. All eight
samples of a flagged valid word have ``fe_eq_erasure`` set. The guard before
is limited to 8 words because the unit holds 8 words of delay behind the
detector for it. A larger field value acts as 8.

For example, with the reset guards of 8 and 8, a strong flat asperity over
words 100 to 224 is detected on words 100 to 225 (word 225 still has word 224
in its 16-sample window), and words 92 to 233 are flagged. Because the
detector sees restored samples, slow baseline wander does not trip it.

Loop updates
------------

A word updates the loops if it is valid, a start has been seen since reset, it
was taken at or after the latest start, and it is not held. A word is held if
any ``det[v]`` is set for ``w - Ga <= v <= w``. The guard before does not
apply to the loops, because those words were already used when the asperity
was detected. ``read_gate`` low with no replay therefore holds both loops, and
so does an asperity.

At a start, ``D`` is set to 0, ``G`` to the initial gain, the preset is
restarted and the FIR working taps are loaded from the profile. Words taken
before the start never update the loops after it.

FIR taps
--------

The working set holds ``FIR_TAPS`` taps and resets to the profile's reset
values, the nominal equalizer ``FIR_NOMINAL_TAPS`` for ``FIR_TAPS`` taps
(interface specification, section Zone profiles). It is loaded from
``seq_rx_profile.fir_tap`` at a start and from ``adapt_fe_tap`` at an edge
that samples ``adapt_fe_tap_valid`` high. If both come at the same edge, the
profile wins. Taps at or above ``FIR_TAPS`` are ignored. A load at edge ``e``
applies to every output sample of the words taken at edge ``e - 3`` and later,
so one output word never mixes two tap sets.

Replay
------

A REDECODE replays captured ADC words through ``adapt_fe_replay_sample``.
The sequencer pulses ``seq_rx_start`` for it as for a read, so the loops
reload and run on the replayed words exactly as they did on the live ones.
For the result to match the live read, the replay should be continuous,
because a cycle without a replayed word still moves the pipeline and the FIR
history.

A replay record holds replayed words only. The receiver is idle at a replay
start, so the words still in the pipeline belong to no record, and the start
drops them, the word leaving at the start edge included. From the start,
``read_gate`` adds no words until an edge after the first replayed word
samples ``read_gate`` and ``adapt_fe_replay_valid`` both low. ``fe_eq_valid``
is therefore low from the start until the first replayed word leaves with
``fe_eq_first``, and a read gate that the sequencer ignores during the replay
adds no words, even when it stays high past the last replayed word.

For example, take a replay whose last word is taken at edge ``L``. A gate
first sampled high at ``L`` or ``L + 1`` feeds no words until it has been
seen low, and the sequencer ignores it. A gate first sampled high at
``L + 2`` finds the hold ended at ``L + 1`` and its first word is taken at
``L + 2``, after one empty cycle. That is the earliest READ that the
sequencer starts after a replay (interface specification, section Gates and
the sector pulse), and timing recovery needs the empty cycle before a
record's first word.

Pipeline
--------

Word ``w`` taken at edge ``e`` is registered as below. The figures are the
edges after ``e``.

=======  ===============================================================
Edge     Step
=======  ===============================================================
0        Input select, valid bit
1        Baseline subtract (``b``)
2        AGC product in two halves, word sum ``S_b``, squares of ``b``
3        AGC halves joined, round and saturate (``a``), ``det``, sum of
         squares
4        FIR products, baseline update, preset accumulation, clipped
         square of ``a``
5        FIR first adder level, AGC error ``E`` and its shifted step
6        FIR adder levels, gain update
7        FIR final sum, round and saturate (``y``)
8 to 11  Data delay
12       Output flops, with the flag decided once ``det[w + 8]`` is known
=======  ===============================================================

Timing recovery closes its tracking loop through these 12 cycles.

Implementation
--------------

``kr_fe`` holds the input select, the valid and record-mark pipelines and
the output delay, and instantiates one submodule per step:

=====================  ============================================================
Module                 Job
=====================  ============================================================
``kr_fe_baseline``     Baseline subtract, word sum and the baseline loop
``kr_fe_agc``          Gain product, preset, tracking loop
``kr_fe_ta``           Detector, guard counters, loop hold and the erasure flag
``kr_fe_fir``          Working taps and the 8-way FIR
``kr_fe_checker``      Assertions, bound in simulation only
=====================  ============================================================

The FIR has ``8 * FIR_TAPS`` multipliers of 10 by 9 bits. Each tap reaches
all eight lanes, so a product is taken in two halves (the upper five bits of
the tap, signed, and the lower five, unsigned) and both halves are registered.
The first adder level joins them, a two-level stage and a final stage with
rounding and saturation follow, so no stage holds more than a 5 by 9
multiplier or two adder levels. The loop steps are shifted a stage ahead, so each
loop update holds one wide add and its saturation. The preset runs once per sector in three registered steps
(normalize, table and multiply, shift and clamp). The adder tree has the same depth
for every ``FIR_TAPS``.

The AGC product is split the same way: the sample times the gain's upper six
bits and times its lower six bits are registered apart, and the rounding stage
adds them before it rounds. The whole 8 by 12 product behind the baseline
subtract missed the channel clock by 99 ps in a synthesis of ``kr_fe`` on its
own, and the split leaves no failing path there (see Synthesis).

Synthesis
---------

``kr_fe`` is synthesized on its own at the slow corner of ASAP7 with
``syn/kr_fe.f`` and ``syn/kr_fe.sdc``: the channel clock of 2,046 ps, 40% of
the cycle taken before the unit by the ADC word and the read gate and 20% by
the other inputs and outputs, and no timing exception. The run goes through
the synthesis script of ``tools/`` in the same way as ``make synth`` with
``TOP=kr_fe RTL_LIST=syn/kr_fe.f SYN_SDC=syn/kr_fe.sdc``. Its report times
ideal clocks with wires by fan-out:

=============  ========  ==========  ==================  ===============================
Version        Cells     Registers   Worst setup slack   Worst path
=============  ========  ==========  ==================  ===============================
Whole product  34,698    5,395       -99.1 ps            AGC product, 3 failing
Split product  35,173    5,467       +72.3 ps            AGC preset energy, none failing
=============  ========  ==========  ==================  ===============================

Tests
-----

The unit testbench ``dv/unit/fe`` instantiates the unit with ``FIR_TAPS`` 8,
12 and 16 side by side on the same inputs, with the plant of the testbench
behind the ADC port and ``pi_code`` held at 0. In every test, each output
sample of each size is compared with a direct convolution computed in the
testbench from the AGC output and the taps the testbench loaded, every
``fe_eq_valid`` with the valid bit that the rules above give the word taken
12 cycles earlier, and every ``fe_eq_first`` with the words that the stimulus
gives as the first of a started read or replay.

================  ===============================================================
Test              What it checks
================  ===============================================================
``fe_fir``        Random words (full scale included), random gate and replay
                  valid bits and random taps loaded through ``adapt_fe_tap``,
                  with no start, so the loops are idle and the AGC output must be
                  the input word: latency, saturation, replay select, the
                  reset taps up to the first load, tap loads
``fe_agc``        A preamble and 4,000 random bits at amplitudes 0.5, 1.0 (with
                  white noise at 24 dB) and 1.6: the preset gain against the
                  exact ``T / RMS`` of the measured words, the word at which the
                  preset gain takes over, the RMS of ``a`` against ``T``
``fe_baseline``   The same sector with and without sine wander (0.2, period
                  4,000 samples), baseline shift 4: wander left in ``b``
``fe_asperity``   A 1,000-bit asperity of amplitude 1.0 from record bit 1,200,
                  flat with threshold 100, then decaying over 1,500 T with
                  threshold 80: every word inside flagged, guard spans, no flag
                  elsewhere, gain held
``fe_preset``     Reads at gate leads 0, 16 and 64 bits with white noise at
                  24 dB, each followed by a replay of its record: the measured
                  words inside the preamble (from the plant's sample
                  positions), the AGC output on either side of the preset
                  against the table arithmetic above computed in the testbench
                  from ``b``, and the same restored words and gain in the read
                  and the replay
``fe_first``      Back-to-back reads at every low time from 1 to 12 cycles,
                  gates that start nothing, a replay right behind a read's
                  words, a read from the second edge after a replay's last
                  word, and ignored read gates inside a replay, over its start,
                  from its middle past its end and rising with its last word
                  or the edge after it: one mark per start, on the gate's or
                  the replay's first word, and no gate word inside a replay
                  record
``fe_reset_mid``  A reset inside a flagged asperity, then the same sector from
                  the first cycle after the reset, with the ADC quiet up to its
                  gate as before the fresh read: every output, flag, ``b``,
                  ``a`` and gain equal to the fresh read's
================  ===============================================================

Results
-------

Measured by ``make test`` (unit tests ``fe_fir``, ``fe_agc``, ``fe_baseline``,
``fe_asperity`` and ``fe_preset``, seed 1). The limits are the testbench's own.
The requirements set none for the front end alone, and use case 5 is judged at
the top level. The AGC and preset words are record words, and the asperity
words count from the start.

=====================================  ==================================  ==========
Figure                                 Result                              Limit
=====================================  ==================================  ==========
Latency, ``adc_sample`` to output      12 cycles, 3,010 words per size     exact
                                       bit-exact
Preset gain error, amplitude 0.5       -1.00%                              2%
Preset gain error, amplitude 1.0       -0.25%                              2%
Preset gain error, amplitude 1.6       -0.40%                              2%
RMS of ``a``, words 21 to 25           63.0, 65.1, 64.0                    5% of 64
RMS of ``a``, words 300 to 484         62.3, 64.5, 64.6                    5% of 64
Gain within 2% of its final value      from bit 1,536, 1,336, 1,136        none
Gain RMS deviation on data             0.38%, 0.26%, 0.50%                 none
Preset at gate leads 0, 16, 64 bits    media bits 88.5 to 119.5,           preamble
                                       72.5 to 103.5, 24.5 to 55.5
Preset gain code, read and replay      811, 811, 796, equal in both        equal
Baseline wander left                   7.71 LSB RMS in, 1.44 out (0.19)    0.35
Asperity words, flat                   151 to 275 after the start
Flagged words, flat                    143 to 283 (8 before, 8 after),     every word
                                       none missed, none stray             inside
Flagged words, decaying                143 to 283 (8 before, 8 after),     every word
                                       none missed, none stray             inside
Gain across the asperity               3.301 to 3.309 (flat),              2%
                                       3.239 to 3.244 (decaying)
=====================================  ==================================  ==========

The settling figures show the preamble-to-data level change described under
AGC rather than the preset.
