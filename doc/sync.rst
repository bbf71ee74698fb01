Sync-mark detector and framer
=============================

The framer ``kr_sync`` sits between the inline detector bank and the
interleave buffer. It takes the bank's stream of LLRs and hard decisions, 16
per beat, searches the hard decisions for the first sync mark (SM1) in a
window around its expected place and, when SM1 is missed, for the second mark
(SM2) in its own window. Once a mark is found it drops the preamble, both
marks and the postamble and sends the data LLRs in media order, eight per
beat, with the media data index of lane 0. Every LLR passes through a delay
line, so a sector framed on SM2 still delivers data block 0, which lies before
SM2 on the media.

The sector format specification (section Sector on the media) gives the
fields. We use its bit numbers for sector bits and call the position of a bit
in the bank's stream a stream bit. Stream bit ``16b + i`` is lane ``i`` of
input beat ``b`` of the sector.

Parameters and ports
--------------------

=====================  =======  ==============================================================
Parameter              Default  Meaning
=====================  =======  ==============================================================
``LLR_W``              6        LLR width, 5 to 7
``PREAMBLE_OFFSET``    32       Stream bit of the first preamble bit at the centre of the windows
``SYNC_WINDOW``        48       Search half-width ``W`` in bits, for both marks
=====================  =======  ==============================================================

The defaults come from the read record in ``kr_pkg``. ``PREAMBLE_OFFSET`` is
half the largest read-gate lead (``READ_LEAD_MAX_BITS``, 64), and
``SYNC_WINDOW`` is that plus the search margin (``SM1_SEARCH_BITS``, 16). The
windows therefore take every gate lead from 0 to 64 bits that the interface
specification allows, and 16 bits more on either side. The bank delivers one
read record of 37,792 stream bits per read, so the sum of the two parameters
and the 37,712-bit sector must not exceed 37,792, which an elaboration check
enforces. A sector found at the latest place in the window
then still has its postamble in the record.

Every port is on ``clk`` (``clk_ch``). Lane 0 is the earliest bit.

=====================  ===  ============  ============================================================
Port                   Dir  Width         Description
=====================  ===  ============  ============================================================
``clk``                in   1             Channel clock
``rst_n``              in   1             Asynchronous reset, active low
``seq_rx_start``       in   1             One-cycle pulse, a read or a replay starts
``idet_sync_valid``    in   1             Input beat valid
``idet_sync_ready``    out  1             Input beat accepted
``idet_sync_llr``      in   16 x LLR_W    Channel LLRs in stream order
``idet_sync_hard``     in   16            Hard decisions, 1 for a bit decided as 1
``sync_ilv_valid``     out  1             Output beat valid
``sync_ilv_ready``     in   1             Output beat accepted
``sync_ilv_llr``       out  8 x LLR_W     Data LLRs, lane ``j`` has media data index ``sync_ilv_index + j``
``sync_ilv_index``     out  16            Media data index of lane 0, a multiple of 8
``sync_sched_done``    out  1             One-cycle pulse, framing of the oldest undecided sector is decided
``sync_sched_mark``    out  mark_e        Mark used, valid with ``sync_sched_done``
=====================  ===  ============  ============================================================

Input stream
------------

The input is the inline bank's output stream: whole read records of 2,362
beats (37,792 bits) back to back, each starting with the first bit of its read
(detector bank specification, section Stream). The read gate rises up to 64
bits before the preamble, so stream bit 0 is not sector bit 0, and the
preamble starts at the stream bit equal to the gate lead.

Each ``seq_rx_start`` pulse allows one more record into the unit. The unit
counts beats itself. At the first beat of a sector it holds
``idet_sync_ready`` low until a start has been received that no earlier
sector has used, so the unit never runs ahead of the sequencer. Starts are
counted up to three. A start always comes hundreds of cycles before the
bank's first beat of that sector, so the wait costs nothing in a read.

Mark search
-----------

For each stream bit ``s`` we take the 24 hard decisions ``s - 23`` to ``s``
and compare them with a mark, the first of them against mark bit 23. The
Hamming distance is the number of differing bits. A mark matches at ``s``
when the distance is 2 or less. ``s`` is then the last bit of the mark, and
data starts at the next stream bit.

With ``E1 = PREAMBLE_OFFSET + 215``, the last bit of SM1 at the centre of the
window, the search windows are:

=======  ========================================  ===========================
Mark     Last mark bit ``s``                       Defaults
=======  ========================================  ===========================
SM1      ``E1 - W`` to ``E1 + W``                  stream bits 199 to 295
SM2      ``E1 + 1176 - W`` to ``E1 + 1176 + W``    stream bits 1,375 to 1,471
=======  ========================================  ===========================

For example, a gate that rises 64 bits before the preamble puts the last bit
of SM1 at stream bit 279, and one that rises with the preamble puts it at 215.
Both lie inside the SM1 window.

Within a window the best match wins: the smallest distance, and among equal
distances the earliest position. SM1 is decided when its window has been
searched. If SM1 matched, the sector is framed on SM1 with its first data bit
``D0 = s + 1``, and SM2 is not searched. Otherwise SM2 is decided at the end
of its own window, and a match frames the sector with ``D0 = s + 1 - 1176``.
When neither mark matches, the sector is lost. A sector is therefore framed
on SM1 whenever SM1 matches, even if SM2 would match better.

``sync_sched_done`` pulses once per sector at the decision with
``sync_sched_mark`` set to ``MARK_SM1``, ``MARK_SM2`` or ``MARK_NONE``. A lost
sector sends no data beat, and its LLRs are dropped from the delay line.

The best-match rule keeps false detections rare. The marks are at least 7
bits from every preamble window and from every window that starts in the
preamble and runs into a mark (sector format specification, section Sector on
the media), so a false match there needs five or more wrong bits. Windows that
start inside SM1 and run into the data overlap the mark itself. For shifts up
to 16 bits both marks differ from their own shifted copy in at least 3 bits,
so no such window matches without a wrong bit either. A purely random window
matches with probability 301 / 2^24, about 1.8e-5. A corrupted SM1 is
therefore mistaken for a random match in data block 0 in at most about 1.8e-3
of those sectors with the default window of 97 positions.

Output
------

Output beat ``k`` (0 to 4,679) carries media data indices ``8k`` to
``8k + 7`` in lanes 0 to 7, and ``sync_ilv_index = 8k``. Media data index
``d`` is stream bit ``D0 + d`` in data block 0 (``d < 1152``) and stream bit
``D0 + 24 + d`` in data block 1, so the 24 bits of SM2 are skipped. A framed
sector sends exactly 4,680 beats in index order, and the next sector starts
again at index 0. As an example, with SM1 found ending at stream bit 231,
beat 0 carries stream bits 232 to 239 and beat 144 carries stream bits 1,408
to 1,415.

The stream bit of an output beat is any value modulo 16, so a lane rotator
picks the eight LLRs out of two consecutive stored input beats. Both data
blocks and the SM2 gap are multiples of 8 bits long, so one rotation holds for
a whole sector modulo 8.

Delay line
----------

All input beats that could hold data go into a circular buffer of input beats
(one word of 16 LLRs per beat) in a ``kr_ram_1r1w``. These are the beats from
``(PREAMBLE_OFFSET + 216 - W) div 16`` (beat 12 with the defaults) to the beat
of the latest possible last data bit (beat 2,359). Other beats are accepted
and dropped. A reader starts on a sector once its framing is decided, skips
the stored beats before ``D0``, reads every beat that holds data, and then
releases the rest of the sector. A lost sector is released at once.

The worst case for the size is a sector framed on SM2 with its data start at
the earliest position in the window. Its first data bit is in beat 12, and
the SM2 decision needs every beat up to the one holding the end of the SM2
window (stream bit 1,471, beat 91). That is 80 beats. The search pipeline
takes 5 more cycles to decide and the reader one cycle to pick the decision
up, so we add 6 beats for input that keeps arriving in that time. The buffer
holds 86 beats, 1,376 LLRs, which is 8,256 bits at ``LLR_W = 6``. The depth
follows the two parameters, and the figures above are for the defaults.

Fetched words wait in a queue of four words in front of the rotator. A
beat is stored only while the buffer has a free word. The buffer is shared
by consecutive sectors, so the first beats of a sector are stored while the
previous sector is still being read.

Backpressure
------------

``idet_sync_ready`` is low in reset, at the first beat of a sector until a
start is available, and at a beat that must be stored while the buffer is
full. It does not depend on ``idet_sync_valid``. The buffer fills when the
bank delivers faster than 8 bits per cycle on average, since the output
carries 8 LLRs per cycle at most, or while ``sync_ilv_ready`` is low. The mark
search never stalls. It only sees accepted beats and decides a fixed number of
cycles after the last beat of a window.

The output is a registered valid/ready stream. Data and index stay stable
while ``sync_ilv_valid`` is high and ``sync_ilv_ready`` is low.

Latency
-------

====================================================================  ===========
Step                                                                  Cycles
====================================================================  ===========
Last beat of a search window accepted to ``sync_sched_done``          5
``sync_sched_done`` to the first output beat, idle output             5 or 6
====================================================================  ===========

Both figures are measured by the unit testbench under ``make test`` (unit
tests ``sync*``) and printed in its log. The first output beat takes 6 cycles
when the data starts in the upper half of a stored word, because the rotator
then needs two words.

Reset
-----

A reset clears the search, the start count, the buffer pointers and the
output register. The unit then waits for a new ``seq_rx_start`` and takes
the next beat as the first beat of a sector, in step with the detector bank,
which also counts beats from reset.

Verification
------------

The unit testbench (``dv/unit/sync``) builds each sector from the sector
format, with random data, a gate lead of -16 to 80 bits (random noise bits
before the preamble, or a cut preamble when negative, so SM1 lands anywhere in
its window) and bit errors in the hard decisions. The first four sectors of a
run take leads of 64, 0, 80 and -16 bits, the ends of the specified range and
of the window. Each
sector gets one of these cases: SM1 clean, SM1 with one or two errors, SM1
with 3 to 8 errors and SM2 with up to two (framed on SM2), both marks with 3
to 8 errors (lost), three errors in the last 48 preamble bits, and SM1 with
two errors while SM2 is good (SM1 must win). The testbench applies the
framing rule above to its own hard decisions, compares the mark of every
decision, and checks every output LLR against the stream bit that its index
names and its sign against the data bit. It also checks that the rule found
the mark where it was written, except where a corrupted SM1 meets a random
match in the data. Both sides run under random backpressure, and one run
resets the unit in the middle of a sector and starts again in the first cycle
after the reset.

==================  =====================================================
Unit test           Setting
==================  =====================================================
``sync``            ``LLR_W = 6``, 30% idle cycles on both sides
``sync_slow_in``    Input idle 70%, so the reader catches up with the writer
``sync_stall``      Output idle 70%, full-rate input, reset mid-sector
``sync_llr5``       ``LLR_W = 5``, reset mid-sector
``sync_llr7``       ``LLR_W = 7``, 20 sectors
==================  =====================================================

With the default search window, leading noise never enters a window, so the
noise bits only show that the search does not look there.
