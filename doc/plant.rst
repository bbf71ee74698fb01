Head, media and ADC plant
=========================

The plant ``kr_plant`` stands in for the head, the preamp, the ADC and the
phase interpolator in the testbench. It holds one recorded write, the NRZ bits
and precompensation codes of a sector, and plays it back after each rising
edge of ``read_gate`` as eight 7-bit ADC samples per ``clk_ch`` cycle. The
read-back signal is a sum of Lorentzian transition responses, sampled at
instants that follow ``pi_code``, with jitter, transition noise, white noise,
baseline wander, a thermal asperity and a frequency offset added on request.
It is behavioural SystemVerilog with ``real`` arithmetic and builds in the
simulator and in Verilator.

``dv/model/kr_plant_model.py`` is the same plant in NumPy, for model studies
and for the plant's own tests. The two use the same formulas in the same
order and the same random numbers, so for the same record, knobs, seed and PI
codes they give the same samples. Captures for the reference model come from
the SystemVerilog plant, so that the RTL and the model decode the same
samples.

Ports
-----

==============  ===  ======  ================================================
Port            Dir  Width   Description
==============  ===  ======  ================================================
``clk_ch``      in   1       Channel clock, one ADC word per rising edge
``read_gate``   in   1       Servo read gate, a rising edge starts playback
``pi_code``     in   7       Phase interpolator code from the block
``adc_sample``  out  8 x 7   ADC samples, two's complement, lane 0 earliest
==============  ===  ======  ================================================

====================  =======  ================================================
Parameter             Default  Meaning
====================  =======  ================================================
``GATE_OFFSET_BITS``  16       Default of ``gate_offset``
``WINDOW_BITS``       16       Transitions summed on each side of a sample
``MAX_BITS``          65536    Longest record
``RECORD_SAMPLES``    131072   Samples kept in the record after a gate
``PI_LATENCY``        6        Cycles from a sampled code to the word it moves
``PI_STEP_LIMIT``     16       Largest code change per cycle, 0 for no check
====================  =======  ================================================

Read-back signal
----------------

Positions on the media are measured in bit periods T. Bit ``k`` of the record
occupies ``[k, k+1)``, so its centre is ``k + 0.5``. NRZ 1 is positive
magnetization, and the record is framed by zeros. Bit ``k`` is a transition
when it differs from bit ``k-1``, and its transition sits at the start of its
cell, moved earlier by precompensation:

.. code-block:: text

   t[k] = k - precomp_step * code[k] + jitter[k]
   y(x) = sum over transitions of  s[k] * A[k] / (1 + (2 (x - t[k]) / W[k])^2)

Here ``s[k]`` is +1 for a rise and -1 for a fall, so an isolated transition
peaks at ``amplitude``, and ``W[k]`` is its PW50. Precompensation code ``n``
therefore moves a transition by ``n * precomp_step`` T toward earlier time.
A record that ends on a 1 gets one more transition, back to zero, just after
its last bit.

The sum for a sample takes only the bits within ``WINDOW_BITS`` of the
sample's own bit. Transitions alternate in sign, so each tail left out is
smaller than its first term, and the error is below twice the response at
16 T, 0.0121 of ``amplitude`` (0.62 LSB at the default full scale). The
window keeps a whole sector to about 33 responses per sample.

Sampling and the phase interpolator
-----------------------------------

Sample ``i`` of the ``n``-th word after the gate has index ``j = 8n + i`` and
is taken at media position

.. code-block:: text

   x[j] = 0.5 + start_phase - gate_offset + (1 + freq_ppm * 1e-6) * (j + steps[n] / 128)

The word driven on the edge that first samples the gate high is word 0, so
with ``start_phase`` 0 and no frequency offset sample ``gate_offset`` lands on
the centre of record bit 0. ``steps[n]`` is the PI code in force for word
``n``, unwrapped and counted from word 0.

The code that the plant samples at edge ``e`` moves the word driven at edge
``e + 6``, which the block takes at edge ``e + 7``. One code step is T/128,
and a larger code samples later. The interpolator turns continuously, so a
step from 127 to 0 moves the sampling instant one step later and a step from
0 to 127 one step earlier. The block never changes the code by more than 16
in one cycle (block design document, section Read path), so a larger change
raises an ``$error``. An unknown code holds the last known one.

``freq_ppm`` is the media bit rate over the sampling rate, minus one, in
parts per million. At +2,000 ppm the media runs 0.2% fast, and the sampling
instant falls 0.002 T later in its bit on every sample, which the timing loop
must take out by lowering the code.

The plant records the position of every sample since the last gate. The
phase error of a sample is its sampling instant minus the nearest bit
centre, ``x - floor(x) - 0.5``, from -0.5 to 0.5 T. Jitter moves the
transitions, not the sampling instants, so it is not part of this error.

Noise and disturbances
----------------------

================  ==========================================================
Disturbance       Model
================  ==========================================================
Jitter            ``jitter[k]`` Gaussian with an RMS of ``jitter_pct`` % of T
Transition noise  ``A[k] = amplitude * (1 + amp_noise_pct/100 * g)`` and
                  ``W[k] = pw50 * (1 + width_noise_pct/100 * g)``, each with
                  its own Gaussian ``g`` per transition
White noise       Gaussian per sample, variance set by ``snr_db``
Baseline wander   A sine of ``baseline_amp`` over ``baseline_period`` samples,
                  or a first-order low-pass random walk with an RMS of
                  ``baseline_amp`` and a time constant of
                  ``baseline_period`` samples
Thermal asperity  ``asperity_amp * exp(-(x - asperity_start) / asperity_decay)``
                  added on ``asperity_start <= x < asperity_start +
                  asperity_length``, flat when the decay is 0
================  ==========================================================

The SNR is the squared peak of an isolated transition over the variance of
the white noise per sample:

.. code-block:: text

   SNR = 10 log10(amplitude^2 / sigma^2) dB

For example, at 20 dB with ``amplitude`` 1.0 the noise has an RMS of 0.1,
which is 5.1 LSB at the default full scale. Jitter, transition noise and
baseline wander are not counted in it.

ADC
---

A sample is ``floor(y * 64 / full_scale + 0.5)``, saturated to -64 and 63, so
``full_scale`` is the signal that would read 64. At the defaults an isolated
transition reads 51 and the ``1100`` preamble about plus and minus 20.

Knobs
-----

Each knob is a variable of the plant that a test can set by hierarchical
reference, or with the plusarg ``+plant_<knob>=value``, which is taken at the
first clock edge and so overrides what a test set at time 0. Every knob is
taken at the rising edge of the gate, so a change during playback waits for
the next gate.

====================  ========  ===========================================
Knob                  Default   Meaning
====================  ========  ===========================================
``amplitude``         1.0       Peak of an isolated transition
``pw50``              2.5       PW50 in T
``full_scale``        1.25      Signal that reads 64
``precomp_step``      0.02      Shift per precompensation code, in T
``jitter_pct``        0         Transition jitter RMS, % of T
``amp_noise_pct``     0         Transition amplitude noise RMS, %
``width_noise_pct``   0         Transition width noise RMS, %
``awgn_on``           0         White noise on (set by ``+plant_snr_db``)
``snr_db``            30        SNR as defined above
``baseline_mode``     0         0 off, 1 sine, 2 random walk
``baseline_amp``      0         Sine amplitude or walk RMS
``baseline_period``   2000      Sine period or walk time constant, samples
``asperity_on``       0         Asperity on (set by ``+plant_asperity_start``)
``asperity_start``    0         First record bit of the asperity
``asperity_length``   0         Length in bits
``asperity_amp``      0         Amplitude at its start
``asperity_decay``    0         Decay constant in T, 0 for none
``freq_ppm``          0         Media bit rate offset, ppm
``start_phase``       0         Phase error of the first sample, in T
``gate_offset``       16        Bits from the gate to record bit 0
``seed``              1         Random seed
====================  ========  ===========================================

``+plant_capture=PATH`` loads a record at the first edge and
``+plant_capture_skip=N`` drops its first ``N`` lines.

Records and results
-------------------

A record is loaded from a file in the format of the testbench's write
capture, one cycle per line as two hex words (``write_nrz``, then
``write_precomp`` packed as on the port), with lines that start with ``#``
skipped. The write capture starts at the gate, so a sector written by the
block is loaded with ``load_capture(path, 6)`` to drop the write latency. A
record can also be built with ``push_cycle`` or ``push_bit``.

==========================================  ====================================================
Task or function                            Result
==========================================  ====================================================
``load_capture(path, skip_cycles)``         Replaces the record with a capture file
``clear_write()``, ``push_bit(bit, code)``  Builds a record bit by bit
``push_cycle(nrz, precomp)``                Appends one cycle of the write port
``written_bits()``                          Bits in the record
``playbacks()``                             Gates seen
``recorded_samples()``                      Samples recorded since the last gate
``sample_position(j)``                      ``x[j]`` in T
``sample_value(j)``                         ADC value of sample ``j``
``phase_error(j)``                          Phase error of sample ``j`` in T
``rms_phase_error(first_bit, last_bit)``    RMS phase error over the samples in record bits
                                            ``first_bit`` to ``last_bit``, -1 if none
``rms_phase_error_samples(first, last)``    The same over sample indices
``write_samples(path)``                     The recorded words, one cycle a line, packed as
                                            ``adc_sample``
==========================================  ====================================================

For use case 3 a test reads ``rms_phase_error(128, 191)`` for the end of the
preamble and ``rms_phase_error(192, 37711)`` for the rest of the sector. The Python plant reads and writes the same capture and sample files
(``read_capture``, ``read_samples``).

Random numbers
--------------

Each Gaussian comes from a counter-based generator (the SplitMix64 mixer and
Box-Muller) keyed by the seed, the number of earlier gates and the source, and
indexed by the transition or the sample. The draws do not depend on the order
of the calls, and the Python plant draws the same numbers, so a noisy
playback can be reproduced offline. A new gate gives new noise.

Before the first gate the plant sends white noise alone, or zeros with the
noise off. Playback goes on after the gate falls, until the next rising edge
starts it again from the beginning of the record.

Tests
-----

``make test`` runs the plant's unit testbench (``dv/unit/plant``), once per
case below, and the Python plant tests (``dv/tests/test_plant_model.py``).
Each case loads the same sector-shaped record and compares every ADC word
with the Python plant's, read from files the generator
``dv/unit/plant/plant_case.py`` wrote into ``dv/tests/cases/plant``. The
Python tests check that those files are exactly what the current Python plant
produces.

=============  =======================================================================
Case           What it also checks
=============  =======================================================================
``static``     The whole sector with the PI held: every recorded phase error is
               the programmed 0.23 T, the RMS over bits, the written sample file
``drift``      +2,000 ppm: the phase error moves 0.002 T per bit on every sample
``drift_neg``  -2,000 ppm, the same with -0.002 T
``pi``         Steps of 16 codes, random steps, 127 to 0 and back: every sample
               position against the testbench's own unwrapping, a latency of
               exactly 6 cycles, one step at each wrap
``asperity``   Replayed without the asperity: the words differ exactly on the
               samples inside the programmed span
``baseline``   Sine baseline wander and a static phase error of -0.2 T
``noise``      Every noise source on, the record pushed a cycle at a time
=============  =======================================================================

The Python tests check the plant against its definition: the Lorentzian
shape and PW50, polarity, the precompensation shift, the window bound, the
phase error, the PI latency and wrap, the drift, the asperity span, the
baseline, the SNR, the jitter and transition noise statistics, the quantizer
and the file formats.
