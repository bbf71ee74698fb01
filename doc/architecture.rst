Block design
============

Krafla-RDC is split into eleven units, each a directory under ``rtl/`` with
its own file list. Everything that touches media timing runs on ``clk_ch``,
including the register file, so only the host interface crosses clocks. Unit
boundaries carry valid/ready streams, except the real-time paths (ADC to the
receiving slot, formatter to NRZ), which never stall.

=========================  ============  ==================================================  ==============
Unit                       Top module    Job                                                 State
=========================  ============  ==================================================  ==============
Host interface             ``kr_hif``    APB4 slave, stream ports, asynchronous FIFOs,       built
                                         reset qualification, interrupt
Sequencer and registers    ``kr_seq``    Register file, zone profiles, command parser,       built
                                         descriptor and completion queue, seeds, gates,
                                         halt
Write formatter            ``kr_wrf``    CRC, tag, scrambler, encoder, interleave, framing,  built
                                         precompensation
Front-end conditioning     ``kr_fe``     Baseline, AGC, asperity detector, 8-way FIR         built
Timing recovery            ``kr_tr``     Zero-phase start, Mueller-Muller loop, PI code      built, misses a target
Sync-mark framer           ``kr_sync``   Dual mark search, framing delay line                built
Detector bank (x2)         ``kr_det``    Max-log-MAP cores, inline instance (``DET_CORES``,  built
                                         16 lanes) and global instance (``GLOBAL_CORES``,
                                         24 lanes)
Interleave buffer          ``kr_ilv``    Four slots, transposers, erasure injection, one     built
                                         load and export port per decoder
LDPC decoder (x2)          ``kr_ldpc``   Layered normalized min-sum, extrinsic export, two   built
                                         instances, each with its own memories and slot
Scheduler and output       ``kr_sched``  Jobs, deadlines, grants of both decoders and the    built
                                         global bank, result buffers, CRC and tag
Adaptation and statistics  ``kr_adapt``  LMS of taps and target, capture and replay,         built
                                         error and LLR histograms
=========================  ============  ==================================================  ==============

Every unit has passed its own testbench. A sector written through the block
and played back by the testbench's plant at 30 dB reads back correctly at the
top level. Timing recovery still loses lock at the frequency-offset limit and
with transition jitter.

Shared definitions live in two packages. ``kr_pkg`` holds widths, the sector
layout, the host formats, the register map and the seed and scrambler
functions. ``kr_code_pkg`` is generated and holds the base matrix, the
interleave skew table and the two sync marks. RAMs, synchronizers, the
asynchronous FIFO and the clock gate sit behind wrappers in ``rtl/common``.
A two-port RAM (``kr_ram_1r1w``) can take its addresses a cycle ahead of its
enables (``EARLY_ADDR``) and register them itself. Synthesis builds a RAM
deeper than one register file of the kit (32 or 64 words) from several banks
of macros, and with early addresses it keeps one copy of the address per
bank, so no flop drives the address pins of every macro. The decoder's
posterior and sign RAMs and the interleave buffer's erasure maps use it.
The clock gate, ``kr_clock_gate``, is latch based: ``enable`` or
``test_enable`` is latched while ``clk`` is low, and ``clk_gated`` is ``clk``
AND the latch.

Host interface
--------------

The host interface owns both clock crossings and the reset rules of the
interface specification. Commands and write data reach the channel through a
128-bit asynchronous FIFO, completions come back through a second one, and an
APB access to a channel register crosses as a request/acknowledge handshake
that keeps ``apb_pready`` low until the channel answers. Channel error events
cross as a second request/acknowledge handshake, which merges the events
raised while one is in flight.

We never let ``cmd_axis_tready`` fall asynchronously. The raw channel reset is
synchronized into ``clk_host`` first, the ports close from registers, and only
then is the channel logic allowed into reset (``ch_core_rst_n``). The external
master and the packet tracker therefore always agree on which beats were
taken. A low pulse of ``rst_ch_n`` of any length is remembered until the
channel logic has been in reset, so it is always a full channel reset. With
``clk_host`` stopped the host side cannot close its ports, so the channel
logic runs on and enters reset only once ``clk_host`` runs again.

The write driver outputs do not wait for the host side. Their reset
(``ch_port_rst_n``) is asserted by the raw reset at once, so NRZ stops at
once, and it is released on the same edge as ``ch_core_rst_n``. The
formatter may run on behind the port until the core reset comes, and the
held port keeps its bits off the write driver. The core reset therefore
always asserts inside the port reset, so its asynchronous clear never reaches
a formatter flop while an output flop that samples it is running.

Sequencer
---------

The sequencer owns the register file and the descriptor queue, which is also
the completion queue. An entry is taken when a descriptor is accepted and
freed when its completion has been sent, so completions come out in command
order and a full queue backpressures the command stream. Three pointers walk
the 16 entries: the next free entry, the next command to start and the oldest
command to complete.

Gates are matched against the next command to start. A gate that cannot start
it halts the queue, as the interface specification describes. We do this
because the controller counts sectors by gates, so after one ignored gate
every later command would otherwise be one sector off.

The seed is derived in two pipeline stages when a descriptor is accepted.
Zone profiles are copied into an active copy at each sector start. The write
copy holds the precompensation table, the read copy feeds the front end,
timing recovery, the detector banks and the scheduler.

Write formatter
---------------

The formatter takes a header (tag and seed) and 256 data beats per sector. It
computes the CRC, appends CRC and tag, scrambles, and stores the 171 payload
circulants in one of two codeword buffers. Each buffer is a pair of
single-port RAMs (even and odd circulants, 98 words of 192 bits), so the
encoder reads two circulants per cycle and adds their shifted copies into 24
row accumulators before it solves the dual diagonal. On the write gate the
sector is read in media order through the interleave, 8 bits per cycle, and
each bit gets its precompensation code. The next sector encodes into the other
buffer meanwhile.

Read path
---------

The read path follows the architecture plan: front end, timing recovery,
inline detector bank, framer, interleave buffer with four slots, decoder and
global detector bank under the scheduler, and adaptation. The rules below are
part of the specification of units not built yet, so that the tests can be
written against them.

Timing recovery never changes ``pi_code`` by more than 16 codes in one cycle.
A larger acquisition step is spread over consecutive cycles. The ADC word
clock follows the PI, so one code step moves one ``clk_ch`` edge by T/128
(2 ps), and 16 codes shorten a cycle by at most 33 ps. With the 0.2% frequency
offset the shortest channel cycle is therefore 2,046 ps, and the channel
domain is constrained to that period rather than to 2,083 ps.

A sector's deadline is the fourth sector pulse after its own sector pulse
(``DECODE.deadline`` in the zone profile, 4 by default). Counting from the
sector's own pulse keeps the time to the deadline the same for any sector
spacing. For a REDECODE the replay starts one cycle after a sector pulse, and
that pulse counts as the sector's own.

The global detector bank has ``GLOBAL_CORES`` cores (24 by default, 6 to 24)
and 24-lane streams, and there are two decoders, each with its own memories
and on its own slot. One bank of ten cores and one decoder could not carry a
full-rate stream at the 1% point, where nearly every sector needs its second
and third global iteration. The scheduler grants each decoder and the bank to
the waiting sector with the nearest deadline as soon as the engine is free,
one sector to an engine, and never preempts a running round or pass. A
sector in its last period asks for the bank like any other, because a rule
that kept it out by a predicted pass end changed nothing at full rate and
misjudged uneven pulse spacing. An earlier rule held the bank for an earlier
sector while its round ran. With a pass of half a sector period it only left
the bank idle, and at full rate it cost sectors their third iteration (see
the scheduler specification, section Grants).

A completion packet with data that is cut by a channel reset is closed by the
host interface with a beat that has ``tuser`` set, so the host never joins
two sectors.
