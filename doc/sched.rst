Iteration scheduler and output
==============================

The scheduler ``kr_sched`` turns every admitted read into a job, runs the
job's global iterations on the decoder and the global detector bank, and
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
for the decoder. A round that fails (and is not the last) exports the decoder
extrinsic into the slot, and the next pass is a global-bank pass over that
slot. The limits come from the profile's DECODE word: ``G`` global iterations
(1 to 3, 0 means 3) and ``K`` local iterations per round (1 to 4, 0 means 4,
passed to the decoder as it stands). Round ``n`` is the last round when
``n = G``.

===========  ================================================  =====
State        Meaning                                           Slot
===========  ================================================  =====
RX           Reception open, the receiver owns the slot        held
WAIT_DEC     Waiting for the decoder                           held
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

The decoder and the global bank are each granted to one job at a time, and a
running round or pass is never preempted by another job. Jobs are ordered by
deadline: the job with fewer sector pulses left to its deadline comes first,
and among equal counts the older job (earlier receive start) comes first.

* The decoder is granted to the first job in WAIT_DEC when the decoder is idle
  and has finished draining any aborted round.
* The global bank is granted when no pass is running to the first job among
  those that wait for it (WAIT_DET) and those that reserve it, and only if
  that first job is waiting. A job reserves the bank while its round runs in
  DEC and while it waits in WAIT_DEC for a round that is not its last, because
  either round will need the bank if it fails. Jobs in LAST_LOAD and LAST
  never need the bank again and do not reserve it, and neither does a job
  whose next sector pulse is its deadline.
* No grant is made in a cycle in which ``sector_pulse`` is high, so a grant
  and a deadline abort never act on one job in the same cycle.

For example, take sectors A and B (B the later) that both fail their first
round. A's global pass ends while B's first round still holds the decoder, so
A waits in WAIT_DEC and B's round ends with B in WAIT_DET and the bank idle.
B does not get it, because A is earlier and reserves it, first while it waits
for the decoder and then while its second round runs. If A fails again, A
takes the bank first, and if A converges, B takes it.

Reserving the bank only for running rounds, as the block design states it,
leaves a gap. Whenever the earlier job waits for the decoder between its pass
and its next round (here for 136 cycles, and at least for the cycle in which
the grant is made), the later job takes the bank. We therefore count a job
that waits for a round other than its last as reserving.

A job at its last pulse cannot use the bank in time at full rate, because a
round and a pass after it (about 1,765 and 4,878 cycles) never fit in one
sector period of 4,736 cycles. If it reserved the bank, a later job that
could still be saved would wait for nothing. Before this exception, a sector
of the 64-read case of ``make uc4`` lost its second iteration that way: the
earlier job waited 1,413 cycles for the decoder and then converged, while
the later job's pass was held back 2,337 cycles and its second round was
aborted at its deadline. Reserving by pulses left keeps the rule exact at
full rate. With sectors
further apart the rule gives up some protection at the last pulse, when the
engines are less busy.

A decoder grant sets ``sched_ilv_ldpc_slot``, ``sched_ilv_ldpc_export`` and
``sched_ldpc_local_iters`` in the cycle after the grant decision and pulses
``sched_ldpc_start`` one cycle later. A bank grant sets the slot, target and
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
DECODER       From the decoder grant to the end of the round,      DEC, LAST_LOAD
              or to the end of the load for a last round
PASS          From the bank grant to ``ilv_sched_gdet_done``       DET
              or the abort
============  ===================================================  =========================

The table is updated by the same events that move the job records, and a
slot is released at the points given under Jobs. Admission reads the table.

``sched_seq_admit`` is high when a slot is free, a job record is free, and
the free result buffers outnumber the reads in flight. A read is in flight
from its receive start until it binds a result buffer or its status is known
without one. ``sched_seq_slot`` names the lowest free slot. Both are
registered, so they reflect the state of the cycle before. The sequencer
starts at most one read or replay every 24 cycles, so one free slot is never
given out twice.

At ``seq_rx_start`` the slot is given to the receiver. ``sched_ilv_rx_start``
and ``sched_ilv_rx_slot`` are ``seq_rx_start`` and the command's slot passed
through in the same cycle, as the interleave buffer requires.
Receptions end in the order they started. The framer's decisions
(``sync_sched_done``) and the buffer's receive ends (``ilv_sched_rx_done``)
are matched to the oldest open reception without a decision and the oldest
open reception, respectively. ``rx_seq_busy`` is high while any reception is
open.

The erased-sample count of a sector is the number of set ``fe_eq_erasure``
flags in the 4,724 front-end words of its read record, with ``fe_eq_valid``
from the cycle after its receive start, the same words that the interleave
buffer writes into the slot.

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
DEC, LAST_LOAD              ``sched_ldpc_abort``, slot freed, DEADLINE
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

The decoder drains an aborted round within ``T_L + 9`` cycles. The scheduler
waits for ``ldpc_sched_busy`` to fall (at least two cycles after the abort)
before it grants the decoder again, and holds ``sched_ilv_ldpc_slot`` until
then.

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
``kr_ram_1rw``, so the hard-decision writer, the checker and the output reader
never meet on a port.

A buffer is bound to a job at the job's first hard-decision beat, the lowest
free buffer being taken. The admission rule guarantees that one is free, so
``sched_ldpc_hd_ready`` is always high. At ``DEC_CPC = 1`` an even circulant
is held until its odd neighbour arrives, and circulant 170 is written with
zeros in the upper half.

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
Scheduler contract), with one addition. ``sched_ilv_ldpc_export`` is high
while the running round may write extrinsic into ``sched_ilv_ldpc_slot`` and
low for a last round, whose slot has already been given away when its
extrinsic would come. The buffer writes an export beat only while it is high.
It is set with ``sched_ilv_ldpc_slot`` and held until the next grant.

``sched_ilv_gdet_start`` and ``sched_gdet_start`` pulse together, and
``sched_gdet_target`` and ``sched_gdet_llr_scale`` hold the job's values from
then until ``ilv_sched_gdet_done``. The bank samples them with the pass's
first beat, which the interleave buffer marks with ``ilv_gdet_start``.

Decoder
~~~~~~~

The round protocol is the one of the decoder specification (section Round).
The scheduler starts a round only while its own view of the decoder is idle,
and watches ``ldpc_ilv_load_req`` to see the end of the load.

Ports
-----

Ports that the unit boundary did not have before are marked new.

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
``fe_eq_valid``             in   1                   New. Front-end word valid
``fe_eq_erasure``           in   8                   New. Erasure flags of the word
``sync_sched_done``         in   1                   Framing of the oldest undecided reception
``sync_sched_mark``         in   ``mark_e``          Mark used
``ilv_sched_rx_done``       in   1                   Oldest open reception has ended
``sched_ilv_rx_start``      out  1                   Reception opens
``sched_ilv_rx_slot``       out  2                   Its slot
``sched_ilv_gdet_start``    out  1                   Global pass starts
``sched_ilv_gdet_slot``     out  2                   Its slot
``sched_ilv_gdet_abort``    out  1                   New. Running pass gives up its slot
``ilv_sched_gdet_done``     in   1                   Global pass has ended
``sched_ilv_ldpc_slot``     out  2                   Slot of the decoder's round
``sched_ilv_ldpc_export``   out  1                   New. The round may export into its slot
``sched_gdet_start``        out  1                   Pulse with ``sched_ilv_gdet_start``
``sched_gdet_target``       out  5 x 8               Target of the pass
``sched_gdet_llr_scale``    out  8                   LLR scale of the pass
``sched_ldpc_start``        out  1                   Round starts
``sched_ldpc_local_iters``  out  3                   Iteration limit of the round
``sched_ldpc_abort``        out  1                   Round aborted
``ldpc_sched_busy``         in   1                   Decoder busy
``ldpc_ilv_load_req``       in   1                   New. Decoder load window
``ldpc_sched_done``         in   1                   Round ended
``ldpc_sched_converged``    in   1                   Round converged
``ldpc_sched_iters``        in   3                   Iterations of the round
``ldpc_sched_hd_valid``     in   1                   Hard-decision beat valid
``ldpc_sched_hd_circ``      in   8                   Beat index
``ldpc_sched_hd``           in   DEC_CPC x 192       Hard decisions
``sched_ldpc_hd_ready``     out  1                   Always high out of reset
==========================  ===  ==================  ==============================================

Budget
------

The figures below were read from the checker's trace (``+sched_trace``) at
10 cores and two circulants per cycle, for the late sector of
``top/sys_late_converge`` (a sector that fails its first two rounds, with idle
engines) and for the 64 reads of the ``make uc4`` case at 18.7 dB. Cycles
count from the job's receive start, which follows its sector pulse by 4
cycles. The architecture's budget is given beside them.

=====================================================  ==========  ============
Step (one hard sector, engines free, full rate)        Measured    Budget
=====================================================  ==========  ============
Reception ends                                         5,282       5,425
Round 1 fails (1,765 cycles)                           7,049       7,188
Pass 2 ends (4,878 cycles)                             11,929      11,788
Round 2 fails                                          13,697      13,551
Pass 3 ends                                            18,577      18,151
Load of round 3 ends, slot free                        18,682      18,249
Deadline pulse (fourth after its own)                  18,940      18,940
=====================================================  ==========  ============

A hard sector with idle engines gets its three global iterations at full
rate with 258 cycles to spare, and its deadline catches it in round 3, which
it keeps. A pass takes 4,878 cycles against the budget's 4,600: the bank
takes its input in 4,107 cycles, returns its last LLR 574 cycles later, and
the interleave buffer drains the last group in 197. Receptions end 5,281 to
5,418 cycles after their start, and a failed round matches the budget. The
glue between the engines is 2 or 3 cycles per hand-over. With two cycles per
transposer word, as first built, a pass took 5,268 cycles and the third pass
ended 612 cycles after the deadline pulse.

With the budget's figures, the reservation costs the later sector the bank's
idle time while the earlier sector waits for its round and runs it, at most one failed round
(1,763 cycles) plus the wait for the decoder. Take A and B one sector apart,
both hard (the bring-up testbench runs this case). A's first pass ends at
11,788 and B's first round at 11,924, from when A's second round runs to
13,687. A fails again, takes the bank until 18,287 and ends its third load at
18,385, before its deadline pulse at 18,936 after its gate. B's first pass runs
from 18,287 to 22,887, and its deadline pulse at 23,672 stops its second round,
so B completes DEADLINE after one global iteration. Without the rule B takes
the bank at 11,924, A's third pass starts at 16,524 and is stopped by A's
deadline, and B's third pass cannot start before that pass ends at 21,124, so
both sectors miss. Two hard sectors in a row therefore cost the second one
its later iterations, as the architecture's budget expects, and the rule keeps
the first one whole.

Assertions
----------

The checker bound to ``kr_sched`` asserts:

* the slot table equals the owner that the job records give, and a slot is
  held by at most one record;
* a receive start takes a free record and a slot that the table has free;
* a round starts, and a load reads, only on a slot the table gives the
  decoder, and a running pass only on a slot it gives the pass;
* a receive start happens only while the free result buffers outnumber the
  reads in flight, and the reads in flight never outnumber the free buffers;
* a result buffer is bound to at most one job, a bound buffer is never free,
  and a buffer between fill and check names a job that names it back;
* the hard-decision writer, the checker and the output reader each work only
  on a buffer in their own state and never two of them on the same buffer;
* data is asked only of a buffer that holds an OK sector;
* the engines are started only when idle, and a last round never exports;
* every record that leaves its last state does so through exactly one
  completion, and the completion and data streams hold while stalled.

The slot, binding and buffer-budget properties are also written as single
clocked expressions (the ``f_`` assertions) for a proof. With the plusarg
``+sched_trace`` the checker logs every receive start, round and pass event
and job state change, and at every sector pulse the jobs with their state,
pulses left and slot, the slot table and the result buffers.

Bring-up test
-------------

The unit test ``sched`` (testbench ``tb_kr_sched``) drives the scheduler with
stand-ins for the sequencer, the receive path, the decoder and the global
bank. Its decoder converges in a programmed round and sends the scrambled
payload as hard decisions, and its bank runs passes of programmed length to
their end. It checks every completion (status, iteration counts, mark,
erasures) and every data beat against the payload, and it covers:

* good sectors, a corrupted CRC, a wrong tag, a lost sector and a sector
  framed on SM2 with many erasures, at full rate;
* the reservation case above, expecting the bank order A, A, B;
* a deadline abort of a global pass while the next sectors stream, a
  deadline abort of a decoder round, and a sector that fails all three
  rounds, with the slot checked free two cycles after its last load;
* admission with completions held, expecting the seventh read to be refused
  when six result buffers are bound;
* a job whose pass ends after its third pulse, expecting a later job that
  waits for the bank to get it at once (bank order A, B).

It runs at ``DEC_CPC = 2`` only.
