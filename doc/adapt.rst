Adaptation and statistics
=========================

The adaptation unit ``kr_adapt`` holds the sample-capture buffer that a
REDECODE replays, and the histogram of the slicer error. A READ whose
descriptor has the capture flag set writes the raw ADC words of its sector
into the capture buffer, eight samples per word and one word per cycle. A later
REDECODE plays the same words back into the front end, one per cycle with no
gap, so the read path sees the sector again with the timing loop held. The
error histogram counts the magnitude of every error that timing recovery sends
to adaptation, in 16 bins. Both are controlled and read through the registers
from 0x800.

The LMS adaptation of the FIR taps and the target, and the LLR histogram, are
not built yet. ``adapt_fe_tap_valid`` is held low, so the front end always uses
the taps of the zone profile.

Parameters and ports
--------------------

============  =======  =========================================================
Parameter     Default  Meaning
============  =======  =========================================================
``FIR_TAPS``  12       Equalizer taps in use, 8 to 16 (not used yet)
============  =======  =========================================================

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
``rx_seq_replay_busy``      out  1             A replay is running
``adapt_fe_replay_valid``   out  1             The replay word is valid
``adapt_fe_replay_sample``  out  8 x 7         Replayed ADC word
``fe_eq_valid``             in   1             Equalized word valid (not used yet)
``fe_eq_sample``            in   8 x 8         Equalized word (not used yet)
``tr_adapt_valid``          in   1             Decisions and errors valid
``tr_adapt_decision``       in   8             Tentative decisions (not used yet)
``tr_adapt_error``          in   8 x 8         Slicer error, two's complement
``adapt_fe_tap_valid``      out  1             Tap load pulse, always low
``adapt_fe_tap``            out  16 x 10       Taps for the front end, always zero
==========================  ===  ============  ==========================================================

All outputs leave from flops.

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
value.

Registers
---------

The unit answers the addresses 0x800 to 0xFFF. An address not listed below,
or with bits 1:0 not zero, completes with ``apb_pslverr``. A write to a
read-only register is ignored without error. Byte strobes apply as in the
rest of the map, so a control bit is written only with ``apb_pstrb[0]`` set.

==========  =================  ====  =====  ========================================================
Address     Name               Type  Reset  Fields
==========  =================  ====  =====  ========================================================
0x800       ADAPT_CTRL         WO    0      [0] CAPTURE_ARM, [1] CAPTURE_CLEAR, [4] HIST_CLEAR,
                                            write 1 to act, reads 0
0x804       ADAPT_STATUS       RO    0      [0] capture held, [1] capturing, [2] armed,
                                            [3] replaying, [4] REPLAY_EMPTY, [28:16] capture length
                                            in words
0x900 ..    ERR_HIST0 .. 15    RO    0      Error histogram bin 0 to 15, at ``0x900 + 4 * bin``
0x93C
==========  =================  ====  =====  ========================================================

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
=====================================================  ======================================================

Resets
------

``rst_n`` clears the held flag, the length, the arm, a capture or replay in
progress, the histogram and the register port. A reset during a capture
therefore leaves no capture held, and a REDECODE after it replays zeros.

Assertions
----------

``kr_adapt_checker`` asserts that every accepted register request gets exactly
one response and that no response comes without one, that a capture starts
exactly two edges after a rising read gate and never during a replay, that the
buffer is never written during a replay and never addressed past its end, that the replay word is valid only
while ``rx_seq_replay_busy`` is high and has no gap, that the capture length
never exceeds 4,736, that no histogram counter decreases except at a clear,
and that ``adapt_fe_tap_valid`` stays low.

Bring-up tests
--------------

The unit testbench (``dv/unit/adapt``) drives the ports directly, with the
read start two edges after the gate as the sequencer sends it. Its expected
values come from its own record of the driven ADC words and gates and from its
own count of the errors. Both tests run under ``make test``.

=================  =============================================================
Test               What it checks
=================  =============================================================
``adapt_capture``  A REDECODE before any capture (4,736 zero words,
                   REPLAY_EMPTY), then captures of random words with gates of
                   4,000, 4,800 (cut at 4,736), 1 and 64 cycles, each replayed
                   and compared word for word with the busy and valid timing
                   above, a second replay of the same capture, a READ without
                   the flag that keeps the capture, an armed READ and the arm
                   used up, the status while capturing, clear with and without
                   arm, a clear during a replay, a replay start that ends a
                   capture, and a reset in the middle of a capture and of a
                   replay
``adapt_hist``     Register reads after reset, ``slverr`` on unmapped and
                   unaligned addresses (fixed and 20 random ones), writes to
                   read-only registers (ignored, zero read data), a control
                   write without ``apb_pstrb[0]``, 3,000 cycles of random errors
                   (uniform, near zero, and edge values such as -128, 127, 59,
                   60, -60 and 64) with 70% valid and 40 counter reads in
                   traffic, each against the count at its
                   edge, eight clears in traffic, saturation of bin 5 from a
                   counter preset by the testbench, and a reset in traffic
=================  =============================================================
