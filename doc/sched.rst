Iteration scheduler and output
==============================

The scheduler ``kr_sched`` turns every admitted read into a job, runs the
job's global iterations on the two decoders and the global detector bank, and
reports its completion to the sequencer. It owns the four interleave-buffer
slots and the six result buffers. A converged sector's hard decisions go into
a result buffer, where they are descrambled and checked against the CRC and
the tag, and the sequencer later pulls the data of a good sector from there.

A job has one record from its receive start until its completion has been
taken by the sequencer. The unit keeps eight records, so a read in reception,
three in processing, one in its last round without a slot and a few waiting
for their completion to be taken all fit. Each record holds the command's tag,
``LBA[31:0]`` and seed, the parts of the zone profile copy that the scheduler
needs (target, LLR scale, global and local iteration limits, deadline), the
slot, the mark, the erasure count, the iteration counts and, once bound, the
result buffer.

Jobs
----

A global iteration is one detector pass followed by one decoder round. The
inline bank makes the first pass during reception, so a job starts by waiting
for a decoder. A round that fails (and is not the last) exports the decoder
extrinsic into the slot, and the next pass is a global-bank pass over that
slot. The limits come from the profile's DECODE word: ``G`` global iterations
(1 to 3, 0 means 3) and ``K`` local iterations per round (1 to 4, 0 means 4,
passed to the decoder as it stands). Round ``n`` is the last round when
``n = G``.

===========  ================================================  =====
State        Meaning                                           Slot
===========  ================================================  =====
RX           Reception open, the receiver owns the slot        held
WAIT_DEC     Waiting for a decoder                             held
DEC          Decoder round running, not the last round         held
WAIT_DET     Round failed and exported, waiting for the bank   held
DET          Global-bank pass running                          held
LAST_LOAD    Last round running, decoder still loading         held
LAST         Last round running, load ended                    free
HARD         Round converged, hard decisions being written     free
CHECK        Hard decisions in a result buffer, check queued   free
                or running
CPL          Status known, completion offered to sequencer     free
===========  ================================================  =====

A round runs on either decoder, and a job's next round need not run on the
decoder of its last one. The record keeps the decoder of its current round.
The transitions are these:

==========================  ==================================  ============
From                        Event                               To
==========================  ==================================  ============
(free record)               ``seq_rx_start``                    RX
RX                          ``ilv_sched_rx_done``, mark found   WAIT_DEC
RX                          ``ilv_sched_rx_done``, mark NONE    CPL, SYNC_LOST
WAIT_DEC                    decoder granted, not last round     DEC
WAIT_DEC                    decoder granted, last round         LAST_LOAD
DEC, LAST_LOAD, LAST        first hard-decision beat            HARD
DEC                         done, not converged                 WAIT_DET
WAIT_DET                    global bank granted                 DET
DET                         ``ilv_sched_gdet_done``             WAIT_DEC
LAST_LOAD                   ``ldpc_ilv_load_req`` falls         LAST
LAST                        done, not converged                 CPL, DECODE_FAIL
HARD                        done, converged                     CHECK
CHECK                       check finished                      CPL, status of the check
CPL                         completion taken                    (free record)
==========================  ==================================  ============

The slot is released on entry to LAST (the decoder has everything it needs
for its last round), on entry to HARD (the round converged, so the slot is no
longer needed), on a SYNC_LOST and on a deadline abort. A record that reaches
CPL has released its slot in every case.

Every completed round adds ``ldpc_sched_iters`` to the job's local count and
one to its global count. An aborted round adds nothing.

Grants
------

The two decoders and the global bank are engines, and each runs one job at a
time. A running round or pass is never preempted by another job, and a job
holds at most one engine at a time, because it waits for a decoder and for
the bank in different states. Jobs are ordered by deadline: the job with
fewer sector pulses left to its deadline comes first, and among equal counts
the older job (earlier receive start) comes first.

* The decoders take the first job in WAIT_DEC. When a decoder is idle and has
  finished draining any aborted round, the lowest idle decoder is granted that
  job. At most one decoder grant is made in a cycle, so with both decoders
  idle and two jobs waiting, decoder 0 takes the first job and decoder 1 the
  second one a cycle later.
* The global bank is granted to the first job in WAIT_DET as soon as a pass
  context is free (see Interfaces). Every job in WAIT_DET asks for it,
  including a job in its last period whose pass can no longer lead to a
  decoded sector, as described below.
* No grant is made in a cycle in which ``sector_pulse`` is high, so a grant
  and a deadline abort never act on one job in the same cycle.

An engine is never held for a job that does not wait for it. An earlier
version held the bank for an earlier job while that job's round ran, so that
a later job could not take the bank just before the earlier one needed it.
With one decoder and a pass of about a sector period that kept the earlier of
two hard sectors whole. With the 24-core bank a pass takes about half a
sector period, and holding the bank left it idle for up to a round while
other jobs waited. In ``top/sys_full_rate`` that cost three of eight sectors
their third iteration (DEADLINE where the model decodes), and without it all
eight decode.

A pass that runs into its job's deadline pulse is aborted there, but the
interleave buffer still feeds the bank the rest of the sector, so the bank
input is lost until the end of that feed. The next pass can start on the
other pass context as soon as the feed ends, so the cost to any other job is
at most one feed (1,594 cycles at the top level on the default build), not
the whole pass.

We do not predict whether a pass can still end in time. A prediction that is
right must know when the deadline pulse comes, which the sector pulses alone
do not tell, how many rounds the job still has to run and when a decoder is
free after the pass. An earlier version kept a job in its last period out of
the bank when the cycles since the last pulse, plus the length of the last
whole pass, plus 256 cycles for a last load, exceeded the last period between
two pulses. That rule kept out a job that would have made its deadline when a
short period came before a full one, and it let a job take the bank when the
pass could not help it (two rounds still to run, or both decoders busy at the
end of the pass). It was dropped because the use case 4 stream does not need
it:

========================================================  ==========  ==========
Run (default build, ``make uc4 UC4_SNR=17.76``)            With rule   Without
========================================================  ==========  ==========
Reads OK / DECODE_FAIL (the model fails the same read)    63 / 1      63 / 1
Reads DEADLINE, OVERFLOW, ignored gates                   0           0
Global bank load                                          79.8%       79.8%
Decoder 0 / decoder 1 load                                59.0% /     59.0% /
                                                          35.3%       35.3%
========================================================  ==========  ==========

The column with the rule gives the figures that the same target measured
before the rule was dropped. The engine loads of ``make engine-load`` come
from an event simulation that never had the rule, so they are unchanged.

The rule still helps when a pass takes about a sector period. In the unit
test with passes of 4,600 cycles (``unit/sched``, overload case), A's last
pass starts in its last period and is aborted, and B's pass that waits behind
its feed is aborted at B's deadline too, so both end DEADLINE where the rule
let B decode in its third round. A build with fewer global cores at full rate
would be in that region, because its passes are longer. Such builds are run
with spaced sector pulses (``top/sys_small_spaced``), where this does not
arise.

For example, take sectors A and B one sector period apart that both need
three global iterations, at full rate on the default build (measured in
``top/sys_hard_sector``: round 1,765 cycles, pass 2,489). A's second pass ends
before B's first round does, so A's second round starts at once on decoder 0
while B's first round runs on decoder 1. A's third pass and B's second pass
then follow each other on the bank, and both sectors load their third round
thousands of cycles before their deadline pulses.

A decoder grant sets that decoder's ``sched_ilv_ldpc_slot``,
``sched_ilv_ldpc_export`` and ``sched_ldpc_local_iters`` in the cycle after the
grant decision and pulses its ``sched_ldpc_start`` one cycle later. A bank grant sets the slot, target and
LLR scale and pulses the starts in the cycle after the decision.

Admission and slots
-------------------

The scheduler keeps a slot table with one owner for each of the four slots:

============  ===================================================  =========================
Owner         Held                                                 Job states
============  ===================================================  =========================
FREE          From release to the next receive start               none
RECEIVER      From ``seq_rx_start`` to ``ilv_sched_rx_done``       RX
HELD          Between engines                                      WAIT_DEC, WAIT_DET
DECODER       From a decoder grant to the end of the round,        DEC, LAST_LOAD
              or to the end of the load for a last round
PASS          From the bank grant to ``ilv_sched_gdet_done``       DET
              or the abort
============  ===================================================  =========================

The table is written from the same events that move the job records. Each
record computes its next state and, when its slot changes owner, names the
new owner, and each slot takes the owner from the one record whose slot it
is (a one-hot select, not a slot index computed inside the record loop). A
slot is released at the points given under Jobs. Admission reads the table,
and the checker compares it with the owners that the records give in every
cycle.

``sched_seq_admit`` is high when a slot is free, a job record is free, and
the free result buffers outnumber the reads in flight. A read is in flight
from its receive start until it binds a result buffer or its status is known
without one. ``sched_seq_slot`` names the lowest free slot. Both are
registered, so they reflect the state of the cycle before. The sequencer
takes no admission in the cycle of its own start pulse, and the admission
registered in that cycle is low, so one free slot is never given out twice.

At ``seq_rx_start`` the slot is given to the receiver. ``sched_ilv_rx_start``
and ``sched_ilv_rx_slot`` are ``seq_rx_start`` and the command's slot passed
through in the same cycle, as the interleave buffer requires.
Receptions end in the order they started. The framer's decisions
(``sync_sched_done``) and the buffer's receive ends (``ilv_sched_rx_done``)
are matched to the oldest open reception without a decision and the oldest
open reception, respectively. ``rx_seq_busy`` is high while any reception is
open.

The erased-sample count of a sector is the number of set ``fe_eq_erasure``
flags in the 4,724 front-end words of its read record, the words with
``fe_eq_valid`` from the one that ``fe_eq_first`` marks after its receive
start. These are the words that the interleave buffer writes into the slot.
A start comes before its mark, and words of the previous gate can still
arrive between the two, so the count of the previous record goes on to its
last word while the new job waits for its mark.

Deadline
--------

A job's deadline is the ``D``-th sector pulse after the sector's own pulse,
``D`` being the profile's deadline field (0 is taken as 4). The own pulse is
the last pulse before ``seq_rx_start``, which also holds for a REDECODE,
whose start follows its pulse by two cycles. The record is loaded with ``D``
at ``seq_rx_start`` and counts down at every pulse after it, a pulse in the
cycle of ``seq_rx_start`` included. The pulse that brings the count to 0 is
the deadline. The job records take ``sector_pulse`` through an input
register, because the port arrives late in its cycle, so they act on a pulse
one cycle after the port samples it. At that pulse:

==========================  =========================================================
State                       Action
==========================  =========================================================
WAIT_DEC, WAIT_DET          Slot freed, DEADLINE
DEC, LAST_LOAD              ``sched_ldpc_abort`` of its decoder, slot freed, DEADLINE
DET                         ``sched_ilv_gdet_abort``, slot freed, DEADLINE
RX                          Marked expired, completes DEADLINE at its receive end
LAST, HARD, CHECK, CPL      Nothing, the job no longer holds a slot
==========================  =========================================================

The slot is free two cycles after the port samples the pulse. The sequencer
judges a read gate in the cycle after the port samples it high, and the gate
of the next sector comes at least one cycle after its pulse, so the slot is
free before any read gate can be judged. A job
whose round ends with ``ldpc_sched_done`` in the pulse cycle is not aborted
(the decoder is already idle) but still gets DEADLINE if it held its slot.
The same holds for a pass that ends in the pulse cycle.

A decoder drains an aborted round within ``T_L + 9`` cycles. The scheduler
waits for that decoder's ``ldpc_sched_busy`` to fall (at least two cycles
after the abort) before it grants it again, and holds its
``sched_ilv_ldpc_slot`` until then. An abort on one decoder does not touch the
other.

The global bank has no flush. An aborted pass is finished by the interleave
buffer, which stops touching the slot in the cycle after
``sched_ilv_gdet_abort`` and feeds the bank the rest of the sector with
zero samples, set erasure flags and zero a-priori values, and drains the
bank's output, so the bank's beat count stays in step. The bank counts as
busy until ``ilv_sched_gdet_done``, and only then can it be granted again.

Result buffers and output checks
--------------------------------

There are six result buffers of 86 words of 384 bits. Word ``w`` holds
payload bits ``384w`` to ``384w + 383`` (circulants ``2w`` and ``2w + 1``),
and the bits of circulant 171 are written as zeros. Each buffer is its own
``kr_ram_1rw``, so the hard-decision writers, the checker and the output
reader never meet on a port.

Each decoder has its own hard-decision writer, and both can write in the same
cycle, each into its own buffer. A buffer is bound to a job at the job's first
hard-decision beat: decoder 0 takes the lowest free buffer and decoder 1 the
highest. The admission rule keeps a free buffer for every read in flight, and
a decoder that binds holds a read in flight, so two bindings in one cycle
find at least two free buffers and never meet. ``sched_ldpc_hd_ready`` of
both decoders is therefore always high, and no beat is lost. At
``DEC_CPC = 1`` an even circulant is held until its odd neighbour arrives, and
circulant 170 is written with zeros in the upper half.

When the round's done arrives, the buffer goes to the checker, one buffer at a
time, lowest index first. The checker reads the payload in 257 pieces of 128
bits (three per word), descrambles them with the LFSR started at the command's
seed (``kr_pkg::lfsr_step``, bit ``j`` of the payload against output bit
``j``), runs the zlib CRC-32 over pieces 0 to 255 and compares the first 64
bits of piece 256 with the CRC and with ``LBA[31:0]``. The status is:

================================  ============
Result                            Status
================================  ============
CRC and tag match                 OK
CRC differs                       CRC_FAIL
CRC matches, tag differs          TAG_MISMATCH
================================  ============

A check takes 262 cycles from its start to its status, one piece per cycle.

A buffer with status OK stays bound after its completion is taken. At
``seq_sched_data_req`` with that buffer, the output reader sends the 256 data
beats, descrambled again from the seed (the buffer keeps the raw hard
decisions), with ``sched_seq_data_last`` on beat 256, and the buffer is free in
the cycle after the last beat is taken. A buffer whose check failed is freed
when its completion is taken, because the sequencer never asks for its data.
The sequencer drains the data of an OK read of an old epoch all the same, so
the scheduler does not look at ``seq_sched_epoch``.

Completions
-----------

Every admitted read produces exactly one completion on ``sched_seq_cpl``
(valid/ready). The records in CPL are offered one at a time, lowest record
first, from a register. Completions need not come out in command order,
because the sequencer files them by tag.

==================  ============================================================
Field               Value
==================  ============================================================
``tag``             Queue entry of the command
``status``          OK, CRC_FAIL, TAG_MISMATCH, DECODE_FAIL, SYNC_LOST or DEADLINE
``global_iters``    Rounds completed (0 to 3)
``local_iters``     Sum of the iterations of the completed rounds (0 to 12)
``mark``            Mark that framed the sector, ``MARK_NONE`` for SYNC_LOST
``erasures``        Erased samples in the sector
``rbuf``            Result buffer, meaningful for OK only
==================  ============================================================

A job that expires during reception reports the mark and erasures it has.

Interfaces
----------

Interleave buffer
~~~~~~~~~~~~~~~~~

The contract is the one of the interleave buffer specification (section
Scheduler contract), with one addition. ``sched_ilv_ldpc_export[d]`` is high
while the round running on decoder ``d`` may write extrinsic into
``sched_ilv_ldpc_slot[d]`` and low for a last round, whose slot has already
been given away when its extrinsic would come. The buffer writes an export
beat only while it is high. It is set with ``sched_ilv_ldpc_slot[d]`` and held
until that decoder's next grant. The two decoders are never given one slot at
the same time, and neither is given the slot of a running pass.

The global bank engine keeps up to two passes in flight, one job in each of
the buffer's two pass contexts, which it uses in turn. It grants the bank
whenever the context next in turn is free and ``ilv_sched_gdet_ready`` is
high, except in the cycle after a start, when the buffer's ready has not
yet fallen. So the next pass starts as soon as the buffer has fed the last
one's record to the bank, and its pick is made then, in deadline order,
among the jobs waiting at that time. Each pass's abort goes to its own
context, and its done bit ends its job's pass.

``sched_gdet_target`` and ``sched_gdet_llr_scale`` are set at a start and
hold the job's values until the next start. The bank samples them with the
pass's first beat, which the interleave buffer marks with
``ilv_gdet_start``, and the next start can only come after that beat.

Decoder
~~~~~~~

The round protocol is the one of the decoder specification (section Round),
once for each of the two instances. The scheduler starts a round on a decoder
only while its own view of that decoder is idle, and watches its
``ldpc_ilv_load_req`` to see the end of the load.

Ports
-----

Every decoder port has a leading dimension of ``DECODERS`` (2), one entry for
each decoder, given below as ``2 x``.

==========================  ===  ==================  ==============================================
Port                        Dir  Width               Description
==========================  ===  ==================  ==============================================
``sector_pulse``            in   1                   Servo sector pulse
``sched_seq_admit``         out  1                   A read can be admitted
``sched_seq_slot``          out  2                   Slot for the next read
``seq_rx_start``            in   1                   Read or replay starts, with the fields below
``seq_rx_cmd``              in   ``rx_cmd_t``        Tag, slot, LBA, seed
``seq_rx_profile``          in   ``profile_t``       Zone profile copy
``rx_seq_busy``             out  1                   A reception is open
``sched_seq_cpl_valid``     out  1                   Completion valid
``seq_sched_cpl_ready``     in   1                   Completion taken
``sched_seq_cpl``           out  ``rd_cpl_t``        Completion
``seq_sched_data_req``      in   1                   Pulse, send the data of ``seq_sched_data_rbuf``
``sched_seq_data_valid``    out  1                   Data beat valid
``seq_sched_data_ready``    in   1                   Data beat taken
``sched_seq_data``          out  128                 Data beat
``sched_seq_data_last``     out  1                   Beat 256
``seq_sched_epoch``         in   2                   Unused
``fe_eq_valid``             in   1                   Front-end word valid
``fe_eq_first``             in   1                   First word of the newest start's record
``fe_eq_erasure``           in   8                   Erasure flags of the word
``sync_sched_done``         in   1                   Framing of the oldest undecided reception
``sync_sched_mark``         in   ``mark_e``          Mark used
``ilv_sched_rx_done``       in   1                   Oldest open reception has ended
``sched_ilv_rx_start``      out  1                   Reception opens
``sched_ilv_rx_slot``       out  2                   Its slot
``sched_ilv_gdet_start``    out  1                   Global pass starts
``sched_ilv_gdet_slot``     out  2                   Its slot
``ilv_sched_gdet_ready``    in   1                   A global pass may start
``sched_ilv_gdet_abort``    out  2                   Pass of each context gives up its slot
``ilv_sched_gdet_done``     in   2                   Pass of each context has ended
``sched_ilv_ldpc_slot``     out  2 x 2               Slot of each decoder's round
``sched_ilv_ldpc_export``   out  2 x 1               The round may export into its slot
``sched_gdet_target``       out  5 x 8               Target of the pass
``sched_gdet_llr_scale``    out  8                   LLR scale of the pass
``sched_ldpc_start``        out  2 x 1               Round starts
``sched_ldpc_local_iters``  out  2 x 3               Iteration limit of the round
``sched_ldpc_abort``        out  2 x 1               Round aborted
``ldpc_sched_busy``         in   2 x 1               Decoder busy
``ldpc_ilv_load_req``       in   2 x 1               Decoder load window
``ldpc_sched_done``         in   2 x 1               Round ended
``ldpc_sched_converged``    in   2 x 1               Round converged
``ldpc_sched_iters``        in   2 x 3               Iterations of the round
``ldpc_sched_hd_valid``     in   2 x 1               Hard-decision beat valid
``ldpc_sched_hd_circ``      in   2 x 8               Beat index
``ldpc_sched_hd``           in   2 x DEC_CPC x 192   Hard decisions
``sched_ldpc_hd_ready``     out  2 x 1               Always high out of reset
==========================  ===  ==================  ==============================================

Budget
------

The figures below were read from the checker's trace (``+sched_trace``) in
``top/sys_hard_sector`` on the default build (24 global cores, two circulants
per cycle), for its hard sector, which fails every round and finds its
engines free. Cycles count from the job's receive start, which follows its
sector pulse by 3 cycles. The architecture's budget (about 13,300 cycles from
the gate to the load of round 3) is given where it has a figure.

=====================================================  ==========  ============
Step (one hard sector, engines free, full rate)        Measured    Budget
=====================================================  ==========  ============
Reception ends                                         5,249
Round 1 fails (1,767 cycles)                           7,017
Pass 2 ends (2,490 cycles)                             9,508
Round 2 fails                                          11,276
Pass 3 ends                                            13,766
Load of round 3 ends, slot free                        13,870      13,300
Round 3 ends                                           15,534
Deadline pulse (fourth after its own)                  18,942      18,944
=====================================================  ==========  ============

A hard sector with free engines loads its third round 5,072 cycles before its
deadline pulse. A pass takes 2,490 cycles against the architecture's 2,150,
which is where most of the 570 cycles over the budget come from. The glue
between the engines is 1 to 3 cycles per hand-over.

On the smallest build (``DET_CORES`` 6, ``GLOBAL_CORES`` 6, ``DEC_CPC`` 1) the
same chain is too long for full rate, so its test ``top/sys_small_spaced``
spaces the sector pulses by 10,000 cycles. Its sector that converges only in
round 3 completes 34,328 cycles after its gate, before its deadline pulse at
40,000 cycles after its own pulse.

Engine loads
------------

The system tests count the busy cycles of each engine from the first read
gate to the last cycle in which any engine was busy, and print each load (busy
cycles over that window) with their table. A decoder is busy while its
``ldpc_sched_busy`` is high, and the bank while at least one pass is in
flight, from a grant to the done bit of that pass. Because the lowest idle decoder takes the next job,
decoder 0 carries more rounds than decoder 1, and the sum of the two is the
figure to compare with one decoder's capacity.

=================================================  ======  ==========  ==========  ===========
Run (default build, full rate)                     SNR dB  Decoder 0   Decoder 1   Global bank
=================================================  ======  ==========  ==========  ===========
``top/sys_full_rate``, 8 reads                     17.76   50.0%       24.9%       66.8%
``make uc4 UC4_SNR=17.76``, 64 reads               17.76   59.0%       35.3%       79.8%
``top/sys_full_rate``, 8 reads                     17.92   36.5%       28.0%       49.3%
``make uc4 UC4_SNR=17.92``, 64 reads at +0.2%      17.92   37.8%       35.5%       55.6%
``make uc4 UC4_SNR=17.92 UC4_SEED=1``, at -0.2%    17.92   37.5%       35.9%       54.9%
=================================================  ======  ==========  ==========  ===========

The 17.76 dB rows come from the 1% point of the model's earlier check scale,
where ``make uc4`` ran with the zone frequency known, and the 17.92 dB rows
from the current one, where it starts from reset with the plant at the
offset limit. The architecture allows each engine at most 85% on the
64-read stream, and all three meet it in every run (at 17.76 dB the decoders
had 94.2% of one decoder's cycles between the two). A pass on its own still takes 2,490 cycles instead of about 2,150,
but back to back the passes overlap, and in ``top/sys_full_rate`` (with
``+sched_trace``) consecutive passes end 1,800 to 1,802 cycles apart, close
to the bank's 1,771 cycles a record. In the 64-read run at 17.76 dB no read
was refused with OVERFLOW, no read ended DEADLINE, and completions came out in
order. The one read that failed (DECODE_FAIL after three iterations) fails in
the model too. The two runs at 17.92 dB had no OVERFLOW, DEADLINE or ignored
gate either, and their completions came out in order. Their only block
failures are lock losses of the first reads after reset (read 0 at +0.2%,
reads 0 to 3 at -0.2%). The block and the model still differ in the iteration count of
some reads, in both directions.

Assertions
----------

The checker bound to ``kr_sched`` asserts:

* the slot table equals the owner that the job records give, and a slot is
  held by at most one record;
* a receive start takes a free record and a slot that the table has free;
* a round starts, and a load reads, only on a slot that the table gives a
  decoder and that the decoder's own job holds, and each running pass only
  on a slot that the table gives the pass, which is its job's slot;
* the two decoders never run the same job, never work on one slot, and a
  decoder on its slot never shares it with either running pass;
* two passes in flight belong to two jobs on two slots, and a pass starts
  for the slot of the job that its context holds;
* a receive start happens only while the free result buffers outnumber the
  reads in flight, and the reads in flight never outnumber the free buffers;
* a result buffer is bound to at most one job, a bound buffer is never free,
  and a buffer between fill and check names a job that names it back;
* the two hard-decision writers, the checker and the output reader each work
  only on a buffer in their own state and never two of them on the same
  buffer, and two bindings in one cycle take two buffers;
* data is asked only of a buffer that holds an OK sector;
* the engines are started only when idle, and a last round never exports;
* every record that leaves its last state does so through exactly one
  completion, and the completion and data streams hold while stalled;
* ``fe_eq_first`` comes with ``fe_eq_valid``, and the erasure count ends
  exactly on the 4,724th word from the mark, for the job of the start
  that the mark follows.

The slot, binding and buffer-budget properties are also written as single
clocked expressions (the ``f_`` assertions) for a proof. With the plusarg
``+sched_trace`` the checker logs every receive start, round and pass event
and job state change, and at every sector pulse the jobs with their state,
pulses left and slot, the slot table and the result buffers.

Unit test
---------

The unit tests ``sched``, ``sched_s2``, ``sched_cpc1``, ``sched_spacing`` and
``sched_bank`` (testbench ``tb_kr_sched``) drive the scheduler with stand-ins
for the sequencer, the receive path, the two decoders and the global bank. Each decoder stand-in
converges in a programmed round and sends the scrambled payload as hard
decisions, and the bank runs passes of programmed length to their end. The
bank stand-in is fed for the first 80% of a pass and is ready for the next
pass after that, on the other context, so two passes can be in flight. The
testbench checks every completion (status, iteration counts, mark, erasures)
and every data beat against the payload. From the stand-ins' own events it
also knows which jobs wait for a decoder or for the bank, and it checks that
every engine goes to the waiting job with the nearest deadline pulse (the
older on a tie) and that no engine stays idle while a job waits for it. It
covers:

* good sectors, a corrupted CRC, a wrong tag, a lost sector and a sector
  framed on SM2 with many erasures, at full rate;
* in every run, records of 4,724 words from a mark 11 to 22 cycles after
  the start, so that at full rate the next start can come before a record
  ends, and random words with many erasures outside the records, with
  every completion's erasure count checked;
* two hard sectors with passes of about a sector period, expecting the bank
  order A, B, A, B and both sectors to end DEADLINE;
* a deadline abort of a global pass while the next sectors stream, a
  deadline abort of a decoder round, and a sector that fails all three
  rounds, with the slot checked free two cycles after its last load;
* admission with completions held, expecting the seventh read to be refused
  when six result buffers are bound;
* a job whose pass ends after its third pulse, expecting a later job that
  waits for the bank to get it as soon as that pass's feed ends, and the
  first job's second pass to be aborted at its deadline (bank order A, B, A);
* two long rounds on the two decoders at once, while a later job with a
  nearer deadline overtakes an earlier one in the wait for a decoder and
  starts only when a round has ended;
* hard decisions of both decoders in the same cycles, with two buffers bound
  in one cycle;
* a deadline abort on each decoder, and exports on each decoder;
* a long pass of one job while two later jobs wait for the bank, expecting
  the one with the nearer deadline to start as soon as the first pass's feed
  ends and before that pass ends (bank order A, C, B).

The run must see two passes in flight for at least one cycle. The same run
at ``DEC_CPC = 1`` is ``sched_cpc1``, where each decoder stand-in sends one
circulant a beat.

``sched_bank`` takes the global bank in a job's last period, with passes of
2,490 cycles and rounds of 1,765 as at the top level:

* uneven spacing: after a whole pass of H, the pulse periods run 6,000 and
  then 2,000 cycles. A's pass starts in its short last period and is aborted
  in mid-feed. B's last period is a full one, and its pass, started as soon
  as A's feed ends, must lead to a decoded sector (the dropped rule kept B
  out and B ended DEADLINE);
* a job C two rounds from its end in its last period takes the bank, and D,
  one pulse behind, must still get its pass at the end of C's feed and
  decode;
* E's pass ends in its last period while both decoders run long rounds, one
  of which started during the pass. E ends DEADLINE waiting for a decoder,
  and the two rounds decode.

Each case checks the deadline-order picks, the aborts at every deadline pulse
and every completion, as above.

Synthesis
---------

The unit has its own file list and constraints (``syn/kr_sched.f``,
``syn/kr_sched.sdc``: ``clk_ch`` at 2,046 ps, 40% of the cycle outside every
port). Synthesized alone at the slow corner with

.. code-block:: text

   make synth TOP=kr_sched RTL_LIST=syn/kr_sched.f SYN_SDC=syn/kr_sched.sdc BUILD=build/syn_sched

it meets ``clk_ch`` with a worst setup slack of 341.3 ps and no timing
exception (33,159 cells, 6,964 registers, 17,285 um²). The worst path runs
from a job's pulses-left count through the deadline-order pick and the
record's next state into the slot table. Before the last-period rule of the
bank was dropped, the same run gave 192.4 ps. The same unit with the slot table
written through a slot index inside the record loop, as before, missed by
66.8 ps in this setup.
