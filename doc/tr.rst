Timing recovery
===============

The timing recovery unit ``kr_tr`` drives the 7-bit phase interpolator code.
At the read gate it finds the preamble in the raw ADC words, steps the code
toward the nearest bit centre, and fits a line to the preamble's phase while
the code follows the fit. After the preamble it tracks with an 8-way
Mueller-Muller detector on the equalized samples, whose decisions come from a
short windowed Viterbi detector on the profile's target. The same decisions and
their errors go to adaptation. A record (the words of one read or replay)
begins with the word that the front end marks with ``fe_eq_first``, and
every word is decided and measured on the target of its own record.

Ports
-----

=========================  ===  ==========  =====================================================
Port                       Dir  Width       Description
=========================  ===  ==========  =====================================================
``clk``                    in   1           Channel clock
``rst_n``                  in   1           Asynchronous reset, active low
``adc_sample``             in   8 x 7       Raw ADC word, lane 0 earliest
``read_gate``              in   1           Servo read gate, its rising edge starts the word count
``seq_rx_start``           in   1           Start of a read or replay, with ``seq_rx_cmd``
``seq_rx_cmd``             in   rx_cmd_t    Only ``replay`` is used
``seq_rx_profile``         in   profile_t   Target, TIMING_ACQ, TIMING_TRK, ACQ_DETECT and
                                            TA_THRESHOLD fields, sampled with ``seq_rx_start``
``seq_rx_freq``            in   18          Zone frequency (FREQ of the zone's ZONE_FREQ word),
                                            sampled with ``seq_rx_start``
``seq_rx_freq_known``      in   1           KNOWN of the same word
``fe_eq_valid``            in   1           Equalized word valid
``fe_eq_first``            in   1           With ``fe_eq_valid``, the first word of the record that
                                            the last ``seq_rx_start`` began
``fe_eq_sample``           in   8 x 8       Equalized word, two's complement
``fe_ta_flag``             in   1           Asperity flag of the equalized word
``pi_code``                out  7           PI code, from a flop
``tr_seq_freq_valid``      out  1           One-cycle pulse, write ``tr_seq_freq`` back to the zone
``tr_seq_freq``            out  18          Loop integrator at the end of the record of a read that
                                            the monitor passed
``tr_adapt_valid``         out  1           Decisions and errors valid
``tr_adapt_decision``      out  8           Tentative bits, 1 for NRZ 1
``tr_adapt_error``         out  8 x 8       Equalized sample less the ideal sample, saturated
=========================  ===  ==========  =====================================================

===============  =======  ==========================================================
Parameter        Default  Meaning
===============  =======  ==========================================================
``FE_LATENCY``   12       Cycles from a raw word on ``adc_sample`` to its equalized
                          word on ``fe_eq_sample``
``PI_LATENCY``   6        Cycles from the edge at which the interpolator samples a
                          code to the edge at which it launches the word it moves
``FREQ_LIMIT``   10240    Integrator limit in 1/4096 codes per cycle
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
periods), and the loop's accumulator holds the wanted code in 1/4096 codes.
Each cycle the code moves toward the rounded accumulator by at most 16.

The read gate may rise 0 to 64 bits (``READ_LEAD_MAX_BITS``) before the first
preamble bit. Acquisition does not count on the gate's position, because it
starts on the preamble itself. The slot sample regions and the capture buffer
hold a whole sector at that lead together with the SM1 search window.

Acquisition
-----------

Acquisition works on the raw ADC words, so that it never waits for the front
end. Word ``n`` is on the port in cycle ``n``, and the ``pi_code`` flop value of
cycle ``n + 4`` is the first that reflects it. This four-cycle path is the
acquisition latency. The phase of word ``n`` leaves the phase module
(``kr_tr_phase``) at the end of cycle ``n + 1``, the fit (``kr_tr_acq``) takes
it in cycle ``n + 2``, and the loop loads the fit's target in cycle ``n + 3``.
No stage holds an iterative angle computation.

Correlation and phase
~~~~~~~~~~~~~~~~~~~~~

Each raw word ``y[0..7]`` is correlated with the period-4 preamble:

.. code-block:: text

   I = y0 - y2 + y4 - y6                     10 bits
   Q = y3 - y1 + y7 - y5                     10 bits
   M = |I| + |Q|                             10 bits, unsigned
   S = y0 + y1 + ... + y7                    11 bits

The angle of the pair ``atan2(Q, I)`` is 512 codes a turn, because the
preamble repeats every four bits. For the ``1100`` preamble sampled at bit
centres it is 64 codes plus a multiple of 128. The unit measures it in one of
two ways, both in 1/64 codes modulo the turn.

*Table.* Both components are shifted up together until one of them has its
first bit below the sign at bit 8. Their sizes in ones' complement (one LSB
short for a negative component) are folded into the first octant, and the
larger one's bits 7 to 2 and the smaller one's bits 8 to 2 index an octant
table of 8,192 angles, each taken at the centre of its cell. A cell spans 4
LSB of each normalized size, so the table angle is within 0.8 codes of
``atan2``. The fold is undone with the signs of ``I`` and ``Q``. The
correlation registers ``I``, ``Q`` and the shift in the word's own cycle, and
the shift, fold and table follow in the next.

*Rotation.* When the fit already predicts the word's phase, the pair is
rotated back by the reference angle ``theta`` (whole codes), and the rotated
quadrature times the reciprocal of the preamble amplitude is the small angle
left:

.. code-block:: text

   cs = (COS[theta] * recip + 128) >> 8           COS, SIN in 1/256
   ss = (SIN[theta] * recip + 128) >> 8           recip in 1/4096 codes per LSB
   phase = ((theta << 12) + Q cs - I ss + 32) >> 6

The sine and cosine are looked up in the cycle before the word and scaled in
the word's own cycle. ``recip`` is ``4096 * 512 / (2 pi A)`` from a table of
amplitudes ``A = max(|I|, |Q|) + (3 min(|I|, |Q|) >> 3)``, which is within 7%
of ``sqrt(I^2 + Q^2)``, taken on the start word. Within 10
codes of the reference the small angle and the amplitude estimate lose at most
8% of the distance, which the fit tolerates because the next words measure it
again.

Either way the media phase of word ``n`` is

.. code-block:: text

   a[n] = angle[n] - 64 - code_in_force[n] - bias(sampling error)      1/64 codes

where ``code_in_force[n]`` is the code that moved word ``n`` (the flop value of
cycle ``n - 7``). The correlation cancels any baseline offset because each sum
has two positive and two negative samples. On the plant with PW50 2.5 and the
7-bit ADC the angle of a word departs from the true phase by a sine of about
1.3 codes over the sampling error, from the aliased third harmonic of the
preamble and the rounding of its samples (``preamble_bias_fit`` in the signal
model). A 128-entry table takes 0.6 of that sine off, indexed by the sampling
error: the reference's for a rotated word, the table angle's whole codes for
the others. Removing all of it left up to 2.91% T at a 24-bit gate lead in
the model without noise, 0.6 of it 2.55% T, because the fitted sine also holds
part of the ADC rounding. The unit folds the bias into two columns of the octant table, one
for a fold that adds the octant angle to a multiple of a bit and one for a fold
that subtracts it. The jitter adds about 1.3 codes RMS of noise to each
word's phase at 2% and the white noise 9 codes at 17.7 dB.

A word is hot when ``|S| > 2 * TA_THRESHOLD``, and never when the threshold
is 0. The front end compares four times the same threshold with its sum of 16
samples. The preamble sums to about zero over a word, and an asperity adds a
large offset to every sample. Acquisition judges its words by this check and
not by ``fe_ta_flag``, which arrives ``FE_LATENCY`` cycles too late.

Start
~~~~~

The start word ``s`` is the first word, before word 10 (``START_LIMIT``), with
``M >= ACQ_DETECT`` that is not hot. ``ACQ_DETECT`` is bits 15:8 of the zone's
TIMING_ACQ register, with a reset value of 100. On the default plant a word
full of preamble gives ``M`` of 116 to 160, and a word that holds only the
preamble's first few bits or the tail before them 29 to 97. Such a word's
angle is off by up to 27 codes, so the default keeps it from starting
acquisition. Silence with the noise of the 30% point stays far below the
threshold.

Fit
~~~

Words ``s`` to ``s + 22`` are fitted, word ``s + k`` with count ``k``. Word
``s + 22`` is the last one that holds only preamble bits at every gate lead
when the start word is the first whole preamble word. A word is fitted only if
it and the next word are not hot, and the first hot word ends the fit. The fit
is an alpha-beta filter of the media phase with gains from a constant table
indexed by the count, and it carries the target of the accumulator along, so
that no multiply follows the gain products:

.. code-block:: text

   r = wrap512(a - (p + f)) >> 6                  1/64 codes, floor
   p = p + f + ((alpha[k] r + 8) >> 4)
   f = f + ((beta[k] r + 8) >> 4)
   t = t - f_old - ((gamma[k] r + 8) >> 4)        gamma = alpha + 11 beta
   accumulator <- t + centre,  integrator <- -f

``p`` is the media phase of the newest fitted word (1/4096 codes, modulo 512
codes), ``f`` its drift in 1/4096 codes per word (18 bits, as the zone
frequency, so modulo 64 codes a word) and ``t`` the target
``-(p + 11 f)``, the phase that the code must take to move the word 11 words
on, which is the one that the resulting code moves. At the read start ``p`` is
0, ``f`` is the zone frequency ``f0`` (``-FREQ`` of the zone word when KNOWN is
set and 0 otherwise) and ``t`` is ``-11 f0``. Counts 0 and 1 have gains 1 and
0, so they take the word's own phase with ``f0``. The loads of counts 0 and 1
also choose the bit centre: the loop moves the target by whole bits to the
centre nearest to the present code, and keeps that move (``centre``) for the
rest of the read, so the code never jumps between bit centres. The start
word's load therefore issues a first step of up to 64 codes four cycles after
the word, with no wait for a drift estimate.

The integrator loaded from ``f`` is limited to ``FREQ_LIMIT`` as always, but
``f`` itself is not, because a limited ``f`` no longer follows the line fit:
on cold reads at the 30% point, limiting it raised the lock losses at +2,000
and -2,000 ppm from 69 and 77 to 89 and 103 of 200. The gains on a cold read
are those of a Kalman filter of phase and frequency with an angle variance of
2 codes squared, started on the first angle with a frequency prior of 256
(codes per word) squared, which are those of a least-squares line through
every angle so far, ``2(2n-1)/(n(n+1))`` and ``6/(n(n+1))`` with ``n = k``.
Priors of 2 to 16 gave more reads over the target, not fewer. With the zone
frequency known the frequency is kept and the phase is the mean of the angles
(``1/n`` and 0). A zone word written back by an earlier read is good to about
0.02 codes a word, while a 22-word fit at the 30% point is only good to about
0.35, so the fit does not touch it. The table holds the gains in 1/1024:

====  ============  ===========  ============  ============
k     alpha cold    beta cold    gamma cold    alpha known
====  ============  ===========  ============  ============
0     1024          0            1024          1024
1     1024          0            1024          1024
2     1016          1008         12104         512
3     851           510          6461          341
4     716           307          4093          256
5     614           205          2869          205
6     536           146          2142          171
7     475           110          1685          146
8     427           85           1362          128
9     387           68           1135          114
10    354           56           970           102
11    326           47           843           93
12    302           39           731           85
13    281           34           655           79
14    263           29           582           73
15    247           26           533           68
16    233           23           486           64
17    221           20           441           60
18    210           18           408           57
19    199           16           375           54
20    190           15           355           51
21    182           13           325           49
22    174           12           306           47
====  ============  ===========  ============  ============

The model computes the tables with ``gain_codes`` in the signal model, and
``dv/model/tr_tables.py`` writes them, with the octant, sine, reciprocal and
bias tables, into the package ``kr_tr_table_pkg``.

The phase module needs the predicted phase of a word one cycle before the
word. In that cycle the fit holds the state of four words earlier, so the
reference of word ``n`` is ``round(p + 4 f) + code_in_force[n] + 64`` from
the state after word ``n - 4``. The cycle that fits the start word gives word
``s + 3`` the start word's own phase plus ``3 f0`` instead. Words ``s + 1``
and ``s + 2`` come before any reference and are measured by the table.

Example: a cold read at +2,000 ppm (the media phase grows by 2.05 codes a
word) from a start at -0.375 T on the plant's 16-bit lead has its start word
at word 2, 47 codes early. Its load in cycle 5 places the target at +47 codes,
and the code climbs by 16 a cycle from cycle 6. The fit of words 3 and 4 finds
the drift, so that by cycle 8 the target is 25 codes and the integrator holds
-1.4 codes a cycle. From cycle 10 on the code falls by about 2 codes a cycle.

Acquisition budget
~~~~~~~~~~~~~~~~~~

With the plant's 16-bit gate lead the preamble starts with word 2, and bits
128 to 191 are words 18 to 25. The budget of a start half a bit off, with the
PI latency of 6 cycles and the slew limit of 16 codes a cycle, is:

=================================================  ======================
Step                                               Cycle (word 2 = start)
=================================================  ======================
Start word on the port, correlation and shift      2
Table phase and strength                           3
Start found, first load of the fit                 4
Accumulator takes the target                       5
First code step in the flop (moves word 13)        6
A 64-code step complete (moves word 16)            9
Fitted words 3 to 13 loaded (last moves word 24)   7 to 17
Code of word 18, the first of the window           11
Code of word 25, the last of the window            18
Last fitted word (24) loaded                       28
=================================================  ======================

So the first step is in force three words before the window, and each word of
the window is moved by a code that rests on 6 to 13 fitted words. A line
fitted through them and extrapolated 11 words on is off by about 3.4 times
the phase noise of one word for the first word of the window and 1.3 times
for the last (see Use case 3).

End of the fit
~~~~~~~~~~~~~~

After the last fitted word the accumulator moves by the integrator alone (the
loop coasts) until tracking starts with the Mueller-Muller error of word
``s + 24``, the first word past the preamble at every gate lead.

If no start word is found before word 10, or the fit ends with 8 fitted words
or fewer (counts 0 to 8), the read falls back. With no fitted word the code
stays where it is, and the integrator is loaded from the zone frequency when
KNOWN is set and from zero when not. Otherwise the phase of the fit is kept,
and the integrator is loaded from the zone frequency when it is known. In
both cases tracking starts from word ``s + 24`` (``s`` = 10 when no start was
found) and pulls in the phase alone, with the pull-in Kp shift and the
tracking Ki shift, for ``fallback_bits / 8`` used words, and then takes the
tracking shifts. A frequency pull from a phase far from the bit centre ran the
integrator into its limit in the model, so the fallback trusts the zone's
frequency. A fit that ends with more than 8 words is kept, and the loop
coasts on it through the asperity.

Tracking loop
-------------

Every cycle with a valid Mueller-Muller error ``e`` (in codes) the loop forms
the error that the code now commanded would see. It adds what the code has
moved since the detected word was sampled, removes the integrator ramp over
the delay, and removes the corrections of the two errors still in the loop
pipeline:

.. code-block:: text

   e_now = e + (accumulator - code_in_force) - D * integrator
           - (kp1 + ki1) * e_now[-1] - (kp2 + 2 ki2) * e_now[-2]
   integrator  <- integrator  - ki * e_now
   accumulator <- accumulator + integrator - (kp + (D + 3) ki) * e_now

with ``kp = 4 * 2^-kp_shift`` and ``ki = 4 * 2^-ki_shift``, each error keeping
the gains it was formed with. ``D`` is the delay from the detected word to the
word that the present accumulator moves, ``FE_LATENCY + 17 + PI_LATENCY + 1``
(36 by default). The terms are applied two cycles after ``e_now`` is formed,
so the accumulator holds them three cycles after the error. The ``(D + 3) ki``
part is the frequency correction carried over the delay, which makes the loop
a phase and frequency tracker of the detected words, and the pending terms
make each error count once although errors come every cycle.

A word's error is used when the word is not flagged by ``fe_ta_flag``. Flagged
words and the cycles without an error leave the loop coasting on its
integrator. The integrator is limited to ``FREQ_LIMIT``.

Gain schedule
~~~~~~~~~~~~~

The gains fall as the count of used errors grows, as those of a least-squares
fit do. TIMING_ACQ gives the pull-in shifts and a step length, and TIMING_TRK
the tracking shifts:

.. code-block:: text

   k = number of doublings: the largest k with used >= step * (2^k - 1)
   kp_shift = min(acq_kp_shift + k,     trk_kp_shift)
   ki_shift = min(acq_ki_shift + 2 k,   trk_ki_shift)

``used`` counts the errors used since tracking started, and ``step`` is the
acquisition length field of TIMING_ACQ in bits divided by 8. The schedule is
for cold reads. A read with KNOWN set takes the tracking shifts from its first
used error, because its fit leaves only a few codes of phase error and the
pull-in gains would add noise: in 24 sectors at the 10% point with 2% jitter
and +2,000 ppm, 4 lost lock with the schedule and none without it. A fallback
read does not follow the schedule either (see above).

The defaults come from the model at the 30% point with 2% jitter at
+2,000 ppm, where the acquisition leaves about 9 codes RMS of phase error and
0.35 codes a word of frequency error on a cold read:

===========  ========  ========  ============  ==================
Register     Kp shift  Ki shift  Length        Reset value
===========  ========  ========  ============  ==================
TIMING_ACQ   5         9         128 bits      ``0x0080_6495``
TIMING_TRK   8         14        1,024 bits    ``0x0400_00E8``
===========  ========  ========  ============  ==================

With these shifts the pull-in gains hold for 16 used errors, step at 16 and
48, and reach the tracking shifts after 112 used errors (896 bits). Larger
pull-in gains (Ki shift 6 to 8) made the loop unstable at the 30% point, and
longer pull-in steps raised the error over the first 1,200 bits.

Sign conventions
~~~~~~~~~~~~~~~~

A larger code samples later, and every error in the unit is positive for a
late sample: the plant's phase error, the angle error and the
Mueller-Muller error. The loop subtracts the error, so a late sample lowers
the code. At +2,000 ppm the code falls by 2.05 codes a cycle.

Decision device
---------------

The Mueller-Muller detector needs the ideal sample of each equalized sample.
A short Viterbi detector gives them. Each equalized word gets its own window:
the 8 samples before it, its own 8 and the 8 after it, 24 samples in all. A
16-state Viterbi on the profile's target runs over the window from equal path
metrics, the best end state is traced back, and the decisions of the word's
own 8 samples are kept. The window of word ``w`` needs word ``w + 1``, and the
windows of successive words overlap, so every cycle starts one window and
finishes one.

A state holds the last four decided bits, the newest in bit 0. The branch
from state ``u`` (``x[k-1]`` in bit 0 to ``x[k-4]`` in bit 3) with the new bit
``x[k]`` leads to state ``t = ((u << 1) | x[k]) & 15`` and has the ideal
sample

.. code-block:: text

   yhat = t0 x[k] + t1 x[k-1] + t2 x[k-2] + t3 x[k-3] + t4 x[k-4]      x = +1 or -1

and the branch metric ``(y[k] - yhat)^2``. Each state keeps the smaller of its
two candidates and, on a tie, the one whose dropped bit ``x[k-4]`` is 0. The end
state is the lowest-numbered state of smallest metric. The decisions of the
word and the four bits before it give the word's ideal samples by the formula
above.

The unit (``kr_tr_viterbi``) runs the window in a pipeline of 12 stages of
two Viterbi steps, so one window starts and one ends every cycle. Stage ``s``
takes steps ``2s`` and ``2s + 1``: it subtracts the 32 ideal samples from its
two samples, squares and sums the differences into the 64 metrics of
two-step branches a cycle later, and takes both steps as one radix-4
add-compare-select a cycle after that. A state keeps the lowest-index
candidate of smallest metric, the index being the dropped bit of the second
step (high) and of the first (low), which is the path that two radix-2 steps
with the tie rule above keep. For example, with candidate metrics (7, 5, 5, 9)
both keep candidate 1. The compares take the sign of metric plus branch of one
candidate less those of the other, so they do not wait for the sums. Survivor
registers of 12 bits (the word and its four history bits) travel with the
metrics, and after stage 11 every pair of end metrics is compared to find the
end state.

A sample lies in -128 to 127 and an ideal sample in -640 to 640, so a branch
metric is at most 768^2 = 589,824 and a window of 24 steps at most
14,155,776, which fits the 24-bit path metrics. The metrics start at zero in
every window and never wrap, so the unit needs no normalization and its
decisions are exactly those of the model on integer inputs.

A cycle without a valid word enters the window as a word of zero samples.
The window of a word runs on the target of the word's record, also when the
previous record's last words are still in the pipeline. Each stage has its
own table of the 32 ideal samples, which moves on with its window. The
target taken at ``seq_rx_start`` is loaded into a table for the next record
a cycle later, and a window entering stage 0 takes that table if it starts
on an empty cycle between the start and the record's first word. Any other
window keeps the table of the window before it, so the window of the first
word, which always starts on an empty cycle, and every later window of the
record run on the new table. Stage 0 takes the differences of an empty cycle
straight from its window's table, so the port's valid bit selects only at
the difference register. This rests on three rules for the front end's
output, which the bound checkers assert:

* ``fe_eq_first`` comes at least three cycles after its ``seq_rx_start``
  (the front end's latency gives ten or more),
* the cycle before a first word has no valid word,
* once a cycle without a word follows a start, no word comes until the
  first word.

For example, with the gate low for one cycle between two reads, the
window of read A's last word holds A's last two words and the empty cycle
and runs on A's target, and the window of read B's first word holds the
empty cycle and B's first two words, and runs on B's target. Reset clears the
sample line, every table and the valid pipeline, and drops the words in
flight.

The Mueller-Muller error of word ``w`` is ready 17 cycles after the equalized
word ``w`` arrives, 29 cycles after its raw word:

==============================================  ======
Step                                            Cycles
==============================================  ======
Two-step branch metrics of stage 0              1
Add-compare-select, 12 stages                   12
End state and decisions                         1
Ideal samples, errors, first carry-save levels  1
Remaining carry-save levels                     1
Final sum and saturation                        1
==============================================  ======

The branch differences of stage 0 are taken in the cycle that word ``w - 1``
arrives, so the window of word ``w`` is already under way when ``w`` arrives.

The Mueller-Muller error of a word is

.. code-block:: text

   e = (sum over k of  y[k-1] yhat[k] - y[k] yhat[k-1]) >> 6      quarter codes

over the eight samples of the word, the first one paired with the last sample
of the previous word, saturated to 10 bits. With a 2.5 PW50 channel equalized
to the target (16, 32, 0, -32, -16) its slope is about 1.3 codes per code of
error on random data. The unit (``kr_tr_mm``) forms the products of every
sample with every tap a cycle ahead, so each cross product is a signed sum of
five of them chosen by the decisions. A tree of carry-save adders takes the 80
signed products of a word to 16 words in the first stage and to two in the
second, and the third stage adds the two and saturates.

Decisions and errors leave on ``tr_adapt_*`` 15 cycles after their equalized
word, and ``tr_adapt_valid`` is high for them while a read or replay is active
and the word is not flagged. The error is ``y[k] - yhat[k]`` saturated to 8
bits. ``tr_adapt_decision`` changes with every word out of the Viterbi
detector, also while ``tr_adapt_valid`` is low, holds between words and is 0
after reset. For the port, the four bits before a word are the last four
decisions that ``tr_adapt_decision`` carried before it, not the bits of the
word's own window, so the adaptation unit forms exactly the same error from
the decisions it receives. The Mueller-Muller error keeps the bits of the
word's own window.

The Mueller-Muller taps, its ideal-sample table and the target of the first
four lanes' adaptation error switch to the new record when its first word
reaches them. Words of the last record that leave after ``seq_rx_start``
leave with ``tr_adapt_valid`` low, and the first word that can be valid after
a start is the one marked by ``fe_eq_first``, 15 cycles after it came in. No
``seq_rx_start`` may come in the 14 cycles after a first word, which a read
gate of a whole sector gives.

Lock
----

In the model, a read has lost lock when, from record bit 192 to the end of the
sector, the timing error against the bit grid that the loop held at the end
of the preamble either has an RMS above 10% T over any 1,024 consecutive
samples, or a mean above 0.5 T in magnitude over any 64 consecutive samples.
The second part is a cycle slip, which shifts every later bit and fails the
sector whatever the decoder does.

The unit cannot see the bit grid, so it judges lock by its own decisions. It
counts, in blocks of 64 used words from the first used error, the samples
whose ``|y - yhat|`` is 32 or more. In lock at the 30% point a block counts
about 17 (the noise alone passes 32 in 3.3% of the samples), and a slipping
loop counts 35 to 55.

The monitor's only output is the zone frequency write-back. A read takes its
integrator at the end of its record, in the cycle in which the record's last
word (word 4,723) is on ``adc_sample``, and writes it back with
``tr_seq_freq_valid`` a cycle later when all of these hold:

- it did not fall back,
- no block counted more than 32 large errors,
- the integrator is below ``FREQ_LIMIT`` in magnitude in that cycle.

Any other read writes nothing, and neither does a read whose gate falls
before its record ends, or a replay. The loop runs on while the gate stays
high past the record, and nothing it does there reaches the zone. The
integrator may sit at ``FREQ_LIMIT`` earlier in the read. A cold fit at
2,000 ppm often takes it there for a while before the loop pulls it back,
and such a read still ends with a good frequency for the zone (see Lock
monitor under Results). The guard is meant for the next read of the zone and does not say
that the read itself kept the lock rule.

Zone frequency
--------------

A read with KNOWN set starts its fit with ``f0`` from the zone word and the
known-frequency gains, so its frequency comes from the earlier reads of the
zone and its phase from the whole preamble. A read without KNOWN uses the cold
gains. A fallback read loads the integrator from the zone word when KNOWN is
set.

Cold reads must keep the lock rule at the use case 1 points like any other
read, and at present they do not. ``make tr-lock`` loses 66 to 93 of 200
cold reads at each point and offset, where at most 2, 0 and 0 are allowed
(see Cold reads). Every such loss is a block failure. Until acquisition is
fixed, software can avoid cold reads at the operating points by setting a
zone's frequency before the zone's first read, in one of two ways:

- It reads a sector of the zone where the SNR is 26 dB or more, for example on
  a track written for calibration. A read there stays in lock, and its
  write-back sets FREQ and KNOWN.
- It writes ZONE_FREQ itself, with KNOWN set and FREQ the integrator of the
  offset, ``round(-ppm * 1e-6 * 8 * 128 * 4096)``, which is -8,389 at
  +2,000 ppm. The spindle speed error is common to every zone of a track, so a
  value written back by another zone's read serves as well.


Asperities
----------

The front end's flag reaches the unit ``FE_LATENCY`` cycles after the raw
words it covers, so acquisition never waits for it. A word's phase is fitted
only once the next word is known not to be hot, which costs nothing because
the phase itself takes two cycles. An asperity that starts in the preamble
ends the fit at its first hot word and keeps the words already fitted. The
loop then coasts on that phase and frequency, and tracking resumes with the
first unflagged word past the preamble, with the pull-in gains because no
error has been used yet.

An asperity that covers the whole preamble and SM1 leaves no fit. The loop
coasts on the zone frequency and pulls in the phase on data. From a phase near
half a bit the Mueller-Muller error on Viterbi decisions has a false lock
point about 0.42 T from the bit centre, where the decisions fit the shifted
samples well enough to give no error, and the model stayed there for more than
300 words. During a fallback pull-in, the first lock-monitor block that counts
more than 24 large errors (``KICK_LIMIT``, below the monitor's limit because
a false lock at 1 dB above the 1% point counts only 24 to 46) while the mean
of its Mueller-Muller errors ``e`` is below 8 codes in magnitude
(``KICK_ERROR``) therefore moves the accumulator by 64 codes (half a bit).
This happens once per read. The mean tells a false lock, where the errors
average to zero, from a pull-in that is still under way, where they keep their
sign, and which can count as many large errors. Errors of words
sampled before the moved code takes effect (the word of the cycle after the
move plus ``PI_LATENCY + 1``) are not used, because the loop would take the
move itself for an error and undo it.

Replay and reset
----------------

A ``seq_rx_start`` with ``replay`` set holds the code and the loop until the
next start, and the Viterbi and adaptation outputs run on the replayed words.
When ``read_gate`` falls the loop stops and the code holds.

The reset value of the code is 0. The code returns to it in one step when the
channel enters reset, and the interpolator shortens one ``clk_ch`` cycle
about ``PI_LATENCY + 1`` cycles later. The channel logic is therefore held in
reset for at least ``PI_LATENCY + 2`` cycles after the raw reset is released,
so that the short cycle always falls inside the reset.

Assertions
----------

``kr_tr_checker`` asserts that ``pi_code`` never moves by more than 16 codes
in a cycle, counting the wrap, that it holds while the loop is idle or in a
replay, and that it is never unknown. It also asserts that the ideal-sample
table, the taps and the adaptation error target of every word out of the
Viterbi detector are those of its record, that no word of the last record
leaves with ``tr_adapt_valid`` high after ``seq_rx_start``, the timing of
``fe_eq_first`` against ``seq_rx_start``, and that a write-back comes only a
cycle after a read's record ends, counted from ``fe_eq_first``, with the
integrator of that cycle. ``kr_tr_viterbi_checker`` asserts
the other front-end rules of the section Decision device and that every
stage deciding a valid word holds the ideal samples of that word's record.
The adaptation unit's
checker asserts that its slicer error equals ``tr_adapt_error`` for every word
it uses while its error target is the sector's target.

Results
-------

Operating points
~~~~~~~~~~~~~~~~

The floating-point read model was run through its own timing loop, with the
zone frequency known, on sectors written by the codec model, with AWGN only
and the Wiener taps of the default plant. It runs the block's schedule of
three global iterations of four local ones with early stop, and scales the
check messages by 7/8 as the decoder does. The target
``operating-points`` of the Makefile finds the points with
``dv/model/operating_points.py``, or measures the SNRs given in ``OP_SNR``.
The testbench's plant takes the SNR in hundredths of a dB. No read lost lock
(``make operating-points OP_SNR="17.75 17.81 17.92" OP_SECTORS=100``, and
``OP_SECTORS=200`` for the 1% point):

==============  ======  =======  ========  =======
Target rate     SNR dB  Sectors  Failures  Rate
==============  ======  =======  ========  =======
30%             17.75   100      30        30%
10%             17.81   100      12        12%
1%              17.92   200      1         0.5%
==============  ======  =======  ========  =======

The waterfall is steep. The model's earlier check scale of 0.75 put the points
at 17.62, 17.67 and 17.76 dB (51, 23 and 3 of 200 sectors, every failure
DECODE_FAIL), and around those 17.60 dB failed 77 of 200, 17.63 dB 49,
17.70 dB 12, 17.74 dB 5 and 17.80 dB none. The lock and use case 3 figures
below are taken at the new points. The first lock window, the reads through
the loop and the pull-in on data were measured at the points of an earlier
code table and check scale (17.6, 17.7 and 18.7 dB) and have not been run
again.
``make operating-points-centres`` samples at the bit centres instead of
through the loop, for comparison.

Use case 3
~~~~~~~~~~

The target ``tr-uc3`` (``dv/model/timing_study.py uc3``) measures use case 3
on whole jittered reads. Each of 32 starting phases (24 across the bit from
-0.5 T, and 0.49, 0.495, 0.499 and 0.4999 T each way) is read 16 times at
+2,000 ppm and 16 times at -2,000 ppm, each read a sector with 2% RMS jitter,
white noise at 30 dB and a plant seed of its own. For every phase and offset
the timing error at each bit is taken as an RMS over its 16 reads, and the
figure is the RMS of that over the window: preamble bits 128 to 191 for
acquisition, against 3% T, and record bits 192 to 37,711 for tracking,
against 5% T. The target fails on any figure at or over its limit and on any
read that loses lock. It also runs the 64 pairs once without noise or jitter,
and it writes the worst phase at each offset into
``dv/tests/cases/tr_uc3_worst_phase.txt`` for the top-level tests.

==========  ====================  ===================  ===================  ====================  ====
Offset      Window, worst pair    Pairs at 3% or more  Reads at 3% or more  Sector, worst pair    Lost
==========  ====================  ===================  ===================  ====================  ====
+2,000 ppm  7.79% T at -0.4999 T  32 of 32             429 of 512           1.05% T at +0.125 T   0
-2,000 ppm  7.78% T at -0.25 T    32 of 32             411 of 512           1.03% T at -0.125 T   0
==========  ====================  ===================  ===================  ====================  ====

Over the 1,024 reads the per-read RMS over bits 128 to 191 has a median of
4.48% T, a 90th percentile of 8.30% T and a worst of 17.99% T, and 840 reads
reach 3% T or more. No read loses lock, and the worst single read through the
sector is 1.45% T. Without noise and jitter the worst of the 64 pairs is
2.86% T over bits 128 to 191 and the median 1.10% T. Use case 3 is therefore
met for tracking and missed for acquisition at every phase and offset. The
figure for each phase (window and sector as ensemble RMS, the count of its 16
reads at 3% T or more, and the worst of its reads over the window):

========  ========  =======  ======  ==========  ========  =======  ======  ==========
Start     +2,000 ppm                             -2,000 ppm
--------  -------------------------------------  -------------------------------------
phase     Window    At 3%    Sector  Read worst  Window    At 3%    Sector  Read worst
========  ========  =======  ======  ==========  ========  =======  ======  ==========
-0.5000   4.84% T   11       0.99%   9.97% T     6.43% T   13       1.00%   10.34% T
-0.4583   7.40% T   16       1.00%   17.25% T    5.73% T   13       0.98%   10.41% T
-0.4167   5.09% T   10       1.00%   8.99% T     5.45% T   14       1.00%   10.35% T
-0.3750   5.82% T   14       1.03%   10.06% T    5.23% T   14       1.00%   8.11% T
-0.3333   5.94% T   14       0.99%   9.66% T     6.91% T   15       1.00%   10.44% T
-0.2917   5.71% T   13       1.01%   9.66% T     5.83% T   14       0.98%   9.97% T
-0.2500   6.25% T   10       0.99%   14.47% T    7.78% T   14       0.98%   17.99% T
-0.2083   5.22% T   14       1.02%   9.45% T     5.18% T   13       0.98%   10.71% T
-0.1667   4.37% T   12       1.01%   7.85% T     5.62% T   14       1.01%   9.25% T
-0.1250   4.84% T   12       1.00%   9.50% T     5.25% T   15       1.03%   7.57% T
-0.0833   5.78% T   13       0.97%   10.77% T    4.01% T   9        0.96%   7.64% T
-0.0417   4.79% T   16       0.98%   7.30% T     4.84% T   13       0.97%   7.79% T
+0.0000   5.30% T   13       1.00%   9.48% T     5.32% T   13       1.00%   8.60% T
+0.0417   4.09% T   11       1.00%   6.97% T     5.31% T   12       1.00%   8.70% T
+0.0833   4.61% T   15       0.99%   7.84% T     5.43% T   13       0.98%   10.44% T
+0.1250   5.85% T   11       1.05%   10.47% T    6.40% T   14       0.99%   13.16% T
+0.1667   5.37% T   13       1.00%   11.25% T    4.56% T   12       1.00%   7.40% T
+0.2083   5.46% T   14       0.98%   11.28% T    5.55% T   12       0.99%   8.80% T
+0.2500   6.80% T   16       0.97%   15.48% T    5.11% T   12       0.98%   9.21% T
+0.2917   5.86% T   14       0.97%   12.22% T    4.19% T   12       0.96%   7.83% T
+0.3333   5.57% T   14       0.98%   8.55% T     4.91% T   11       0.98%   8.06% T
+0.3750   5.44% T   15       0.99%   9.17% T     4.61% T   13       0.98%   7.16% T
+0.4167   6.17% T   14       1.00%   9.80% T     5.50% T   13       0.98%   11.50% T
+0.4583   5.35% T   13       1.00%   10.62% T    4.54% T   11       1.00%   8.04% T
+0.4900   4.86% T   15       1.00%   9.95% T     5.66% T   13       1.00%   12.19% T
+0.4950   5.96% T   14       1.00%   12.97% T    5.20% T   14       1.02%   8.78% T
+0.4990   5.66% T   12       0.98%   10.29% T    5.15% T   11       0.96%   9.26% T
+0.4999   5.66% T   16       0.98%   10.28% T    4.46% T   15       0.97%   6.51% T
-0.4900   6.17% T   13       0.98%   13.67% T    4.82% T   13       1.00%   9.73% T
-0.4950   5.91% T   14       0.99%   10.88% T    5.79% T   9        0.98%   12.42% T
-0.4990   6.28% T   12       1.02%   12.84% T    4.65% T   12       0.97%   7.45% T
-0.4999   7.79% T   15       1.02%   14.03% T    6.77% T   15       0.97%   11.97% T
========  ========  =======  ======  ==========  ========  =======  ======  ==========

The miss comes from the noise of the phases that the code rests on. Each word
of the window is moved by a code that rests on 6 to 13 fitted words (see
Acquisition budget), and a least-squares line through ``n`` phases,
extrapolated 11 words on, is off by about 3.4 times the noise of one phase at
``n = 6`` and 1.3 times at ``n = 13``. The jitter alone gives a word about 1.3
codes of noise, and the white noise at 30 dB about 2.4 codes more (scaled
from about 10 codes at 17.75 dB), so the window's RMS is mostly noise. The
figures of the 64 pairs lie between 4.0% and 7.8% T with no clear trend with
the phase. An earlier run of this study on four jittered reads per pair
without white noise had a median of 2.43% T per read and 90 of 256 reads at
3% T or more. Meeting the target needs a shorter path from the word to the
code or more preamble before bit 128.

These runs use the plant's 16-bit gate lead, where the preamble starts at a
word boundary. Without noise, from five phases at each offset limit
(``test_acquisition_at_other_gate_leads``), leads of 0, 8, 24 and 64 bits give
at most 2.00%, 2.22%, 2.55% and 2.11% T. Other leads were not run with this
acquisition.

The unit testbench repeats the sweep on the block with 32 phases from -0.5 T
at each offset limit. Without jitter the worst RMS over bits 128 to 191 is
2.86% T (``unit/tr``), and each of the 64 figures equals the model's for the
same phase and offset, because the acquisition of the block and of the model
are the same integer arithmetic and the two plants give the same words.

The use case 3 figure itself is measured on whole cold reads with 2% jitter
and white noise at 30 dB, 16 reads for each of the 32 phases (those of
``tr-uc3``) at each offset limit (``unit/tr_uc3_0`` to ``unit/tr_uc3_7``, one
table by ``make tr-uc3-unit``). Over each phase's 16 reads the RMS over bits
128 to 191 is 3.93% to 6.84% T, so every phase and offset misses 3% T, and
823 of the 1,024 reads reach 3% T on their own. Through the
sector the same reads give at most 1.20% T over a phase's reads and 1.70% T
on one read, and none breaks the lock rule, so tracking meets use case 3.

The white noise weighs more than the jitter in this figure. In a scratch run
of the model's sweep functions (not a make target), 64 cold reads a phase
and offset gave 2.47% to 3.49% T with 2% jitter alone (18 of the 64 phases
and offsets at 3% T or more), 3.89% to 5.63% T with white noise at 30 dB
alone, 4.58% to 6.35% T with both, and 3.24% to 4.47% T with 2% jitter and
white noise at 36 dB. Every phase and offset missed in the last three.

Synthesis
~~~~~~~~~

``kr_tr`` was synthesized on its own at the slow corner with ``make synth
TOP=kr_tr RTL_LIST=syn/kr_tr.f SYN_SDC=syn/kr_tr.sdc``: the channel clock of
2,046 ps on ``clk``, 40% of the cycle taken before the unit by the ADC word
and the read gate and 20% by the other inputs, and no timing exception. The
report, which times ideal clocks with wires by fan-out and no buffering, gives
a worst setup slack of -121.7 ps at 43 of 33,669 endpoints with the default
balanced goal: the fit's phase (-121.7 ps), the octant table path of the
phase module (-119.1 ps) and the loop's error sum (-93.5 ps), with 389,142
cells. The balanced goal stops working on a path once synthesis's own estimate
of the layout meets the clock (here with 22 ps to spare). With
``SYN_GOAL=speed`` the same RTL meets the clock at every endpoint with
353.8 ps to spare, with 463,597 cells and 61,024 um². In the whole design
(``make synth``, balanced goal) the same three paths miss by up to 243.7 ps
at 39 endpoints. The acquisition that
this unit had before, with its CORDIC, missed by 666.3 ps in the same report
of the whole design.

Restructurings of these three paths that keep the arithmetic of the unit were
synthesized the same way, with the balanced goal, and did not close them. Handing the table phase to
the fit as octant angle and whole codes, keeping ``p + f`` in a register of
its own, looking the gains up a cycle ahead, multiplying at the operands' own
widths and slewing the code with and without a kick gave worst slacks of
-187.9 to -267.0 ps over four versions, and each of the three paths moved
between -87 and -267 ps from one version to the next. Two causes stay in
every version: the index of the 8,192-angle octant table fans out through a
tree of up to six inverters after the shift (up to 0.9 ns), and the fit's
gain products and sums take one cycle between the phase and the fit state.
Closing them with the balanced goal would need a pipeline stage in one of the
two, and so a fifth cycle from the ADC word to the PI code, which the speed
goal makes unnecessary. In a scratch run of the model with every
step of the acquisition one word later (not a make target, and with the start
word's own reference not reworked for it), the use case 3 sweep missed the
target in 17 of 64 runs without jitter (worst 5.92% T) and in 160 of 256 with
2% jitter (median 3.55% T), against 0 and 90 with four cycles, so with a
fifth cycle use case 3 would be missed even without jitter.

First lock window
~~~~~~~~~~~~~~~~~

The lock rule's first 1,024-sample window after the preamble (record bits 192
to 1,023) holds the end of the acquisition. The target ``tr-window``
(``dv/model/timing_study.py window``) runs 64 reads at each offset limit with
2% jitter, half of them from the worst starting phase (-0.495 T at +2,000 ppm,
0.495 T at -2,000 ppm) and half from random phases:

=======  ==========  ==============  ==========  ===========  ======  ======
SNR dB   Offset      Zone frequency  Over 10% T  Worst phase  Median  Worst
=======  ==========  ==============  ==========  ===========  ======  ======
17.6     +2,000 ppm  cold            25          12           9.1% T  31.5% T
17.6     -2,000 ppm  cold            23          10           8.5% T  33.4% T
18.5     +2,000 ppm  cold            20          10           8.3% T  31.4% T
18.5     -2,000 ppm  cold            20          9            7.6% T  33.7% T
18.7     +2,000 ppm  cold            20          9            8.0% T  32.4% T
18.7     -2,000 ppm  cold            22          9            7.2% T  34.2% T
17.6     both        known           0           0            1.7% T  5.1% T
18.5     both        known           0           0            1.6% T  5.0% T
18.7     both        known           0           0            1.6% T  5.0% T
=======  ==========  ==============  ==========  ===========  ======  ======

The cold reads miss the window because of the drift that the preamble
leaves, about 0.3 codes a word RMS after the fit at these SNRs, which is what
a least-squares line through 22 angles with 9 to 10 codes of noise each gives.
The loop coasts on that drift until the first Mueller-Muller errors act, 36
words after their word was sampled (``D``), and by then it has moved the phase
by about 10 codes. Those errors are noisy and lose their slope past 0.25 T,
so the pull-in gains that correct the drift quickly also add noise. With the
zone frequency known the window stays below 5.5% T, so the miss is confined
to the first read of a zone.

Other pull-in gains did not help. With the fit ending at word ``s + 21`` and
``D`` of 34, Kp and Ki shifts of 6 and 10 over 256 bits, 6 and 11 over 384, 7
and 12 over 512 and 7 and 13 over 768 gave 31, 36, 40 and 48 reads of 128
over the limit at 18.5 dB (``--acq``), against 39 with the defaults. The 22nd
fitted word lowers the drift error by about 7%. At ``D`` of 34, over 128
reads at each offset limit (``--sectors 128``), it brought the reads over the
limit from 114, 88 and 71 of 256 to 91, 63 and 62 at 17.6, 18.5 and 18.7 dB.
The two cycles that the Mueller-Muller stage has since gained (``D`` of 36)
raised the counts of the table above from 103 to 130 of 384.

In scratch runs of the same model at ``D`` of 34 (not a make target), setting
the integrator to the true drift at the end of the fit and tracking with the
tracking shifts gave 2 of 256 reads over the limit at 18.5 dB, and a front end
10 cycles shorter (``D`` of 24) lowered the count from 68 to 36 of 256. The
Mueller-Muller error there has a noise of about 14 codes RMS a word at the
bit centre and 22 codes at 0.2 T. The first window of a cold read therefore
needs a shorter path from the equalized word to the loop or a better drift
estimate than 192 preamble bits give, and neither is in this design.

Decision device
~~~~~~~~~~~~~~~

At 17.7 dB the memoryless slicer chooses the wrong ideal sample for 28% of
the samples, because the noise on the equalized samples (15 LSB RMS) is close
to the slicer's margin of 16. The windowed Viterbi makes 2.5% bit errors with
8 samples on each side of the word and 2.3% with 16, so the shorter window is
kept.

The lock figures below come from ``make tr-lock``
(``dv/model/timing_study.py lock``), which runs 200 reads at each offset limit
at each point of ``TR_LOCK_SNR`` (17.75, 17.81 and 17.92 dB by default), from
random starting phases, with 2% RMS jitter and random data in place of a
sector. The cold reads start with the zone register at its reset value. The
warm reads start with the zone frequency known to 0.02 codes a word RMS, the
accuracy of a zone word written back by an earlier read in lock (0.023 to
0.025 codes a word in these runs). The target fails when a point loses more
reads at an offset than ``TR_LOCK_ALLOWED`` (2, 0 and 0), the rule for the
choice below.

Lost reads by the rule of the Lock section, and cycle slips among them:

==============  =====  ========  ==========  =====  ====  =====  ==========  =======
Zone frequency  Point  SNR dB    Offset      Reads  Lost  Slips  Median RMS  Verdict
==============  =====  ========  ==========  =====  ====  =====  ==========  =======
known           30%    17.75     -2,000 ppm  200    0     0      2.35% T     met
known           30%    17.75     +2,000 ppm  200    0     0      2.41% T     met
known           10%    17.81     -2,000 ppm  200    0     0      2.32% T     met
known           10%    17.81     +2,000 ppm  200    0     0      2.36% T     met
known           1%     17.92     -2,000 ppm  200    0     0      2.27% T     met
known           1%     17.92     +2,000 ppm  200    0     0      2.34% T     met
cold            30%    17.75     -2,000 ppm  200    93    21     2.89% T     missed
cold            30%    17.75     +2,000 ppm  200    76    20     2.90% T     missed
cold            10%    17.81     -2,000 ppm  200    93    19     2.89% T     missed
cold            10%    17.81     +2,000 ppm  200    74    19     2.88% T     missed
cold            1%     17.92     -2,000 ppm  200    84    17     2.75% T     missed
cold            1%     17.92     +2,000 ppm  200    66    18     2.82% T     missed
==============  =====  ========  ==========  =====  ====  =====  ==========  =======

The median RMS is taken over record bits 192 to 37,711 of every read. With
the zone frequency known the worst 1,024-sample window of any read is 7.2% to
8.2% T at each point and offset. The slicer was run at the points of an
earlier code table (17.6, 17.7 and 18.7 dB) on 50 reads a case with the zone
frequency known, and lost 46 to 50 of 50 at every point and offset, with a
median RMS over the sector of 10% to 20% T, so it was not run again.

The costs are estimates from the structure, not from synthesis. The slicer
needs six comparators per lane and the Mueller-Muller sum, about 2,000 cells,
with a 3-cycle latency from the equalized word. The windowed Viterbi needs 24
add-compare-select steps of 16 states in flight (384 ACS units), branch
metrics for 32 ideal samples on 8 samples a cycle, and about 7,000 flops of
metrics and survivors in its 12-cycle pipeline, in the order of 150,000 cells,
with a 15-cycle latency (27 cycles from the raw word, within the 40 allowed).

The rule for the choice is no lock loss at the 10% and 1% points and at most
2 at the 30% point. The slicer fails it everywhere. The windowed Viterbi
meets it on every read whose zone frequency is known, which is every read of
a zone after its first one that wrote its frequency back, so the Viterbi is
the decision device. On cold reads it misses the rule by far, with 33% to 47%
of the reads lost at every point and offset and a fifth to a quarter of the
losses by a cycle slip (see Cold reads).

Cold reads
~~~~~~~~~~

A cold read starts with the zone frequency register at its reset value, so
its drift comes from the preamble fit alone. The requirement holds cold reads
to the lock rule at the use case 1 points, and the present acquisition misses
it by far: 66 to 93 of 200 reads at each point and offset lose lock (see the
table under Decision device). With the zone frequency known none of the same
reads does.

The loss comes from the drift that the fit leaves. One preamble word's angle
carries about 10 codes RMS of noise at 17.75 dB, so a line through 23 angles
leaves about 0.3 codes a word of drift error, and the first Mueller-Muller
error reaches the code 36 words after its word was sampled. Until then the
code follows the fit, and the 11-word latency of acquisition already leaves
about 12 codes RMS of phase error at record bit 192. ``make tr-bound``
(``timing_study.py bound``) takes an ideal linear estimator with the same
information: the fit with its latency, then a Kalman filter of phase and
frequency on the data errors with a given delay and noise, and 3 codes RMS of
tracking noise. It counts the reads whose error alone breaks the 10% T rule
over bits 192 to 1,215, on 40,000 draws:

==========================================  =====  ===========  ==========  ==========
Error source                                Delay  Error noise  Window RMS  Over 10% T
==========================================  =====  ===========  ==========  ==========
Windowed Viterbi, 8 samples each side       36     120          8.5 codes   7.0%
Windowed Viterbi, nothing after the word    31     120          7.7 codes   3.3%
Delay of the slicer, noise of the Viterbi   22     120          6.4 codes   0.36%
Delay of the slicer, 2.5 times the noise    22     300          7.5 codes   1.9%
Delay of the slicer, 5 times the noise      22     600          8.7 codes   6.3%
Short delay                                 10     120          5.2 codes   0.0%
==========================================  =====  ===========  ==========  ==========

The delay is in words from a data word to the first code that its error
moves, and the error noise in codes squared of phase a word. The noise of 120
is the Viterbi's error of about 14 codes RMS a word at the bit centre (see
First lock window) over its slope of 1.3. So even a perfect loop on the
windowed Viterbi loses about 7% of cold reads at this SNR, more than the rule
allows, and only a delay near the slicer's with an error nearly as clean as
the Viterbi's would get under 1%.

The model's loop loses about 40%, six times the bound. In a scratch run of 50
cold reads at each offset limit at 17.75 dB over the first 4,096 bits (not a
make target), the reads that lost lock left the fit with a drift error of
0.48 and 0.35 codes a word RMS at +2,000 and -2,000 ppm, against 0.20 and
0.17 for the reads that kept it. At +2,000 ppm 8 of the 50 fits went past
``FREQ_LIMIT``, and 7 of those reads lost lock. The reads with the larger
drift errors were 20 to 50 codes off at bit 480, where their first errors
act, and there the Mueller-Muller error on the windowed decisions loses
slope, so the loop pulls in slowly, overshoots or slips.

Three kinds of change were tried on the model, each behind a ``run_loop``
option whose default is the present loop:

- a short-delay detector for the first ``fast_span`` bits of tracking, with
  its own shifts, after which the windowed Viterbi and the gain schedule take
  over. The detector is the slicer (3 cycles from the equalized word, a path
  of 22 words) or a Viterbi window with 4 or 8 samples before the word and
  none after it (10 or 12 cycles, against 17 for the present window);
- the pull-in shifts held for ``acq_span`` more bits before the schedule
  steps, which the unit would take from a new zone-profile field
  ``ACQ_SPAN``, alone and with other pull-in shifts;
- a better drift estimate. A table of loop gains per used error that
  continues the preamble's least-squares line through the data errors
  (``continuation_gains``, the gains of a Kalman filter started from the
  fit's covariance) replaces the schedule. As an upper bound on what SM1 can
  add, SM1 was also replaced by three more preamble words, fitted as such.

Each was screened on 50 cold reads at each offset limit at 17.75 dB over the
first 8,192 bits (``timing_study.py lock --snr 17.75 --sectors 50 --loop
bits=8192 ...``), against 23 and 22 lost with the present loop:

=====================================  ====================================  ==========  ==========
Scheme                                 Setting                               +2,000 ppm  -2,000 ppm
=====================================  ====================================  ==========  ==========
Present loop                           pull-in shifts 5 and 9, 128 bits      23          22
(a) slicer                             256 bits, shifts 5 and 9              27          35
(a) slicer                             512 bits, shifts 4 and 8              48          48
(a) Viterbi window 4, 0                256 bits, shifts 5 and 9              20          23
(a) Viterbi window 8, 0                512 bits, shifts 5 and 9              35          34
(b) ``ACQ_SPAN``                       512 bits, shifts 5 and 9              42          42
(b) ``ACQ_SPAN``                       256 bits, shifts 6 and 10             21          17
(b) pull-in shifts only                6 and 11                              26          26
(a) slicer and (b) ``ACQ_SPAN``        256 bits each, shifts 6 and 10        29          32
(a) window 4, 0 and (b) ``ACQ_SPAN``   256 bits each, shifts 6 and 10        21          15
(b) pull-in step only                  64 bits                               24          20
(c) continued fit                      200 errors, error noise 120           18          15
(c) continued fit                      300 errors, error noise 250           20          15
(c) continued fit                      400 errors, error noise 500           25          20
(c) continued fit, angle noise 150     300 errors, error noise 250           17          15
(c) SM1 fitted as preamble (bound)     fit of 25 words                       21          14
Integrator limit raised                ``FREQ_LIMIT`` 16,384                 23          21
=====================================  ====================================  ==========  ==========

The slicer's errors are too noisy at this SNR, and holding the pull-in gains
longer adds noise faster than it removes drift. The continued fit gains and
the SM1 bound help a little, and a shorter Viterbi window or other pull-in
shifts do not help beyond the spread of 50 reads. With the span, the short
Viterbi window does no better than the span alone. The best of each kind was
then run on 200 cold reads at each offset limit at the three points, over the
first 8,192 bits (``timing_study.py lock --snr 17.75 17.81 17.92 --sectors
200 --chunk 200 --loop bits=8192 ...``). These are the reads of ``make
tr-lock``, and the present loop loses exactly the same reads over their first
8,192 bits as over the whole sector. Lost reads at +2,000 and -2,000 ppm:

================================  ==========================  ===========  ===========  ===========
Scheme                            Setting                     17.75 dB     17.81 dB     17.92 dB
================================  ==========================  ===========  ===========  ===========
Present loop, whole sector        pull-in 5 and 9, 128 bits   76 / 93      74 / 93      66 / 84
Present loop                      pull-in 5 and 9, 128 bits   76 / 93      74 / 93      66 / 84
(a) Viterbi window 4, 0           256 bits, shifts 5 and 9    99 / 99      103 / 95     96 / 88
(b) ``ACQ_SPAN``                  256 bits, shifts 6 and 10   76 / 80      79 / 79      67 / 74
(c) continued fit                 200 errors, noise 120       64 / 81      66 / 77      60 / 72
Allowed by the rule                                           2 / 2        0 / 0        0 / 0
================================  ==========================  ===========  ===========  ===========

The continued fit gains lose 9% to 17% fewer reads than the present
schedule, the span with gentler shifts about as many, and the short Viterbi
window more, although it had lost about as many as the present loop on the 50
screening reads.

No scheme meets the rule, and none comes near it, so no change is proposed to
the unit and the options stay off. The bound above says that a cold read at
these SNRs cannot meet the rule with a 36-word path from the equalized word
to the code, whatever the gains, and that a path of about 22 words would need
errors nearly as clean as the Viterbi's. The requirement on cold reads is
therefore missed, and every cold read that loses lock is a block failure.
Until the path is shortened, a zone keeps lock at the operating points only
once its frequency is known, from an earlier read that wrote it back or from
software (see Zone frequency).

Cold reads keep lock at higher SNRs. With an earlier version of this model
(``timing_study.py lock --sectors 200``), 24 dB lost 2 and 3 of 200 reads at
-2,000 and +2,000 ppm, 25 dB none and 1, and 26 dB none at either offset.

Lock monitor
~~~~~~~~~~~~

The unit's lock monitor (see Lock) decides whether a read writes its
integrator back to the zone. ``make tr-lock`` saves every read's block counts,
and ``make tr-monitor`` (``timing_study.py monitor``) judges them by the
present rule and by other rules, against the lock rule. The reads and their
block counts do not depend on the monitor's rule, so one run serves for every
rule. On the 400 reads at each point of the table under Decision device, cold
and warm:

=====  ======  ====  ====================================================  ======  =====  =======  ==========
Reads  SNR dB  Lost  Monitor rule                                          Missed  False  Written  Worst freq
=====  ======  ====  ====================================================  ======  =====  =======  ==========
cold   17.75   169   present: every block 32 or fewer, limit at the end    118     1      348      0.080
cold   17.75   169   every block 32 or fewer, limit any time               61      57     235      0.058
cold   17.75   169   every block 28 or fewer, limit any time               56      66     221      0.058
cold   17.75   169   every block 40 or fewer, limit any time               66      56     241      0.058
cold   17.75   169   no two blocks in a row over 32, limit any time        65      56     240      0.058
cold   17.75   169   last 16 blocks 32 or fewer, limit at the end          151     1      381      0.080
cold   17.81   167   present: every block 32 or fewer, limit at the end    115     1      347      0.079
cold   17.81   167   every block 32 or fewer, limit any time               59      53     239      0.058
cold   17.81   167   every block 28 or fewer, limit any time               52      57     228      0.058
cold   17.81   167   every block 40 or fewer, limit any time               64      52     245      0.058
cold   17.81   167   no two blocks in a row over 32, limit any time        64      52     245      0.058
cold   17.81   167   last 16 blocks 32 or fewer, limit at the end          153     1      385      0.079
cold   17.92   150   present: every block 32 or fewer, limit at the end    105     0      355      0.067
cold   17.92   150   every block 32 or fewer, limit any time               57      62     245      0.059
cold   17.92   150   every block 28 or fewer, limit any time               52      64     238      0.059
cold   17.92   150   every block 40 or fewer, limit any time               64      62     252      0.059
cold   17.92   150   no two blocks in a row over 32, limit any time        63      62     251      0.059
cold   17.92   150   last 16 blocks 32 or fewer, limit at the end          136     0      386      0.067
warm   17.75   0     present: every block 32 or fewer, limit at the end    0       0      400      0.073
warm   17.81   0     present: every block 32 or fewer, limit at the end    0       0      400      0.071
warm   17.92   0     present: every block 32 or fewer, limit at the end    0       0      400      0.071
=====  ======  ====  ====================================================  ======  =====  =======  ==========

Missed counts reads that lost lock by the rule and that the monitor kept,
false the reads in lock that it judged lost, and written the reads whose
integrator is written back. Worst freq is the largest error of a written
integrator at the end of its read, in codes a word (the RMS is 0.022 to 0.025
for every rule).

No warm read reached the limit, so the monitor keeps every warm read under
either rule. On cold reads the earlier rule, which also refused a read whose
integrator reached ``FREQ_LIMIT`` at any time while it tracked, missed about
a third of the losses and tripped on about a quarter of the reads in lock.
All but one or two of those trips came from the integrator limit. The fit's
drift on a cold read at 2,000 ppm goes past ``FREQ_LIMIT`` (2.5 codes a
cycle, 22% above the drift) for a while, and the loop pulls it back. A
different block limit or a rule of two blocks in a row changes little.

The present rule looks at the integrator only at the end of the record. It
trips on at most one in-lock read of 400, so 347 to 355 of 400 cold reads
write their zone back instead of 235 to 245. It keeps more of the reads that
broke the lock rule (105 to 118 against 57 to 61), but those had pulled in by
the end, and their integrators are nearly as good as those of the reads in
lock: within 0.08 codes a word of the drift, against 0.06 with the earlier
rule on cold reads and 0.07 on warm ones. A warm read that starts from a zone
word 0.08 codes a word off the drift keeps lock. With ``timing_study.py lock
--warm --zone-error 0.08`` and ``--zone-error -0.08`` at the three points,
100 reads at each offset and sign of the error, no read of 1,200 lost lock.
Their worst 1,024-sample windows were 7.5% to 9.6% T, against 7.2% to 8.2% T
from a zone word 0.02 codes a word RMS off, so the margin to the 10% T of the
lock rule is small at +0.08.
The rule does not help the cold read itself, which has already lost lock by
the time it writes back.

A read at an offset beyond the limit (about 2,440 ppm) holds its integrator
at ``FREQ_LIMIT``, but the data pattern moves it a few 1/4096 codes below
the limit in about a fifth of the cycles (on the model at 2,500 ppm without
noise). Such a read can therefore write back a value next to the limit.

Reads through the loop
~~~~~~~~~~~~~~~~~~~~~~

``make tr-decode`` (``dv/model/timing_study.py decode``) reads sectors written
by the codec model through the closed loop and, with the same noise and
jitter, at the bit centres with a code schedule that follows the offset
exactly. At the 10% point (17.7 dB, run with ``--snr 17.7``), 2% jitter and the
zone frequency known, 50 sectors at each offset gave:

==========  =======  ==========  ============  ==============  ==========================
Offset      Sectors  Loop fails  Centre fails  Fail only with  Of these, lost lock
                                               the loop        by the rule
==========  =======  ==========  ============  ==============  ==========================
-2,000 ppm  50       15          8             9               0
+2,000 ppm  50       13          10            6               0
==========  =======  ==========  ============  ==============  ==========================

So at the 10% point the loop costs about 15% of the sectors without losing
lock. With tracking shifts of 9 and 16 instead of 8 and 14, the same 100
sectors gave 25 failures through the loop (12 only with the loop) against 28
(15). That difference is within the spread of 100 sectors, and the lower gains
were not run through the lock study, so the defaults stay. The cost is the loop's residual timing error (2.4% T RMS over the
sector), which the decoder feels at this steep waterfall. The jitter alone
raises the failures at the bit centres from 7.5% (the operating point, no
jitter) to about 18%.

Pull-in on data
~~~~~~~~~~~~~~~

``make tr-pullin`` (``dv/model/timing_study.py pullin``) covers the preamble
and SM1 with an asperity from record bit -32 that ends a given number of bits
before SM2, at 1 dB above the 1% point (19.7 dB), 2% jitter, the zone frequency
known and random starting phases. The loop must be in lock over the 2,048 bits
from SM2.

=================  ====================  ====================
Clean bits before  Not in lock at SM2,   Not in lock at SM2,
SM2                +2,000 ppm (of 20)    -2,000 ppm (of 20)
=================  ====================  ====================
512                10                    15
768                10                    9
1,152              1                     1
=================  ====================  ====================

Even a clean data block 0 (1,152 bits, the longest stretch that an asperity
over SM1 leaves) does not bring every read into lock by SM2, so the
specification cannot state a stretch that the data pull-in always needs. In
the missed runs that were traced, the loop left the false lock point only at
the second monitor block (about 128 used words after the asperity), too late
for SM2. Without the half-bit move, 6 and 9 of 20 reads missed with 1,152
clean bits (at 19.6 dB), and with the move but without the condition on the
mean error, 4 and 1.
