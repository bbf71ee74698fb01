Interleave buffer
=================

The interleave buffer ``kr_ilv`` holds four sector slots. A slot contains the
sector's equalized samples with their erasure flags in stream order and its
LLRs in circulant order. Each slot has its own memories, so two units that
work on different slots never contend for a port. The buffer connects the
front end, both detector bank instances, the framer and the decoder:

* the front end writes the receiving slot's samples in real time, and the
  inline detector bank reads them back in stream order behind the writer;
* framed LLRs from the framer pass erasure injection and a forward transposer
  into the slot's LLR words;
* the decoder loads and exports whole circulants;
* a global pass feeds the global detector bank with the slot's samples and
  the exported extrinsic LLRs (through a reverse transposer), and writes the
  bank's new channel LLRs back (through a second forward transposer).

The scheduler decides which slot each of these works on. A slot has exactly
one owner at a time: the receiver, the decoder or the global pass.

Stream bits and media indices
-----------------------------

Sample ``n`` of a slot is stream bit ``n`` of the detector bank specification
(section Stream). A reception holds one read record of 37,792 samples, 4,724
front-end words of 8 or 2,362 detector beats of 16. That is the 37,712-bit
sector at the largest read-gate lead of 64 bits, with 16 bits to spare for a
sector that the framer finds late in its window. The framer reports the stream bit ``D0`` of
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
``sched_ilv_ldpc_slot``     in   2                        Slot of the decoder's round
``sched_ilv_gdet_start``    in   1                        One-cycle pulse, a global pass over ``sched_ilv_gdet_slot`` starts
``sched_ilv_gdet_slot``     in   2                        Slot of the global pass, valid with ``sched_ilv_gdet_start``
``sched_ilv_gdet_abort``    in   1                        New. One-cycle pulse, the running global pass gives up its slot
``ilv_sched_gdet_done``     out  1                        One-cycle pulse, the global pass has ended
``fe_eq_valid``             in   1                        Front-end word valid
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
``ilv_gdet_sample``         out  16 x 8                   Samples
``ilv_gdet_erasure``        out  16                       Erasure flags
``ilv_gdet_apriori``        out  16 x LLR_W               A-priori LLRs
``gdet_ilv_valid``          in   1                        Global bank output beat valid
``gdet_ilv_ready``          out  1                        Global bank output beat accepted
``gdet_ilv_llr``            in   16 x LLR_W               New channel LLRs in stream order
``ldpc_ilv_load_req``       in   1                        Decoder load window
``ilv_ldpc_load_valid``     out  1                        Load beat valid
``ilv_ldpc_load_circ``      out  8                        Load beat index
``ilv_ldpc_load_llr``       out  DEC_CPC x 192 x LLR_W    Channel LLRs
``ldpc_ilv_export_valid``   in   1                        Extrinsic beat valid
``ilv_ldpc_export_ready``   out  1                        Extrinsic beat accepted
``ldpc_ilv_export_circ``    in   8                        Extrinsic beat index
``ldpc_ilv_export_llr``     in   DEC_CPC x 192 x LLR_W    Extrinsic LLRs
==========================  ===  =======================  ==============================================================

``LLR_W`` (5 to 7, default 6) and ``DEC_CPC`` (1 or 2, default 2) are the
parameters.

Scheduler contract
------------------

``sched_ilv_rx_start`` is given in the same cycle as the framer's
``seq_rx_start`` and no later than the front end's first word of the sector.
From then on the next 4,724 words with ``fe_eq_valid`` high are the record's
samples. Words that arrive while no reception is open are dropped. The slot
must be free, and at most two receptions may be open at once (one whose
samples are still arriving and one whose LLRs are still arriving), which full
rate never exceeds because a reception ends 545 to 682 cycles after the next
read gate at 10 cores (section Latencies and rates).

Receptions end in the order they started. ``ilv_sched_rx_done`` pulses once
for every start:

* for a framed sector, in the cycle after the last LLR word of group 7 is
  written into the slot;
* for a lost sector, once its ``MARK_NONE`` decision has arrived and the
  inline bank has taken the sector's last sample beat.

The slot belongs to the receiver from the start to the cycle of
``ilv_sched_rx_done``.

The decoder owns ``sched_ilv_ldpc_slot`` for a whole round. The scheduler sets
it before ``sched_ldpc_start`` and holds it until ``ldpc_sched_done``, or until
the cycle after ``sched_ldpc_abort``. The buffer reads that slot only while
``ldpc_ilv_load_req`` is high and writes it only on an accepted export beat.

``sched_ilv_gdet_start`` opens a global pass over ``sched_ilv_gdet_slot``,
only while no pass is running. The pass owns the slot until the cycle of
``ilv_sched_gdet_done``. ``sched_ilv_gdet_abort`` ends the ownership at once:
from the next cycle the pass reads and writes nothing in the slot, but it
still feeds the global bank the rest of the sector (zero samples, flags set,
zero a-priori) and drains the bank's output, because the bank counts beats
from reset and must stay in step. ``ilv_sched_gdet_done`` still pulses at the
end, and a new pass may start in that cycle.

Sample region
-------------

Each slot has four sample banks of 1,181 words (``kr_ram_1rw``), a word being
one front-end word of 8 samples and 8 flags (72 bits). Front-end word ``w`` is
at address ``w div 4`` in bank ``w mod 4``. The writer writes one word per
valid cycle and always wins its bank, so the front end never stalls.

A reader takes a detector beat of 16 samples, words ``2m`` and ``2m + 1``,
from banks 0 and 1 or banks 2 and 3 in one cycle. The inline reader never
reads a word that has not been written, and it waits while the writer uses one
of its two banks in the same slot. The writer moves to the other bank pair
every two cycles, so the reader still gets one beat per two cycles while it
follows closely, which is the writer's rate, and one beat per cycle while it
catches up. The global pass reads a slot with no writer and never waits on
the banks.

A second copy of the erasure flags, the erasure map, serves erasure
injection. It has two banks of 2,362 bytes per slot (``kr_ram_1r1w``), word
``w`` at address ``w div 2`` in bank ``w mod 2``. Any 8 consecutive flags lie
in two consecutive words, one in each bank, so one read per bank gives them.
The map avoids a third client on the sample banks while the inline bank reads
them.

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

While ``ldpc_ilv_load_req`` is high the buffer issues one read per cycle, beat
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

* The media side moves up to 16 consecutive entries per cycle. Consecutive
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
need no extra wait.

A group takes 195 cycles on the word side at one word per cycle. The first
group of a pass and the last group of a pass or a reception wait for the
word side, so we keep the same total storage in 32 narrow banks rather than
16 wider ones, which would take two cycles per word and add about 195 cycles
to each of those waits.

In a global pass the reverse transposer reads the slot and the forward
transposer writes it, through the same LLR banks. The reverse fill reads a
word every cycle until the bank's first output beat, and then only in even
cycles. The forward drain writes in odd cycles until the reverse fill has read
all eight groups, and then every cycle. The two never meet in a bank, which
matters because the slot port gives a read priority over a write in the same
bank. The inline forward transposer is the only writer of the receiving
slot's LLR banks and drains a word every cycle.

Inline path
~~~~~~~~~~~

A framed beat of index ``8k`` goes to the media side after erasure injection.
The stream bit of the next beat, which addresses the erasure map, is formed
one cycle ahead of the beat, so a sector takes framed beats from the second
cycle after its framing decision and after the last framed beat of the
previous sector. When the last entry of a group (``l = 4679``) has been
written, the word side drains the half: for ``p`` from 0 to 194 it reads
column ``p`` and writes word ``(c, (g + ILV_SKEW[c]) mod 8)`` into the
receiving slot. The half is free again after column 194 and takes group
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

The pass reads the slot's samples in 2,362 beats of 16 and sends each beat
with 16 a-priori LLRs. The a-priori LLR of stream bit ``n`` is:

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
data blocks, because SM2 is longer than a beat.

The global bank's output goes through the second forward transposer in the
same way as the inline path, except that beats are 16 wide, unaligned and may
cross a group boundary. Lanes outside the data are dropped. The bank's
output is not erasure-injected again.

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
Global pass, ``sched_ilv_gdet_start`` to               4,878 (10 cores)
``ilv_sched_gdet_done``
``ldpc_ilv_load_req`` rise to the first load beat      2
Load, ``DEC_CPC = 2`` / ``DEC_CPC = 1``                98 / 196 consecutive beats
Export beat accepted to its slot write                 1
=====================================================  ============================

The two figures at 10 cores were read from the scheduler's trace
(``+sched_trace``) in a simulation of the 64-read case of ``make uc4`` at
18.7 dB. Receptions framed late in the search window end later, and every
pass took 4,878 cycles. At the start of a pass the bank gets the beats before
the data at once and then waits while the reverse transposer reads group 0
(195 words), so the buffer leaves it without input for 187 cycles. The bank
takes its last input beat 4,107 cycles after the start and returns its last
LLR at 4,681, and the forward transposer drains the last group in the
remaining 197. With two cycles per
word the pass took 5,268 cycles and a reception 194 more.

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

The erasure map adds 37,792 bits per slot to the architecture's sample figure.

Assertions
----------

The checker bound to ``kr_ilv`` asserts in every cycle that each slot has at
most one owner, counting every open reception, the global pass and the
decoder, so two receptions on one slot are caught as well. The decoder counts
as an owner only while it loads or exports, because the rest of its round is
not visible at the buffer's ports. The whole job is checked on the top level
against the scheduler's slot table, which names the owner of every slot from
receive start to release (receiver, decoder round, global pass, or the job
between engines). A second checker, bound to the top level because it needs
both units, asserts that every sample write, inline read, erasure-map read
and word write of a reception falls in a slot of the receiver, every load
read and export write in a slot of the decoder, and every read and write of
a pass in a slot of the pass. The decoder may still touch its slot in the
cycle of ``sched_ldpc_abort`` and the one after, and the pass in the cycle of
``sched_ilv_gdet_abort``, as the scheduler contract above allows, while the
table frees the slot in the cycle of the abort pulse. The checker also asserts that a reception
or a pass starts only on a slot that no other owner holds, that the two sides
of each transposer never meet in a bank, that the framed beats arrive in
index order, that the inline reader never meets the writer in a bank, and
that a load sends no more than ``196 / DEC_CPC`` beats. The
read-before-overwrite order has no assertion of its own yet. The unit
testbench checks it through the a-priori values of a global pass whose bank
model answers 40 beats behind its input. The testbench also runs two
receptions at full rate and requires the second sector's framed beats to
follow the first sector's last beat within 8 cycles, with each slot holding
its own sector's LLRs.
