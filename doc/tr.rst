Timing recovery
===============

The timing recovery unit ``kr_tr`` drives the 7-bit phase interpolator code.
At the read gate it measures the phase of the preamble on the raw ADC words,
steps the code to the nearest bit centre, loads the frequency into the loop
integrator and runs a second-order loop. The loop works on the preamble
angles first and, from the acquisition length on, on the Mueller-Muller error
of the equalized samples against tentative decisions from a decision-feedback
slicer in the unit. The slicer's decisions and errors also go to adaptation.

Ports
-----

=====================  ===  ===========  ====================================================
Port                   Dir  Width        Description
=====================  ===  ===========  ====================================================
``clk``                in   1            Channel clock
``rst_n``              in   1            Asynchronous reset, active low
``adc_sample``         in   8 x 7        Raw ADC word, lane 0 earliest
``read_gate``          in   1            Servo read gate, its rising edge starts the word count
``seq_rx_start``       in   1            Start of a read or replay, with ``seq_rx_cmd``
``seq_rx_cmd``         in   rx_cmd_t     Only ``replay`` is used
``seq_rx_profile``     in   profile_t    Target and TIMING_ACQ, TIMING_TRK fields, sampled
                                         with ``seq_rx_start``
``seq_rx_freq``        in   zone_freq_t  The zone's frequency word, sampled with
                                         ``seq_rx_start``
``fe_eq_valid``        in   1            Equalized word valid
``fe_eq_sample``       in   8 x 8        Equalized word, two's complement
``fe_ta_flag``         in   1            Asperity flag of the equalized word
``pi_code``            out  7            PI code, from a flop
``tr_seq_freq_valid``  out  1            One cycle, the integrator of a read that stayed in
                                         lock, one edge after the loop sees the gate fall
``tr_seq_freq``        out  18           Integrator value with ``tr_seq_freq_valid``
``tr_adapt_valid``     out  1            Decisions and errors valid, 5 cycles after their
                                         equalized word on ``fe_eq_sample``
``tr_adapt_decision``  out  8            Tentative bits, 1 for NRZ 1, with ``tr_adapt_valid``
``tr_adapt_error``     out  8 x 8        Equalized sample less the ideal sample, saturated,
                                         with ``tr_adapt_valid``
=====================  ===  ===========  ====================================================

===============  =======  ==========================================================
Parameter        Default  Meaning
===============  =======  ==========================================================
``FE_LATENCY``   12       Cycles from a raw word on ``adc_sample`` to its equalized
                          word on ``fe_eq_sample``
``PI_LATENCY``   6        Cycles from the edge at which the interpolator samples a
                          code to the edge at which it launches the word it moves
``FREQ_LIMIT``   10240    Integrator limit in 1/4096 codes per cycle
``DOUBT_LIMIT``  24       Slicer error at which a word's timing error is dropped
===============  =======  ==========================================================

Units and timing
----------------

Phases are counted in PI codes (T/128). A positive phase error means that
the sample is taken late. Words are numbered from the read gate: word 0 is
the word on ``adc_sample`` in the cycle after the edge that first samples
``read_gate`` high, and word ``n`` is on the port ``n`` cycles later. A code
that leaves the ``pi_code`` flop in cycle ``c`` is sampled by the
interpolator one edge later and moves word ``c + PI_LATENCY + 1``. With the
plant's defaults that is word ``c + 7``.

The code never moves by more than 16 in one cycle, counting the wrap from 127
to 0 as one step. Internally the code is kept unwrapped modulo 512 (four bit
periods), and the loop's phase accumulator holds the wanted code in 1/4096
codes. Each cycle the code moves toward the rounded accumulator by at most 16.

Preamble angle
--------------

Each raw word ``y[0..7]`` is correlated with the period-4 preamble:

.. code-block:: text

   I = y0 - y2 + y4 - y6
   Q = y1 - y3 + y5 - y7
   angle = atan2(-Q, I)            in quarter codes, 2048 a turn

The angle comes from a vectoring CORDIC (pre-rotation by half a turn when
``I < 0``, then eleven iterations with ``atan(2^-i)`` in 1/64 codes, rounded
to quarter codes). The angle of word ``n`` is available in cycle ``n + 4``.
For the ``1100`` preamble sampled at bit centres the angle is 64 codes plus
a multiple of 128, so the sampling error of the word is

.. code-block:: text

   e[n] = wrap128(angle[n] - 64)                  codes, -64 to 64
   a[n] = wrap128(e[n] - code_in_force[n])        media phase

where ``code_in_force[n]`` is the code that moved word ``n`` (the flop value
11 cycles before the angle is available). The correlation cancels any
baseline offset because each sum has two positive and two negative samples.

Zero-phase start
----------------

Acquisition starts when ``seq_rx_start`` arrives with ``replay`` clear within
4 cycles of the gate's rising edge. The accumulator is set to the current code
and the integrator to zero. Words 0 to 2 are skipped because the first
preamble bits carry the start of the Lorentzian tails.

==========  ====================================================================
Cycle       Action
==========  ====================================================================
7           Coarse step: the accumulator moves to ``-a[3]``, at the bit centre
            within 64 codes of the present code
9           Fine step and frequency load, from words 3, 4 and 5 (below)
10 on       Loop on the preamble angles with the acquisition gains, raised by
            the schedule below, for the angles of words up to ``N - 1``
``N + 4``   Tracking gains, the loop runs on the integrator alone
``N + 20``  Loop on the Mueller-Muller error of words ``N + 2`` on
==========  ====================================================================

Here ``N`` is the acquisition length in words, ``acq_bits / 8``, counted from
the gate. The angle of word ``n`` is ready in cycle ``n + 4`` and its
Mueller-Muller error in cycle ``n + FE_LATENCY + 6``. Two words past the
acquisition length are skipped so that the slicer settles on data first.

The acquisition length must cover the preamble and no more. On the preamble
the target's response is ``64 x[k-1]``, and a slicer whose history is one bit
late also sees a consistent sequence (with a larger margin), so the
Mueller-Muller errors of preamble words are meaningless. With the plant's
16-bit gate offset and the 192-bit preamble the right value is 208 bits. With
128 bits the loop loses lock in the testbench.

With ``r4 = wrap128(a[4] - a[3])`` and ``r5 = wrap128(a[5] - a[3])``, the
fit gives the frequency ``f = r5 / 2`` codes per cycle and the phase at word 4,
``a[3] + r4/2 + r5/4``. The fine step predicts the phase to word 17, the first
word that the step reaches, 13 words past the fit centre:

.. code-block:: text

   predicted = a[3] + r4/2 + (27/4) r5
   accumulator <- code + wrap128(-predicted - code)
   integrator  <- -f

Both steps take the bit centre nearest the present code, so the slew is
never longer than 64 codes (four cycles). The first corrected sample is in
word 15, record bit 104, and a 64-code step is complete at word 18, record
bit 128. A start phase near half a bit with the drift pointing away from the
coarse choice needs up to 80 codes, so the first one or two words of the
measured window still carry the slew (see the results).

The integrator, and so the frequency load, is limited to ``FREQ_LIMIT``
(10,240, or 2.5 codes per cycle, 0.24%), a little more than the 0.2% offset
the drive allows. A three-word fit can be off by well over a code per cycle,
and the limit keeps such an estimate from throwing the loop further.

While the loop runs on the angles, its shifts are never larger than a
schedule that follows the gains of a least-squares line fit through the
angles seen so far. ``m`` counts the angles from word 3 (word 6 is ``m = 4``):

=========  ========  ========
``m``      Kp shift  Ki shift
=========  ========  ========
4, 5       3         4
6, 7       3         5
8, 9       3         6
10         4         6
11 to 15   4         7
16 on      4         8
=========  ========  ========

Loop
----

Every cycle with a valid phase error ``e`` (in codes, from the preamble angle
or the Mueller-Muller detector) the loop forms the error that the code now
commanded would see. It adds what the code has moved since the detected word
was sampled, removes the integrator ramp over the delay, and removes the
corrections of the two errors still in the loop pipeline:

.. code-block:: text

   e_now = e + (accumulator - code_in_force) - D * integrator
           - (kp1 + ki1) * e_now[-1] - (kp2 + 2 ki2) * e_now[-2]
   integrator  <- integrator  - ki * e_now
   accumulator <- accumulator + integrator - (kp + (D + 3) ki) * e_now

with ``kp = 4 * 2^-kp_shift`` and ``ki = 4 * 2^-ki_shift``, each error keeping
the gains it was formed with. ``e_now`` is wrapped to a bit period while the
loop runs on the angles. ``D`` is the delay from the detected word to the word
that the present accumulator moves: 11 cycles for the preamble angle and
``FE_LATENCY + PI_LATENCY + 7`` (25 by default) for the Mueller-Muller error.
The terms are applied two cycles after ``e_now`` is formed, so the accumulator
holds them three cycles after the error. The ``(D + 3) ki`` part is the
frequency correction carried over the delay, which makes the loop a
least-squares phase and frequency tracker of the detected words. The pending
terms make each error count once although errors come every cycle.

Sign conventions and gains
~~~~~~~~~~~~~~~~~~~~~~~~~~

A larger code samples later, and every error in the unit is positive for a
late sample: the plant's phase error, the angle error ``e`` and the
Mueller-Muller error. The loop subtracts the error, so a late sample lowers
the code. At +2,000 ppm the code falls by 2.05 codes a cycle.

The angle detector has a slope of 1 by construction. On the plant with PW50
2.5 and the 7-bit ADC its reading departs from the true phase by up to 2.5
codes, from quantization and from the third harmonic of the preamble that
aliases onto the fundamental, and its slope near zero is about 1.3. The
Mueller-Muller detector's slope, computed in floating point from the
plant's Lorentzian read-back, the ADC and the testbench's equalizer with
true decisions, is 1.3 codes per code on random data and 3.25 on the
preamble.

With the tracking defaults (Kp shift 6, Ki shift 12) the proportional gain is
``1/16 + 28/1024 = 0.090`` per cycle and the integral gain ``1/1024``. With the
detector slope of 1.3 this is a loop of natural frequency 0.036 rad per
cycle and damping 1.6, with a time constant of about 8 cycles. The only
delay it sees is its own three-cycle pipeline, because the 25-cycle detector
delay is taken out by the code history.

In tracking, Mueller-Muller errors of words before ``N + 2`` are not used, so
the loop runs on the integrator alone from cycle ``N + 4`` to ``N + 19``.

Tentative decisions
-------------------

The slicer decides the NRZ bit ``x[k]`` (+1 for 1) of each equalized sample
``y[k]`` against the target ``t0`` to ``t4`` of the profile:

.. code-block:: text

   x[k] = sign(t0) * sign(y[k] - t1 x[k-1] - t2 x[k-2] - t3 x[k-3] - t4 x[k-4])

with a zero difference decided as +1 (times ``sign(t0)``). It is
loop-unrolled: the 16 feedback values are computed when the target is loaded,
every sample is compared with all 16 in one stage, and the eight lanes then
select their comparisons in sequence. The ideal sample is
``yhat[k] = t0 x[k] + ... + t4 x[k-4]`` and the error sent to adaptation is
``y[k] - yhat[k]`` saturated to 8 bits. Decisions and errors leave 5 cycles
after their equalized word and ``tr_adapt_valid`` is high for them while a
read or replay is active and the word is not flagged.

The Mueller-Muller error of a word is

.. code-block:: text

   e = (sum over k of  y[k-1] yhat[k] - y[k] yhat[k-1]) >> 6      quarter codes

over the eight samples of the word, the first one paired with the last sample
of the previous word, saturated to 10 bits. It is ready 6 cycles after the
equalized word. A word in which any sample's slicer error reaches
``DOUBT_LIMIT`` (24, against the slicer margin of 16) gives no error to the
loop, because such a word probably holds a wrong decision, and a burst of
them would otherwise push the loop off the bit centre. With a 2.5 PW50 channel equalized to the target
(16, 32, 0, -32, -16) its slope is about 1.3 codes per code of error.

Asperities, fallback and replay
-------------------------------

The timing loop holds while an asperity is flagged: the accumulator keeps
moving by the integrator and no error is used. During the start, a flag
discards the estimate. The unit waits for the flag to clear and restarts the
count at word 0, so the windows are again three clean words. If the flag
clears only after the acquisition length, the integrator is set to zero,
the code is kept, and the loop runs on the Mueller-Muller error with the
acquisition gains for ``fallback_bits / 8`` cycles before it takes the
tracking gains.

A ``seq_rx_start`` with ``replay`` set holds the code and the loop until the
next start, and the slicer and adaptation outputs run on the replayed words.
When ``read_gate`` falls the loop stops and the code holds.

Assertions
----------

``kr_tr_checker`` asserts that ``pi_code`` never moves by more than 16 codes
in a cycle, counting the wrap, that it holds while the loop is idle or in a
replay, and that it is never unknown.

Results
-------

The unit testbench ``dv/unit/tr`` drives the unit from the plant with a
preamble and random data, and a stand-in 12-tap equalizer to the target
(16, 32, 0, -32, -16) with the 12-cycle front-end latency. The profile has the
register defaults except the acquisition length of 208 bits. It sweeps 16
starting phases at +2,000 and -2,000 ppm with white noise off and measures
the RMS phase error over record bits 128 to 191. It then reads whole sectors
with 2% RMS jitter and measures record bits 192 to 37,711, without white noise
and at 36 and 30 dB SNR. Every missed target raises an error. The figures
come from the ``tr`` entry of ``make test`` (file list
``dv/unit/tr/files.f``, top ``kr_tr_tb``, seed 1).

==========================================  ========  ======================================
Measurement                                 Target    Result
==========================================  ========  ======================================
Preamble bits 128 to 191, best of 32 runs   < 3% T    0.79% T
Preamble bits 128 to 191, median            < 3% T    2.2% T
Preamble bits 128 to 191, worst of 32 runs  < 3% T    8.2% T (6 of 32 fail)
Sector, 2% jitter, +2,000 ppm               < 5% T    0.92% T
Sector, 2% jitter, -2,000 ppm               < 5% T    1.15% T
Sector, 2% jitter, 36 dB SNR                < 5% T    1.46% T
Sector, 2% jitter, 30 dB SNR                < 5% T    2.45% T
==========================================  ========  ======================================

The preamble target is missed at start phases of -0.5, -0.375 and -0.3125 T
at -2,000 ppm, and 0.3125 and 0.375 T at +2,000 ppm. In these runs the coarse
step from word 3 chooses a bit centre that the drift then moves past 64
codes, so the slew runs into words 18 and 19, or the three-word frequency
estimate is off by about a code per cycle and the loop is still pulling it
in at word 18. The angles that reach word 18 in time are those of words 3 to
about 6, so the window leaves little room for either.

The tracking loop holds lock with the 2% jitter. With white noise it is
limited by the tentative decisions: the slicer's margin is the main tap, 16,
and its errors propagate. Single-sector runs (started with ``+phase``,
``+ppm``, ``+jitter`` and ``+snr``) gave the results below, all with 2%
jitter. A figure near 20% or more means that lock was lost.

=========  ==========  ==========  ==========
SNR        Phase       Offset      RMS error
=========  ==========  ==========  ==========
36 dB      0.0 T       +2,000 ppm  2.73% T
36 dB      -0.4 T      -2,000 ppm  1.32% T
33 dB      0.3 T       -2,000 ppm  1.46% T
30 dB      0.0 T       +2,000 ppm  17.8% T
30 dB      0.125 T     -2,000 ppm  1.45% T
30 dB      0.4 T       +2,000 ppm  1.70% T
30 dB      -0.25 T     -2,000 ppm  1.52% T
27 dB      -0.25 T     -2,000 ppm  1.99% T
24 dB      0.0 T       +2,000 ppm  2.49% T
24 dB      0.25 T      +2,000 ppm  21.4% T
=========  ==========  ==========  ==========

Without the slicer-error gate every one of these runs at 30 dB and below
lost lock. At 24 dB the slicer alone makes about one error in six bits in
the same floating-point model, so tracking at the use case 1 SNR points needs better
tentative decisions than this slicer gives.
