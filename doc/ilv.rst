Interleave buffer
=================

The interleave buffer ``kr_ilv`` holds four sector slots. A slot contains the
sector's equalized samples with their erasure flags in stream order and its
LLRs in circulant order. Each slot has its own memories, so two units that
work on different slots never contend for a port. The buffer connects the
front end, both detector bank instances, the framer and the two decoders:

* the front end writes the receiving slot's samples in real time, and the
  inline detector bank reads them back in stream order behind the writer;
* framed LLRs from the framer pass erasure injection and a forward transposer
  into the slot's LLR words;
* each decoder loads and exports whole circulants of its own slot;
* a global pass feeds the global detector bank with the slot's samples and
  the exported extrinsic LLRs (through a reverse transposer), and writes the
  bank's new channel LLRs back (through a second forward transposer), 24
  lanes a beat.

The scheduler decides which slot each of these works on. A slot has exactly
one owner at a time: the receiver, one of the two decoders or the global
pass, and every slot memory port is routed to that owner.

Stream bits and media indices
-----------------------------

Sample ``n`` of a slot is stream bit ``n`` of the detector bank specification
(section Stream). A reception holds one read record of 37,792 samples, 4,724
front-end words of 8 or 2,362 detector beats of 16. That is the 37,712-bit
sector at the largest read-gate lead of 64 bits, with 16 bits to spare for a
sector that the framer finds late in its window. The global bank takes the
same record as 1,575 beats of three words. Its last beat holds words 4,722
and 4,723 in lanes 0 to 15 and padding in lanes 16 to 23 (sample 0, erasure
flag set, a-priori LLR 0). The framer reports the stream bit ``D0`` of
media data index 0 (sync-mark detector and framer specification, section Mark
search). Media data index ``d`` then sits at stream bit

.. code-block:: text

   n(d) = D0 + d          for d < 1152
          D0 + 24 + d     for 1152 <= d < 37440

and the 24 stream bits before ``D0`` hold SM1, the 24 bits from ``D0 + 1152``
hold SM2. The interleave of the sector format specification (section
Interleave) maps ``d`` to row ``r = d div 195``, column ``p = d mod 195``,
circulant ``c`` and offset ``o``. A group is 24 consecutive rows (4,680 media
indices, ``g = r div 24``, 0 to 7). Because ``o = (r + 24 ILV_SKEW[c]) mod
192``, the 24 rows of group ``g`` in column ``p`` fill exactly one LLR word,
word ``(c, (g + ILV_SKEW[c]) mod 8)``, with row ``r mod 24`` in lane ``r mod
24``. A group therefore turns into 195 whole words, one per column.

Ports
-----

Every port is on ``clk`` (``clk_ch``). Ports that the unit boundary did not
have before are marked new. The framer ports marked new are driven by the
framer's decision outputs (``sync_sched_done``, ``sync_sched_mark``) and a
data-start output that the framer must add.

==========================  ===  =======================  ==============================================================
Port                        Dir  Width                    Description
==========================  ===  =======================  ==============================================================
``clk``                     in   1                        Channel clock
``rst_n``                   in   1                        Asynchronous reset, active low
``sched_ilv_rx_start``      in   1                        One-cycle pulse, reception of a sector into ``sched_ilv_rx_slot`` opens
``sched_ilv_rx_slot``       in   2                        Receiving slot, valid with ``sched_ilv_rx_start``
``ilv_sched_rx_done``       out  1                        One-cycle pulse, reception of the oldest open sector has ended
``sched_ilv_ldpc_slot``     in   2 x 2                    Slot of each decoder's round
``sched_ilv_ldpc_export``   in   2                        Each decoder's export writes its slot (low for a last round)
``sched_ilv_gdet_start``    in   1                        One-cycle pulse, a global pass over ``sched_ilv_gdet_slot`` starts
``sched_ilv_gdet_slot``     in   2                        Slot of the global pass, valid with ``sched_ilv_gdet_start``
``ilv_sched_gdet_ready``    out  1                        New. A global pass may start
``sched_ilv_gdet_abort``    in   2                        New. One-cycle pulse per pass context, its pass gives up its slot
``ilv_sched_gdet_done``     out  2                        One-cycle pulse per pass context, its pass has ended
``fe_eq_valid``             in   1                        Front-end word valid
``fe_eq_first``             in   1                        First word of the newest reception's record, with ``fe_eq_valid``
``fe_eq_sample``            in   8 x 8                    Equalized samples
``fe_eq_erasure``           in   8                        Erasure flags
``ilv_idet_valid``          out  1                        Inline bank input beat valid
``ilv_idet_ready``          in   1                        Inline bank input beat accepted
``ilv_idet_start``          out  1                        New. First beat of a sector, for the bank's ``start``
``ilv_idet_sample``         out  16 x 8                   Samples
``ilv_idet_erasure``        out  16                       Erasure flags
``sync_ilv_valid``          in   1                        Framed beat valid
``sync_ilv_ready``          out  1                        Framed beat accepted
``sync_ilv_llr``            in   8 x LLR_W                Data LLRs, media data indices ``sync_ilv_index`` to ``+ 7``
``sync_ilv_index``          in   16                       Media data index of lane 0
``sync_ilv_frame_valid``    in   1                        New. One-cycle pulse, framing of the oldest undecided sector is decided
``sync_ilv_frame_mark``     in   mark_e                   New. Mark used, ``MARK_NONE`` for a lost sector
``sync_ilv_frame_start``    in   16                       New. ``D0``, valid with ``sync_ilv_frame_valid`` unless the sector is lost
``ilv_gdet_valid``          out  1                        Global bank input beat valid
``ilv_gdet_ready``          in   1                        Global bank input beat accepted
``ilv_gdet_start``          out  1                        New. First beat of a sector, for the bank's ``start``
``ilv_gdet_sample``         out  24 x 8                   Samples
``ilv_gdet_erasure``        out  24                       Erasure flags
``ilv_gdet_apriori``        out  24 x LLR_W               A-priori LLRs
``gdet_ilv_valid``          in   1                        Global bank output beat valid
``gdet_ilv_ready``          out  1                        Global bank output beat accepted
``gdet_ilv_llr``            in   24 x LLR_W               New channel LLRs in stream order
``ldpc_ilv_load_req``       in   2                        Load window of each decoder
``ilv_ldpc_load_valid``     out  2                        Load beat valid
``ilv_ldpc_load_circ``      out  2 x 8                    Load beat index
``ilv_ldpc_load_llr``       out  2 x DEC_CPC x 192 x      Channel LLRs
                                 LLR_W
``ldpc_ilv_export_valid``   in   2                        Extrinsic beat valid
``ilv_ldpc_export_ready``   out  2                        Extrinsic beat accepted
``ldpc_ilv_export_circ``    in   2 x 8                    Extrinsic beat index
``ldpc_ilv_export_llr``     in   2 x DEC_CPC x 192 x      Extrinsic LLRs
                                 LLR_W
==========================  ===  =======================  ==============================================================

``LLR_W`` (5 to 7, default 6) and ``DEC_CPC`` (1 or 2, default 2) are the
parameters. The leading dimension of the decoder ports is ``DECODERS`` (2),
and the global bank's is ``GLOBAL_LANES`` (24), both package constants.

Scheduler contract
------------------

``sched_ilv_rx_start`` is given in the same cycle as the framer's
``seq_rx_start``, before the front end marks the first word of the sector
with ``fe_eq_first``. The record's samples are the 4,724 words with
``fe_eq_valid`` high from that mark on, and they are written from word 0 into
the slot of the newest start. Every other word is dropped, including the last
words of an earlier read gate that still arrive after the start. A mark that
comes before the previous record is complete, after a read gate shorter than
the record, ends that record, and the rest of its samples keep the slot's old
contents. The slot must be free, and at most two receptions may be open at
once (one whose samples are still arriving and one whose LLRs are still
arriving), which full rate never exceeds because a reception ends 545 to 682
cycles after the next read gate at 10 cores (section Latencies and rates).

Receptions end in the order they started. ``ilv_sched_rx_done`` pulses once
for every start:

* for a framed sector, in the cycle after the last LLR word of group 7 is
  written into the slot;
* for a lost sector, once its ``MARK_NONE`` decision has arrived and the
  inline bank has taken the sector's last sample beat.

The slot belongs to the receiver from the start to the cycle of
``ilv_sched_rx_done``.

Decoder ``k`` owns ``sched_ilv_ldpc_slot[k]`` for a whole round. The
scheduler sets it before that decoder's ``sched_ldpc_start`` and holds it
until its ``ldpc_sched_done``, or until the cycle after its
``sched_ldpc_abort``. The buffer reads that slot only while
``ldpc_ilv_load_req[k]`` is high and writes it only on an accepted export
beat of decoder ``k`` with ``sched_ilv_ldpc_export[k]`` high. The two
decoders never name one slot while both are loading or exporting, and
neither names a slot of the receiver or of the global pass while it does.
The two decoders are otherwise independent: both can load, both can export,
or one can load while the other exports, in the same cycle.

``sched_ilv_gdet_start`` opens a global pass over ``sched_ilv_gdet_slot``,
only in a cycle in which ``ilv_sched_gdet_ready`` is high. Up to two passes
are in flight, in two pass contexts that the passes take in turn, context 0
first after reset. The ready is high while the buffer feeds no pass and the
context next in turn is free, so the next pass can start as soon as the
last one has issued its final input beat, while that pass's output still
comes back from the bank. The ready falls only in the cycle after a start,
so the scheduler must not start again in the cycle after a start. Passes
feed the bank, and end, in the order in which they started, and the two
passes in flight always have different slots.

A pass owns its slot from its start until the cycle of its bit of
``ilv_sched_gdet_done``. Its bit of ``sched_ilv_gdet_abort`` ends the
ownership at once: from the next cycle the pass reads and writes nothing in
the slot, but it still feeds the global bank the rest of the sector (zero
samples, flags set, zero a-priori) and drains the bank's output, because the
bank counts beats from reset and must stay in step. Its done bit still
pulses at the end. An abort of one pass does not touch the other.

Sample region
-------------

Each slot has four sample banks of 1,181 words (``kr_ram_1rw``), a word being
one front-end word of 8 samples and 8 flags (72 bits). Front-end word ``w`` is
at address ``w div 4`` in bank ``w mod 4``. The writer writes one word per
valid cycle and always wins its bank, so the front end never stalls.

The inline reader takes a detector beat of 16 samples, words ``2m`` and
``2m + 1``, from banks 0 and 1 or banks 2 and 3 in one cycle. The inline reader never
reads a word that has not been written, and it waits while the writer uses one
of its two banks in the same slot. The writer moves to the other bank pair
every two cycles, so the reader still gets one beat per two cycles while it
follows closely, which is the writer's rate, and one beat per cycle while it
catches up.

The global pass reads a slot with no writer and never waits on the banks.
Its beat ``m`` is words ``3m`` to ``3m + 2``, which always lie in three
different banks. Bank ``k`` reads word ``3m + ((k - 3m) mod 4)``, at
address ``3m div 4`` or one above it when ``k < 3m mod 4``, and the fourth
bank is idle. For example beat 1 (words 3, 4 and 5) reads bank 3 at address
0 and banks 0 and 1 at address 1. Word 4,724 of the last beat does not
exist, so its bank stays idle and the lanes are padded.

A second copy of the erasure flags, the erasure map, serves erasure
injection. It has two banks of 2,362 bytes per slot (``kr_ram_1r1w``), word
``w`` at address ``w div 2`` in bank ``w mod 2``. Any 8 consecutive flags lie
in two consecutive words, one in each bank, so one read per bank gives them.
The map avoids a third client on the sample banks while the inline bank reads
them.

Each map bank is built of 37 register-file macros, and its RAM takes every
address a cycle ahead of the access and registers one copy per macro, so that
no flop drives the address pins of all of them. The map's write address is
only known with the front-end word, so a map word is written two cycles after
its samples, with its address taken from a register in between. A framed
beat must therefore not need the flags of a front-end word that arrived in
the cycle of its take or in the two cycles before. Framed LLRs come from the
inline bank, which reads a word at the earliest in the cycle after its write
and returns the LLRs of its samples hundreds of cycles later, so this never
happens in the channel.

Erasure injection
-----------------

The data LLR of media index ``d`` is forced to 0 when the flag of sample
``n(d)`` is set. The eight LLRs of a framed beat come from 8 consecutive
samples, because the SM2 gap and both data blocks are multiples of 8 bits
long. No other LLR is changed, and the LLRs of neighbouring samples keep their
values.

LLR region
----------

Each slot has 16 LLR banks of 98 words of ``24 x LLR_W`` bits
(``kr_ram_1rw``), organized as the sector format specification gives (section
Interleave): word ``(c, b)`` at address ``c div 2`` in bank ``(b, c mod 2)``.
Lane ``i`` of a word is offset ``24b + i``. The words of circulant 171 are
never written by a detector pass. The decoder ignores their load data.

Decoder load and export
~~~~~~~~~~~~~~~~~~~~~~~

Each decoder has its own load and export path, and the two paths work at the
same time on their two slots. The text below describes one of them. While
``ldpc_ilv_load_req`` is high the buffer issues one read per cycle, beat
indices in ascending order, until ``196 / DEC_CPC`` beats are issued. With
``DEC_CPC = 2`` beat ``k`` reads address ``k`` in all 16 banks and carries
circulants ``2k`` and ``2k + 1``. With ``DEC_CPC = 1`` beat ``k`` reads
address ``k div 2`` in the 8 banks ``(b, k mod 2)``. The beat leaves 2 cycles
after the cycle in which it was issued, so the first beat leaves 2 cycles
after ``ldpc_ilv_load_req`` rises. A load that falls early (an aborted round)
stops issuing, and the beats still in flight are dropped, so no load beat
leaves while the request is low.

``ilv_ldpc_export_ready`` is high except in reset. An accepted export beat
writes its words into the same banks and addresses as the load beat of that
index, in the cycle after it is accepted.

Transposers
-----------

A transposer holds two groups (two halves of 32 banks of 147 words of
``LLR_W`` bits). Entry ``l`` of a group (``l = d - 4680 g = 195 (r mod 24) +
p``) is at address ``l div 32`` in bank ``l mod 32`` of half ``g mod 2``. It has
two sides:

* The media side moves up to 24 consecutive entries per cycle. Consecutive
  entries are in different banks, so each bank sees one access. A beat that
  crosses into the next group touches the other half for its tail, in banks
  that the first part does not use.
* The word side moves one column (24 entries, one word) in one cycle. Entry
  ``(ρ, p)`` is in bank ``(3ρ + p) mod 32`` because 195 is 3 modulo 32. Since 3
  is odd, the 24 rows fall in 24 different banks.

The two sides never use the same half, except that the media side may reach
into both halves for a beat that crosses a group boundary, and then the word
side is idle because both halves belong to the media side.

The bank ports and the read data are registered. Both sides pass the same
port register, so a write lands one cycle after it is made, a read returns
its data three cycles after it is made, and two accesses to one bank reach it
in the order in which they were made. The half hand-overs above therefore
need no extra wait. A bank's address is steered to the media side whenever
the media side's registered position hits that bank in a half that it may
use (a full half for the reverse transposer, the half of a valid write for
the forward one). The handshake then only gates the enable, which keeps it
off the address path.

The word side walks circulants 0 to 195 of a group at one per cycle. The
step of circulant 171 is idle, because the shortened circulant has no media
column, so a group takes 196 cycles. The first group of a pass and the last
group of a pass or a reception wait for the word side, so we keep 32 narrow
banks rather than 16 wider ones, which would take two cycles per word and
add about 195 cycles to each of those waits.

In a global pass the reverse transposer reads the slot and the forward
transposer writes it, through the same LLR banks, each at one word per
cycle. They are kept apart by circulant parity. The reverse fill reads
circulant ``c`` only in a cycle whose parity is ``c mod 2``, and the forward
drain writes circulant ``c`` only in a cycle of the other parity. Both walk
their circulants in consecutive cycles, so each starts a group only in a
cycle of the right parity (a wait of at most one cycle), and the idle step
of circulant 171 keeps the walk in step across the jump from 170 to 172.
Since word ``(c, b)`` lies in bank ``(b, c mod 2)``, a read and a write in
the same cycle are always in different banks. The forward drain's slot write
follows its transposer read by four cycles, an even number, so the drain
starts circulant 0 in an odd cycle to write it in an odd cycle. The inline
forward transposer is the only writer of the receiving slot's LLR banks and
needs no parity.

Inline path
~~~~~~~~~~~

A framed beat of index ``8k`` goes to the media side after erasure injection.
The erasure map takes the addresses of a beat one cycle ahead of its take.
Those of beat 0 are derived from ``D0``, and those of each later beat are
kept in registers that every take moves on, so the take itself only chooses
between the current beat's addresses and the next beat's. A sector
therefore takes framed beats from the second cycle after its framing decision
and after the last framed beat of the previous sector. When the last entry of
a group (``l = 4679``) has been written, the word side drains the half: for
``p`` from 0 to 194 it reads column ``p`` and writes word
``(c, (g + ILV_SKEW[c]) mod 8)`` into the receiving slot. The half is free
again after column 194 and takes group
``g + 2``. ``sync_ilv_ready`` is low while the half of the next beat is still
draining. Because the groups are whole beats, a framed beat never crosses a
group boundary.

The framed side and the word side follow the reception queue with pointers of
their own. The framed side moves to the next reception after its last beat
(or at once for a lost sector), and the word side after
``ilv_sched_rx_done``. Group 0 of a sector therefore enters half 0 while group
7 of the previous sector still drains from half 1 into the previous slot.
Waiting for the previous reception to end would cost every sector the
drain of its last group, and at full rate the receptions would fall further
behind at each sector until a read gate found no free slot (342 cycles per
sector with the earlier two-cycle drain).

Global pass
~~~~~~~~~~~

The pass reads the slot's samples in 1,575 beats of 24 and sends each beat
with 24 a-priori LLRs. The a-priori LLR of stream bit ``n`` is:

=============================================  ==============================================
Stream bit ``n``                               A-priori LLR
=============================================  ==============================================
``D0 <= n < D0 + 1152``                        Slot LLR of ``d = n - D0``
``D0 + 1176 <= n < D0 + 37464``                Slot LLR of ``d = n - D0 - 24``
``D0 - 24 <= n < D0``                          SM1 bit ``23 - (n - D0 + 24)``: ``+LMAX`` for 0, ``-LMAX`` for 1
``D0 + 1152 <= n < D0 + 1176``                 SM2 bit ``23 - (n - D0 - 1152)``: ``+LMAX`` for 0, ``-LMAX`` for 1
any other ``n`` (preamble, postamble, margin)   0
=============================================  ==============================================

``LMAX = 2^(LLR_W-1) - 1``. The marks are written on every sector whichever
one framed it, so both get the known bits. We leave the preamble at 0 because
its alignment to ``D0`` is only known through the mark.

The slot LLRs are read from the words through the reverse transposer. Its word
side fills a half with group ``g`` (195 word reads), then its media side hands
out entries as the beats need them. A beat is sent only when every half that
its data lanes need holds the right group. After the media side has read entry
4679 of a group, the half takes group ``g + 2``. A beat holds no data from both
data blocks, because that would take 26 lanes across SM2.

The lane masks of a beat, and whether its data crosses into the next group
or ends the current one, are registered in the position tracker one beat
ahead, so every handshake of the pass starts from flops.

The global bank's output goes through the second forward transposer in the
same way as the inline path, except that beats are 24 wide, unaligned and may
cross a group boundary. Lanes outside the data, including the padding lanes
of the last beat, are dropped. The bank's output is not erasure-injected
again.

Read before overwrite
~~~~~~~~~~~~~~~~~~~~~

The new LLRs go into the same words that supplied the a-priori input. A word
of group ``g`` is read into the reverse transposer before any beat of group
``g`` is sent to the bank, and the bank returns an LLR only after it has taken
that LLR's input beat. The forward transposer writes a word of group ``g``
only after it has received all of group ``g``, so every word is read before it
is overwritten. Groups ``g`` and ``g + 8`` would share words, but a sector has
only eight groups.

Latencies and rates
-------------------

=====================================================  ============================
Step                                                   Cycles
=====================================================  ============================
Front-end word written to the inline reader able        1
to read it
Framed beat accepted to its transposer write           4
Transposer read to its data                            3
Last framed beat accepted to ``ilv_sched_rx_done``     up to about 200 (group 7 drain)
Receive start to ``ilv_sched_rx_done``, full rate      5,281 to 5,418 (10 cores)
``ldpc_ilv_load_req`` rise to the first load beat      2
Load, ``DEC_CPC = 2`` / ``DEC_CPC = 1``                98 / 196 consecutive beats
Export beat accepted to its slot write                 1
=====================================================  ============================

The reception figures at 10 cores were read from the scheduler's trace
(``+sched_trace``) in a simulation of the 64-read case of ``make uc4`` at
18.7 dB, with the earlier 16-lane global path. The inline path has not
changed since, apart from the idle step of circulant 171, which adds one
cycle to the drain of group 7.

Global pass
~~~~~~~~~~~

A pass has three phases. The fill reads group 0 into the reverse transposer
while the bank takes the beats before the data, which carry no slot LLR.
Then the bank takes one beat whenever its cores are ready, and the
forward transposer collects the new LLRs behind it. After the bank's last
output beat the forward transposer drains the last group into the slot.
The figures below come from ``unit/ilv`` (``make test``), with a bank model
that takes beats at the rate of 24 cores (256 LLRs every 288 cycles each,
21.3 lanes a cycle) and returns each beat 320 cycles after its input, and
with a bank model that is always ready and answers after 8 cycles.

=====================================================  ==============  ==============
Phase                                                  24 cores        Always ready
=====================================================  ==============  ==============
``sched_ilv_gdet_start`` to the first beat with data   205             204
First beat with data to the last input beat            1,756           1,594
Cycles in that span with the bank ready and no beat    0               32
Last output beat to ``ilv_sched_gdet_done``            203             205
``sched_ilv_gdet_start`` to ``ilv_sched_gdet_done``    2,485           2,012
=====================================================  ==============  ==============

At the cores' rate the buffer never leaves the bank without a beat once the
data has started, so the cores set the pace. Without the model's 320 cycles
of bank latency the pass takes about 2,165 cycles, close to the
architecture's 2,150. With a bank that is always ready the buffer sends a
beat every cycle within a group but loses 32 cycles over the pass, 2 at the
first group boundary and 5 at each later one, so it averages 23.5 lanes a
cycle. A half is free
for the next group only after the media side has read the old group's last
entry, and the fill then needs 196 cycles plus 4 of latency for the 195
cycles that the media side spends on the other half. A third part in each
global transposer would hide the hand-over, but it would add 28,080 bits
of flops to each, and the fill's 196 cycles per group would still leave
one cycle per group. We keep two halves because the cores need only 21.3
lanes a cycle.

Back to back, the passes overlap. The global path has an input side (the
position tracker, the reverse transposer, the sample reads and the beat
queue) and an output side (a second position tracker and the forward
transposer), and each side works for one pass context at a time. A start
hands the input side to the new pass at once. The output side moves to the
next pass after the last pass's final output beat, and the forward
transposer goes on without a break: group 0 of the new pass lands in the
half that group 6 of the last pass has left, while group 7 still drains,
and its words go to the last pass's slot until its final word. The two
sides then work on two different slots, so their circulant parities no
longer matter. So the fill of pass N+1 and its first beats overlap the
bank's tail of pass N and the drain of its last group.

With the cores' bank model, two passes started back to back by ``unit/ilv``
give these figures:

======================================================================  ===========
Step (24 cores, two passes)                                             Cycles
======================================================================  ===========
Last input beat of pass 1 to the first beat with data of pass 2         202
First beat with data of pass 2 to ``ilv_sched_gdet_done`` of pass 1     322
Period, first beat with data to first beat with data                    1,958
Period, done to done                                                    1,958
======================================================================  ===========

The 202 cycles are the fill of group 0 of the new pass, which cannot start
before the start. A pass alone still takes 2,485 cycles.

Bank map
--------

Every slot memory is addressed by the functions of ``kr_ilv_pkg``, which
the formal proofs use as well:

====================================  ==================================================
Function                              Result
====================================  ==================================================
``sample_bank(w)``                    Sample bank of front-end word ``w``, ``w mod 4``
``sample_address(w)``                 Its address, ``w div 4``
``circ_column(c)``                    Media column of circulant ``c``, none for 171
``word_bank(c, b)``                   LLR bank of word ``(c, b)``, ``2b + c mod 2``
``word_address(c)``                   Its address, ``c div 2``
``transpose_bank(l)``                 Transposer bank of group entry ``l``, ``l mod 32``
``transpose_address(l)``              Its address, ``l div 32``
``transpose_row(k, p)``               Row of column ``p`` in transposer bank ``k``,
                                      ``11 (k - p) mod 32``, none above 23
====================================  ==================================================

Within a slot each bank has one client per cycle. The writer and the inline
reader use different sample bank pairs, a global pass reads samples only
from a slot that nobody writes, and the LLR banks serve the receiver, one
decoder or the pass that owns the slot. Inside a pass the fill and the
drain keep to opposite circulant parities.

Memories
--------

=====================================  ========================================  ===============
Memory                                 Size                                      Wrapper
=====================================  ========================================  ===============
Samples, per slot                      4 banks x 1,181 x 72 bits                 ``kr_ram_1rw``
Erasure map, per slot                  2 banks x 2,362 x 8 bits                  ``kr_ram_1r1w``
LLR words, per slot                    16 banks x 98 x 24·LLR_W bits              ``kr_ram_1rw``
Transposers, three                     2 x 32 banks x 147 x LLR_W bits            ``kr_ram_1rw``
=====================================  ========================================  ===============

The erasure map adds 37,792 bits per slot to the architecture's sample
figure. The transposers did not grow for 24 lanes, because 24 consecutive
entries and the 24 rows of a column both still fall in 24 of the 32 banks.
Their banks stay flops. A bank holds 882 bits, about a fifth of the kit's
smallest single-port macro (512 x 8), and a transposer needs 64 such banks,
24 of them with their own addresses on each side in every cycle. Wider banks
that the RAM wrappers would map to macros (over 4,096 bits) would hold
several entries of a column or a row each, so one side would take two or
more cycles per word.

Assertions
----------

The checker bound to ``kr_ilv`` asserts in every cycle that each slot has at
most one owner, counting every open reception, both global passes and both
decoders, so two receptions or two passes on one slot are caught as well. A decoder counts
as an owner only while it loads or exports, because the rest of its round is
not visible at the buffer's ports. It asserts that the two decoders never
name one slot while both load or export, that no slot bank has two clients
in a cycle (every LLR bank of every slot, from the receiver, the pass's fill
and drain, and each decoder's load and export), and that a global sample
read never meets the writer or the inline reader in its slot. The whole job
is checked on the top level against the scheduler's slot table, which names
the owner of every slot from
receive start to release (receiver, decoder round, global pass, or the job
between engines). A second checker, bound to the top level because it needs
both units, asserts that every sample write, inline read, erasure-map read
and word write of a reception falls in a slot of the receiver, every load
read and export write of either decoder in a slot of a decoder, and every
read and write of a pass in a slot of the pass, the input side and the
output side each checked against the slot of its own pass. A decoder may
still touch its slot in the cycle of its ``sched_ldpc_abort`` and the one
after, and a pass in the cycle of its bit of ``sched_ilv_gdet_abort``, as the scheduler contract
above allows, while the table frees the slot in the cycle of the abort
pulse. The checker also asserts that a reception or a pass starts only on
a slot that no other owner holds, that a pass starts only while
``ilv_sched_gdet_ready`` is high, that two passes in flight hold two
different slots, that the word
side of each transposer never uses a bank that the media side holds, that
the framed beats arrive in index order, that no framed beat reads a map
word before it is written, that the inline reader never meets the writer in
a bank, and that a load sends no more than ``196 / DEC_CPC`` beats. It
counts each record's words from ``fe_eq_first`` itself and asserts that the
mark comes with ``fe_eq_valid`` while a reception is open, that every
record word and no other word is written, and that each goes to its own word
in the slot of the newest start. The read-before-overwrite order has no assertion of its own yet.

Testbench
---------

``unit/ilv`` drives one reception with random framer gaps and checks the
inline bank's samples and every LLR of the slot through both decoders'
loads. The expected slot contents come from the sector format's interleave
written out in the testbench with the package's skew table, not from the
buffer's address functions. It then checks an export and its read-back, a
global pass with a randomly stalling bank (which answers 40 beats behind
its input and so checks the read-before-overwrite order through the
a-priori values), while the other decoder exports into and loads a second
slot and a last-round export is dropped. Both decoders then export into two
slots at once and load them back at once. Two more global passes run with
the bank models of the table above, one beside a decoder load of another
slot, and each is checked through a load. A fourth pass is aborted in group
3 while a decoder takes its slot and exports into it at once. The bank must
get blank beats from some beat on to the end of the sector, and the load
that follows must see only the decoder's export. Then two receptions run
at full rate, and the second sector's framed beats must follow the first sector's
last beat within 8 cycles, with each slot loaded by its own decoder.

Pairs of passes then run on those two slots, each second pass started as
soon as the buffer is ready. The bank model checks every beat against the
pass it belongs to, and the done bits must come one at a time, in start
order, on the context of the oldest pass and only after its last output
beat. With the cores' model the second pass's first data beat must follow
the first pass's last input beat by at most 220 cycles and come before the
first pass ends. A pair runs with the random bank, and two pairs with an
abort: of the first pass while it drains (its slot goes to a decoder that
exports into it at once) and of the second while it is fed and the first
still drains. Each slot is then loaded and checked, so the other pass's
LLRs and the decoder's export are both seen.

Last, four read gates run in a row, with each start 11 cycles before its
marked first word, as the front end gives it. The first gate is held for
exactly the record and the next start comes before the record ends. The
other three are held 11, 10 and 9 words past the record, with low times of
1, 2 and 3 cycles, so at full rate each following start comes while those
words still arrive. Every record must reach the inline bank from its own
first word, and each slot is loaded and checked. A gate that falls 3,000
words into its record follows, then a full one, and both receptions must
end with the second record starting at its own mark.

The bench runs with ``DEC_CPC = 2`` and ``LLR_W = 6`` (``unit/ilv``), with
``DEC_CPC = 1`` and ``LLR_W = 5`` (``unit/ilv_w5_c1``) and with ``DEC_CPC = 2``
and ``LLR_W = 7`` (``unit/ilv_w7``). Its test LLRs span -30 to 30 and are
folded into -15 to 15 at 5 bits.

Synthesis
---------

The unit has its own file list (``syn/kr_ilv.f``) and takes the constraints
of a channel unit (``syn/kr_unit.sdc``: ``clk_ch`` at 2,046 ps, a fifth of
the cycle outside every port). Synthesized alone at the slow corner with

.. code-block:: text

   make synth TOP=kr_ilv RTL_LIST=syn/kr_ilv.f SYN_SDC=syn/kr_unit.sdc BUILD=build/syn_ilv

it meets ``clk_ch`` with a worst setup slack of 280.9 ps and no timing
exception. The worst path runs from the reverse fill's column register to
a bank address of the reverse transposer. The two pass contexts add only
registered selects in front of the slot ports.
