Interface specification
=======================

Krafla-RDC sits between the drive's analog front end and the disk controller.
The channel side runs on ``clk_ch`` (480 MHz, the ADC word clock) and moves
eight bits per cycle in each direction. The host side runs on ``clk_host``
(240 MHz) and carries the APB4 register port and two 128-bit AXI4-Stream
ports. This document gives everything that can be seen at the ports and
registers. The sector format and the codec are defined in the sector format
specification.

Parameters
----------

=============  =======  =======  =====================================
Parameter      Default  Range    Meaning
=============  =======  =======  =====================================
``LLR_W``      6        5 to 7   Channel LLR width in bits
``FIR_TAPS``   12       8 to 16  Equalizer taps in use
``DET_CORES``  10       6 to 12  Max-log-MAP cores per detector bank
``DEC_CPC``    2        1 or 2   Decoder circulants per cycle
=============  =======  =======  =====================================

Ports
-----

Lane 0 of every 8-lane port is the earliest bit or sample in time.

=====================  ===  ==========  =========  ==================================================
Port                   Dir  Width       Clock      Description
=====================  ===  ==========  =========  ==================================================
``clk_ch``             in   1                      Channel clock, 480 MHz, follows the PI phase
``rst_ch_n``           in   1           async      Channel reset, active low
``clk_host``           in   1                      Host clock, 240 MHz
``rst_host_n``         in   1           async      Host reset, active low
``adc_sample``         in   8 x 7       clk_ch     ADC samples, two's complement
``pi_code``            out  7           clk_ch     Phase interpolator code, one step is T/128
``write_nrz``          out  8           clk_ch     NRZ bits to the write driver, 1 is positive
``write_precomp``      out  8 x 3       clk_ch     Precompensation code per NRZ bit
``read_gate``          in   1           clk_ch     Servo read gate
``write_gate``         in   1           clk_ch     Servo write gate
``sector_pulse``       in   1           clk_ch     Servo sector pulse, one cycle wide
``apb_psel``           in   1           clk_host   APB4 select
``apb_penable``        in   1           clk_host   APB4 enable
``apb_pwrite``         in   1           clk_host   APB4 write
``apb_paddr``          in   12          clk_host   Byte address
``apb_pwdata``         in   32          clk_host   Write data
``apb_pstrb``          in   4           clk_host   Byte strobes
``apb_pprot``          in   3           clk_host   Ignored
``apb_prdata``         out  32          clk_host   Read data
``apb_pready``         out  1           clk_host   Ready
``apb_pslverr``        out  1           clk_host   Error
``cmd_axis_tdata``     in   128         clk_host   Command stream data
``cmd_axis_tvalid``    in   1           clk_host   Command stream valid
``cmd_axis_tready``    out  1           clk_host   Command stream ready
``cmd_axis_tlast``     in   1           clk_host   Last beat of a command packet
``cpl_axis_tdata``     out  128         clk_host   Completion stream data
``cpl_axis_tvalid``    out  1           clk_host   Completion stream valid
``cpl_axis_tready``    in   1           clk_host   Completion stream ready
``cpl_axis_tlast``     out  1           clk_host   Last beat of a completion packet
``cpl_axis_tuser``     out  1           clk_host   Set on the closing beat of a cut packet
``irq``                out  1           clk_host   Interrupt, active high, level
=====================  ===  ==========  =========  ==================================================

A larger ``pi_code`` samples later, by T/128 per code, and the code wraps
from 127 to 0 as one step. The phase interpolator has 6 cycles of latency: a
code that the interpolator samples at edge ``e`` moves the ADC word that it
launches at edge ``e + 6``. A code driven from the block's flop that updates
at edge ``e`` is sampled at edge ``e + 1``, so it first moves the word that the
block samples at edge ``e + 8``. The code never changes by more than 16 in
one cycle, except at a channel reset, which returns it to 0 at once.

The servo inputs are synchronous to ``clk_ch``. The controller's servo timing
runs on the word clock that the channel receives, so no synchronizer is
placed on them. All outputs leave from flops.

Stream byte order is little-endian: byte ``i`` of a beat is
``tdata[8*i+7:8*i]``.

Commands
--------

Every command is one packet on the command stream. Its first beat is the
descriptor.

============  ======================================================
Bits          Field
============  ======================================================
3:0           Opcode: 1 READ, 2 WRITE, 3 REDECODE
4             Capture flag (READ only)
7:5           Reserved, zero
10:8          Zone profile index
15:11         Reserved, zero
31:16         Command ID, returned in the completion
79:32         LBA
127:80        Reserved, zero
============  ======================================================

A READ or REDECODE is one beat with ``tlast`` set. A WRITE is 257 beats, the
descriptor and then the 4,096 user bytes, with ``tlast`` on beat 257 only. A
packet is refused with status BAD_COMMAND if the opcode is not one of the
three, a reserved bit is set, the capture flag is set on anything but a READ,
or the length is wrong. A refused packet is discarded up to and including its
``tlast`` beat. Its completion is sent in order like any other.

The block accepts commands while its descriptor queue has room. The queue
holds 16 entries. An entry is taken when a descriptor is accepted, and it is
freed when the last beat of its completion has entered the completion FIFO
toward the host, so completions always leave in command order and a full queue
holds ``cmd_axis_tready`` low. The completion FIFO holds 16 beats, one more
beat waits on the port in its output register, and the command FIFO holds 16
beats ahead of the queue. With ``cpl_axis_tready`` held low the block
therefore takes up to 16 queued commands, 17 status-only completions waiting
beyond the queue and 16 command beats, and then holds ``cmd_axis_tready``
low. ``CH_STATUS`` counts the queue entries only. A
WRITE's data also waits for a free codeword buffer of the write formatter (two
buffers), which can hold ``cmd_axis_tready`` low in the middle of a packet.

Completions
-----------

Every command produces exactly one completion packet, in command order. Its
first beat is the status beat.

============  ======================================================
Bits          Field
============  ======================================================
15:0          Command ID
19:16         Opcode as received (0 for a packet refused for its opcode)
23:20         Status code
25:24         Global iterations used (reads)
29:26         Local iterations used, summed over rounds (reads)
31:30         Mark used: 0 none, 1 SM1, 2 SM2 (reads)
47:32         Erased samples in the sector (reads)
63:48         Reserved, zero
111:64        LBA
127:112       Reserved, zero
============  ======================================================

The iteration, mark and erasure fields are zero in the completion of any
command other than a READ or REDECODE that started. A READ or REDECODE with
status OK is followed by 256 data beats, the 4,096 user bytes. Every other completion is the status beat alone. ``tlast`` is set
on the last beat of the packet.

=====  ================  ============================================================
Code   Name              Meaning
=====  ================  ============================================================
0      OK                Read delivered, or write sent in full
1      DECODE_FAIL       No zero syndrome after the last global iteration
2      CRC_FAIL          Zero syndrome but the CRC-32 does not match
3      TAG_MISMATCH      Good CRC but the tag is not the command's ``LBA[31:0]``
4      SYNC_LOST         Neither sync mark found
5      DEADLINE          Decoding stopped at the sector's deadline
6      WRITE_UNDERRUN    Write gate came before the codeword was ready
7      WRITE_SHORT       Write gate fell before the last NRZ bit of the sector
8      BAD_COMMAND       Packet refused
9      FLUSHED           Command dropped while the queue was halted
=====  ================  ============================================================

Data is delivered only with a zero syndrome, a good CRC and the right tag.

Gates and the sector pulse
--------------------------

A rising edge of ``write_gate`` starts the oldest command that has not
started, if it is a WRITE. If that WRITE's codeword is not yet ready, the
gate is not ignored: the command completes WRITE_UNDERRUN. The first NRZ bit of the sector leaves on
``write_nrz[0]`` exactly 6 cycles after the first clock edge that samples
``write_gate`` high (``WRITE_LATENCY``). The sector then runs for 4,714 cycles
with no stall. The command completes on the edge after the last group has
left the port. Outside a sector ``write_nrz`` is all zeros and
``write_precomp`` is zero. If ``write_gate`` falls before the sector's last
cycle, the NRZ goes to zero from the cycle in which the fall is seen plus the
same latency, and the command completes with WRITE_SHORT. A gate held longer
than the sector sends zeros after it. A gate held high for 4,714 cycles,
counted from the first edge that samples it high, writes the whole sector. A
gate that is high when the channel leaves reset is taken as rising in the
first cycle after the reset. Precompensation is defined
in the sector format specification, and at an early fall the last bit sent
keeps the code computed with the real next bit of the sector.

A codeword is ready once it is encoded and its first group is staged for the
output. With the formatter otherwise idle (no sector being written and no
older codeword waiting), a WRITE's codeword is ready for a write gate first
sampled high at least 228 ``clk_ch`` cycles after the ``clk_host`` edge that
takes the WRITE's last data beat. It is ready from the 227th ``clk_ch`` edge
after that edge, and the extra cycle allows for a synchronizer that resolves
late. While another sector is being written, the next codeword, if it is
encoded, is ready for a gate first sampled high 4,228 edges or more after the
first edge that samples that sector's gate high. This leaves 508 cycles before
the next write gate at full rate (4,736 cycles).

An early fall also stops the staging of the sector's next group, and the
formatter then stages the next codeword's first group again. The next
codeword, if it is encoded, is then ready for a write gate first sampled high
at least 107 edges after the first edge that samples the fall, and a gate that
comes sooner completes the head WRITE with WRITE_UNDERRUN. A fall first
sampled 4,122 edges or more after the first edge that samples the sector's
gate high, which includes every fall in the last group, leaves the staging
alone, and the 4,228 edges above apply. The full-rate sector spacing always
meets these rules, because an earlier fall leaves more than 600 cycles before
the next gate.

A rising edge of ``read_gate`` starts the oldest queued command if it is a
READ and a slot and a result buffer are free (see the architecture). The read
gate may rise up to 64 bits (8 cycles) before the first preamble bit, and the
slot and the capture buffer hold 4,724 words from the gate, which is the
sector, that lead and the 16-bit SM1 search half-width. A
REDECODE starts at the head of the queue with no gate when a sector pulse
finds the receiver idle. The pulse is judged like a gate, in the cycle after
the edge that samples it high. The receiver counts as busy, and a REDECODE as
replaying, from the cycle in which its start is judged.

A REDECODE replays N words, the capture length in ``ADAPT_STATUS`` or 4,736
with no capture held. Its window runs from the 1st to the (N + 6)th edge after
the edge that samples the sector pulse that starts it, and a read gate first
sampled high in the window is ignored with GATE_CONFLICT. The last replayed
word enters the front end at edge N + 5, and the window ends one edge later
so that a READ's first word always follows the replay with an empty cycle.
For example, after a READ whose gate was held for 4,724 cycles the capture
holds 4,724 words. A gate first sampled 4,729 or 4,730 edges after the pulse
edge is then ignored, and one first sampled 4,731 edges after it starts the
READ at the head.

``sector_pulse`` comes before the gate of its sector. It counts deadlines.

A READ takes its read record, 4,724 words, from the first word that
``read_gate`` admits, and a REDECODE takes the same number of replayed words.
The read gate must therefore stay high for at least 4,724 cycles. Words after
the record are not used by the read, and the gate of the next read may rise
after a single low cycle. For example, at the full-rate spacing of 4,736
cycles a gate held 4,735 cycles is followed by the next one after one low
cycle, and both reads take their own records.

A gate is judged in the cycle after the edge that first samples it high, and
the start pulse to the formatter or receiver leaves a flop one edge later. The
block expects the controller to keep these timing rules, which any real sector
spacing meets:

* The first beat of a command packet, its descriptor, must be taken on
  ``cmd_axis`` at least 7 ``clk_ch`` cycles before the edge that first samples
  the gate meant to start it high, or the gate can find the queue empty. With
  no earlier beat waiting in the command FIFO and room in the queue, the
  command is at the head from the sixth ``clk_ch`` edge after the ``clk_host``
  edge that takes its descriptor, and the seventh allows for a synchronizer
  that resolves late. A command whose descriptor is taken 5 cycles or less
  before the gate edge is never seen by it. A WRITE at the head still needs
  its codeword ready as described above, so a WRITE whose data is still
  arriving at its gate completes WRITE_UNDERRUN.
* Gates must be at least 24 cycles apart, and a gate must come at least 24
  cycles after a QUEUE_RESTART or the end of a host reset. The queue passes
  completed entries at one per cycle, so within that window a gate can find
  the queue still catching up and be taken as GATE_EMPTY.

When both gates rise in the same cycle, both are counted in
``CNT_GATE_IGNORED``. A gate that rises while the other one is already high is
judged on its own. A write gate that rises while a write is still running
completes the head WRITE with WRITE_UNDERRUN. For a read gate the error bit is
chosen in the order GATE_CONFLICT, GATE_EMPTY, GATE_TYPE, OVERFLOW. A REDECODE
that finds no free slot waits for the next sector pulse and raises no error.

A gate that cannot start the head command is ignored and raises an error bit:

=======================================================  ===================
Case                                                     Error bit
=======================================================  ===================
No command waiting to start, or head is a REDECODE       GATE_EMPTY
Head is a command of the other type                      GATE_TYPE
Read gate in a REDECODE's window, or both gates at once  GATE_CONFLICT
Read gate with no free slot or result buffer             OVERFLOW
=======================================================  ===================

Halt after an ignored gate or a refused command
-----------------------------------------------

An ignored gate means the controller's sector count and the queue no longer
agree. If the next gate were allowed to start the head, every later command
would land on the wrong sector. The block therefore halts its queue when a
gate is ignored and when a packet is refused:

* Every command in the queue that has not started is completed with status
  FLUSHED, in order, and so is every command accepted while halted. A halt
  caused by a refused packet flushes only the commands accepted after it.
* Every gate is ignored while halted and counted in ``CNT_GATE_IGNORED``.
  No further error bit is raised for those gates.
* Commands already started run to their end and complete normally.
* The halt ends when software writes 1 to ``CH_CTRL.QUEUE_RESTART``. Commands
  accepted after that write run normally, and so do commands that were queued
  ahead of a refused packet. A halt raised in the same cycle as the restart
  stands.
* A refused packet completes BAD_COMMAND even when it arrives while the queue
  is halted.
* A refused packet halts the queue at once, so older WRITEs still queued
  cannot start, and the BAD_COMMAND completion waits behind them until the
  restart. Software must therefore restart the queue on the BAD_COMMAND error
  bit or interrupt, not on the completion.
* Commands dropped by a host reset are not counted in CNT_FLUSHED.

A WRITE that is flushed still passes its data beats through the command
stream, and its codeword is dropped.

Registers
---------

Addresses below ``0x100`` are in the host domain and answer in two
``clk_host`` cycles (one wait state). The rest are in the channel domain and
cross through a request/acknowledge handshake, so ``apb_pready`` stays low for
about ten ``clk_host`` cycles. An access to an unmapped address, or with
``apb_paddr[1:0]`` not zero, completes with ``apb_pslverr``. A write to a
read-only register is ignored without error. ``apb_pstrb`` masks writes byte
by byte, also for write-one-to-clear bits. Only one APB access is in flight at
a time, as APB4 requires. In every register, including the profile words and
the adaptation registers, bits outside the listed fields read as zero.

Host domain
~~~~~~~~~~~

==========  ===================  ====  =============  =================================================
Address     Name                 Type  Reset          Fields
==========  ===================  ====  =============  =================================================
0x000       ID                   RO    0x4B520100     Block identifier and version
0x004       HOST_STATUS          RO    0              [0] channel down, [1] dropping input to ``tlast``
0x008       IRQ_STATUS           W1C   0              Interrupt events, bits below
0x00C       IRQ_ENABLE           RW    0              Enables for IRQ_STATUS bits
0x010       CNT_CMD              RO    0              Command packets, each counted when its ``tlast``
                                                      beat is passed to the channel. A packet cut by
                                                      a channel reset is not counted.
0x014       CNT_CPL              RO    0              Completion packets whose status beat the host
                                                      has taken, including one closed with a
                                                      ``tuser`` beat
0x018       CNT_IN_DROP          RO    0              Beats of a packet cut by a channel reset that
                                                      the host side drops after the ports reopen.
                                                      Beats taken before the ports closed are lost
                                                      with the command FIFO and are not counted.
0x01C       CNT_OUT_CUT          RO    0              Completion packets cut by a channel reset
==========  ===================  ====  =============  =================================================

Counters are 32 bits and wrap. ``irq`` is driven from a flop and is high while
any ``IRQ_STATUS`` bit is set whose ``IRQ_ENABLE`` bit is also set.

====  ===========  =============================================================
Bit   Name         Set when
====  ===========  =============================================================
0     CPL          A completion's status beat is taken by the host
1     CH_ERROR     An ERR_STATUS bit goes from 0 to 1. An event whose bit is
                   still set raises no interrupt, so software must clear the
                   ERR_STATUS bits it has handled, BAD_COMMAND above all, or
                   it misses a repeated error.
2     CH_DOWN      A channel reset is seen
3     OUT_CUT      A completion packet is cut by a channel reset
4     IN_DROP      Input beats are dropped after a channel reset
====  ===========  =============================================================

While ``clk_host`` runs, CH_ERROR is set within 16 ``clk_host`` cycles of the
ERR_STATUS bit's rise, also while the ports are closed after a channel reset.
A bit that rises just before the channel logic enters reset can be cleared by
that reset without CH_ERROR, and a rise during a host reset or in the first
five ``clk_host`` cycles after it sets no CH_ERROR.

Channel domain
~~~~~~~~~~~~~~

==========  ====================  ====  ==========  ==================================================
Address     Name                  Type  Reset       Fields
==========  ====================  ====  ==========  ==================================================
0x100       CH_CTRL               WO    0           [0] QUEUE_RESTART, write 1 to end a halt
0x104       CH_STATUS             RO    0           [0] halted, [8:4] queue entries, [12] receiving,
                                                    [13] writing, [14] replaying, [17:16] epoch
0x108       ERR_STATUS            W1C   0           Error bits below
0x10C       DRIVE_KEY_LO          RW    0           Drive key bits 31:0
0x110       DRIVE_KEY_HI          RW    0           Drive key bits 63:32
0x114       CNT_GATE_IGNORED      RO    0           Gates ignored, including those while halted
0x118       CNT_FLUSHED           RO    0           Commands completed FLUSHED
0x11C       CNT_EPOCH_DROP        RO    0           Completions discarded after a host reset
0x120       CNT_SECTORS           RO    0           Sector pulses seen
0x140 ..    ZONE_FREQ0 .. 7       RW    0           [17:0] loop frequency, [31] KNOWN, one word per
                                                    zone, stride 4, described below
0x400       PROFILE0              RW                Zone profile 0, layout below
0x480 ..    PROFILE1 .. 7         RW                Zone profiles 1 to 7, stride 0x80
0x800 ..    ADAPT                                   Adaptation and statistics, below
==========  ====================  ====  ==========  ==================================================

The channel-domain registers read 0 on write-only fields.

====  ===============  ==============================================================
Bit   Name             Set when
====  ===============  ==============================================================
0     GATE_EMPTY       A gate finds the queue empty or a REDECODE at its head
1     GATE_TYPE        A gate finds a command of the other type at the head
2     GATE_CONFLICT    Read gate in a REDECODE's window, or both gates rise together
3     OVERFLOW         Read gate with no free slot or result buffer
4     BAD_COMMAND      A packet is refused
5     WRITE_UNDERRUN   A write completes WRITE_UNDERRUN
6     WRITE_SHORT      A write completes WRITE_SHORT
7     HALTED           The queue goes from running to halted. A packet refused
                       while the queue is already halted sets BAD_COMMAND alone.
====  ===============  ==============================================================

Zone frequencies
~~~~~~~~~~~~~~~~

Each zone has a word that keeps the timing loop's frequency between reads.
FREQ (bits 17:0) is the loop integrator in two's complement, in 1/4096 PI
codes per cycle, and is minus the code's drift: at a +2,000 ppm frequency
offset the code falls by 2.048 codes a cycle and FREQ reads about -8,389
(0x3DF3B). KNOWN (bit 31) says that FREQ holds a measured value.

A READ takes its zone's word as it starts and, if the timing loop's lock
monitor passes it, writes the loop's integrator back into FREQ with KNOWN set
one cycle after the last word of its read record is on ``adc_sample``, with
the integrator of that cycle. What the loop does while the read gate stays
high past the record never reaches the word, and a read whose gate falls
before the record ends writes nothing. Any other read leaves the word as it
was. How a read uses FREQ and the monitor's exact rule are given in
the timing recovery specification (sections Zone frequency and Lock). A
write-back says that the read ended with a usable frequency, not that the
read itself kept lock. A REDECODE neither
reads nor writes the word. Software may write the word at any time, also to
set a zone's frequency before its first read or to clear KNOWN.

Zone profiles
~~~~~~~~~~~~~

Each of the eight profiles has the layout below, at ``0x400 + 0x80 * zone``.
Words 0x6C to 0x7C are unmapped.

=======  ===========  ==================================================================  =============
Offset   Name         Fields                                                              Reset
=======  ===========  ==================================================================  =============
0x00     FIR_TAP0     [9:0] tap 0, signed, 8 fraction bits (taps at or above              below
                      ``FIR_TAPS`` are ignored)
...      ...          one word per tap
0x3C     FIR_TAP15    [9:0] tap 15                                                        below
0x40     TARGET       [7:0] t0, [15:8] t1, [23:16] t2, [31:24] t3, signed                 0xE0002010
0x44     TARGET4      [7:0] t4, signed                                                    0xF0
0x48     AGC          [11:0] initial gain, 8 fraction bits, [15:12] loop shift,           0x0040_6100
                      [22:16] target amplitude
0x4C     BASELINE     [3:0] loop shift                                                    8
0x50     TIMING_ACQ   [3:0] Kp shift, [7:4] Ki shift, [15:8] start threshold              0x0080_6495
                      (ACQ_DETECT), [27:16] acquisition length (bits)
0x54     TIMING_TRK   [3:0] Kp shift, [7:4] Ki shift, [27:16] fallback length (bits)      0x0400_00E8
0x58     ASPERITY     [6:0] threshold, [15:8] guard before, [23:16] guard after (cycles)  0x0008_0864
0x5C     PRECOMP_LO   entry n of 0 to 7 at [3n+2:3n]                                      0
0x60     PRECOMP_HI   entry n of 8 to 15 at [3(n-8)+2:3(n-8)]                             0
0x64     LLR_SCALE    [7:0] detector LLR scale, 5 fraction bits                           0x20
0x68     DECODE       [1:0] global iterations (1 to 3, 0 means 3), [6:4] local            0x0000_0443
                      iterations (1 to 4, 0 means 4), [10:8] deadline in sector
                      pulses (0 means 4)
=======  ===========  ==================================================================  =============

The FIR taps reset to a nominal equalizer, the Wiener taps from the AGC
output to the reset target on the nominal channel (PW50/T 2.5, white noise at
24 dB), one set for each ``FIR_TAPS``. They are the package constant
``FIR_NOMINAL_TAPS``, which ``scripts/gen_fir_taps.py`` computes, and their
largest tap sits at index ``FIR_TAPS/2``, rounded down, so the signal has the
same delay as through a single unit tap there. Taps at or above ``FIR_TAPS``
reset to 0.

==========  ================================================================
FIR_TAPS    Reset values, tap 0 first
==========  ================================================================
8           -2, 0, -47, 32, 149, 32, -45, -2
9           -3, 0, -47, 33, 148, 33, -47, 0, -3
10          -2, -1, -1, -46, 32, 148, 33, -47, 0, -3
11          -2, -1, -2, -46, 31, 148, 32, -47, -1, -1, -2
12          -1, -1, -2, -1, -47, 31, 148, 32, -47, -1, -1, -2
13          -1, -1, -2, -1, -47, 32, 148, 32, -47, -1, -2, -1, -1
14          -1, 0, -2, -2, -2, -47, 31, 148, 32, -47, -1, -2, -1, -1
15          -1, 0, -2, -2, -2, -47, 31, 148, 31, -47, -2, -2, -2, 0, -1
16          -1, -1, -1, -2, -2, -2, -47, 31, 148, 31, -47, -2, -2, -2, 0, -1
==========  ================================================================

The target resets to (16, 32, 0, -32, -16), the shape 1, 2, 0, -2, -1. A
longitudinal read-back signal has no DC content, so a target with DC gain
could not be reached by any equalizer.

The TIMING_ACQ shifts are the tracking loop's pull-in gains, and its length
sets the step of the gain schedule (see Gain schedule in Timing recovery).
The preamble fit itself starts on the preamble, so the length no
longer depends on how far before the sector the gate rises. ACQ_DETECT is the
preamble strength ``|I| + |Q|`` that a raw word needs to start acquisition,
compared with greater or equal (see Start in Timing recovery). Its reset value
100 lies between the 29 to 97 of a word that holds only the first preamble
bits and the 116 to 160 of a whole preamble word on the nominal channel. A
zone whose read-back amplitude differs from the nominal one scales it with
the amplitude. A threshold of 0 starts acquisition on the first word that is
not hot.

A profile is copied into an active copy when its sector starts: at the write
gate for a WRITE, at the read gate for a READ and when replay starts for a
REDECODE. A sector in flight uses only its copy, so APB writes never change
it. A register write that completes in the same cycle as the copy is not seen
by that sector.

Adaptation and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

The range 0x800 to 0xFFF belongs to the adaptation and statistics unit. An
address in it that is not listed below completes with ``apb_pslverr``.

==========  =================  ====  ==========  ========================================================
Address     Name               Type  Reset       Fields
==========  =================  ====  ==========  ========================================================
0x800       ADAPT_CTRL         WO    0           [0] CAPTURE_ARM, [1] CAPTURE_CLEAR, [4] HIST_CLEAR,
                                                 [5] LLR_HIST_CLEAR, write 1 to act
0x804       ADAPT_STATUS       RO    0           [0] capture held, [1] capturing, [2] armed,
                                                 [3] replaying, [4] REPLAY_EMPTY, [28:16] capture
                                                 length in words
0x808       LMS_CTRL           RW    0           [0] TAP_EN, [1] TAP_FREEZE, [2] TARGET_EN,
                                                 [3] TARGET_FREEZE, [4] SIGN_ERROR, [5] CARRY,
                                                 [10:8] DECIMATION, [19:16] TAP_MU, [27:24] TARGET_MU
0x80C       LMS_STATUS         RO    0           [0] adapted target applied, [1] sector open,
                                                 [31:16] windows ended in the current run
0x810       LLR_HIST_CFG       RW    0           [0] ACCUMULATE
0x900 ..    ERR_HIST0 .. 15    RO    0           Error histogram bin 0 to 15, at ``0x900 + 4 * bin``
0x93C
0xA00 ..    LMS_TAP0 .. 15     RW    profile     Adapted FIR tap ``k`` at ``0xA00 + 4 * k``, layout of
0xA3C                                            FIR_TAP0
0xA40       LMS_TARGET         RW    0xE0002010  Adapted target t0 to t3, layout of TARGET
0xA44       LMS_TARGET4        RW    0xF0        Adapted t4, layout of TARGET4
0xB00 ..    LLR_HIST0 .. 63    RO    0           LLR histogram bin 0 to 63, at ``0xB00 + 4 * bin``
0xBFC
==========  =================  ====  ==========  ========================================================

A READ with the capture flag, or the first READ after a write of
CAPTURE_ARM, stores the raw ADC words of its sector from the first word that
the read gate admits, as long as the gate stays high and up to 4,736 words.
The capture is held until the next capture, CAPTURE_CLEAR or a channel reset.
A REDECODE replays the held words to the front end, one per cycle with no
gap. With no capture held it replays 4,736 words of zeros, which completes as
SYNC_LOST, and sets REPLAY_EMPTY until the next replay.

Histogram bin ``k`` counts the slicer errors (eight per cycle) whose magnitude
is ``4k`` to ``4k + 3``, and bin 15 those of 60 and above. The counters are
32 bits and saturate. HIST_CLEAR zeroes all 16 and drops the errors still
in flight.

With TAP_EN set the FIR taps follow the LMS from the start of every read or
replay, and with TARGET_EN set the adapted target replaces the profile's in
the detector banks and timing recovery from the next sector start on, never
within a sector. The LMS registers have the layout and reset values of the
profile words, so software copies adapted values into a zone profile word for
word. LLR histogram bin ``m`` counts the inline bank's LLRs of magnitude ``m``
(bins above ``2^(LLR_W - 1) - 1`` read 0). With ACCUMULATE clear the bins show
the last complete sector, otherwise the counts since the last LLR_HIST_CLEAR,
in saturating 32-bit counters. The arithmetic, the timing and the outcome of
requests that meet are given in the adaptation and statistics document.

Requests that meet
------------------

=====================================================  ======================================================
Requests                                               Outcome
=====================================================  ======================================================
APB write to a profile, and a sector start copying it  The copy takes the value before the write
APB write of 1 to an ERR_STATUS bit, and a new event   The bit stays set (set wins)
 setting the same bit in the same cycle
APB write of 1 to an IRQ_STATUS bit, and a new event   The bit stays set (set wins)
QUEUE_RESTART and a gate in the same cycle             The gate is seen as halted and ignored
QUEUE_RESTART and a packet accepted in the same cycle  The packet is treated as accepted after the restart
Both gates rise in the same cycle                      Both ignored, GATE_CONFLICT, the queue halts
Drive key write and a descriptor accepted together     The descriptor's seed uses the old key
APB write to a zone's ZONE_FREQ during the record of   The software value stands. The read runs on the
 a read of that zone, up to the cycle of its           value it started with, and its write-back is dropped
 write-back, or in the cycle the read starts
APB write to a zone's ZONE_FREQ and the write-back of  Both are stored
 a read of another zone in the same cycle
Command packet and completion on the same entry        Order is free, the entry is freed only after its
                                                       completion has entered the completion FIFO
Read gate judged in the cycle in which the sector      The gate is judged first. It is ignored with
 pulse would start a REDECODE at the head              GATE_EMPTY, the queue halts, and the halt flushes
                                                       the REDECODE
Read gate first sampled 1 to N + 6 edges after the     Ignored with GATE_CONFLICT, and the queue halts.
 edge that samples the sector pulse starting a         The REDECODE completes, and the commands behind
 REDECODE of N words                                   it are flushed
Read gate first sampled N + 7 edges after that pulse   The READ starts, and both complete in order
 edge, with a READ behind the REDECODE
Sector pulse judged in the cycle after a read gate     The REDECODE waits for the first sector pulse
 starts a READ, with a REDECODE next                   after the READ's reception
=====================================================  ======================================================

The seed of a command is derived when its descriptor is accepted, from the
drive key as it stands then.

Resets
------

Each domain has its own asynchronous active-low reset, released through a
synchronizer in its own domain.

Channel reset alone
~~~~~~~~~~~~~~~~~~~

``rst_ch_n`` low clears every channel register, the queue, the codeword
buffers and every sector in flight. A low pulse of any length, even shorter
than a ``clk_ch`` cycle, is a full channel reset: the block remembers it until
the channel logic has been in reset. The host side samples ``rst_ch_n``
through a synchronizer and closes its ports from its own registers:
``cmd_axis_tready`` goes low after the handshake in progress,
``cpl_axis_tvalid`` is only lowered once any beat it offers has been taken,
and APB accesses to channel registers complete with ``apb_pslverr`` after one
wait state, like a host register.
The channel logic is held out of reset until the host side has closed its
ports (or while the host domain is itself in reset), so no transfer is taken
by logic in reset. While ``clk_host`` runs, the channel logic enters reset
within 4 ``clk_host`` cycles of ``rst_ch_n`` falling. While ``clk_host`` is
stopped, the channel logic keeps running, and it enters reset within 4
``clk_host`` cycles of the clock starting again. ``pi_code`` returns to 0 as
the channel logic enters reset. The channel logic leaves reset exactly 8
``clk_ch`` edges after the release reaches its reset synchronizer (the PI's
latency of 6 cycles plus two), so the short cycle that the PI takes after the
code jump always falls inside the reset.

The write driver outputs are cleared asynchronously by ``rst_ch_n`` itself,
so the NRZ stops at once. ``write_nrz`` and ``write_precomp`` then stay at
zero until the channel logic leaves reset, and after that until the next
write starts. The sector that was on the port never resumes, even where the
channel logic runs on while ``clk_host`` is stopped.

After a channel reset:

* A command packet cut by the reset is dropped on the host side up to and
  including its ``tlast`` beat, and the beats dropped after the ports reopen
  are counted in CNT_IN_DROP. The next packet goes to the channel.
* A completion packet cut by the reset is closed by the host side with one
  extra beat that has ``tlast`` and ``tuser`` set and all-zero data. Software
  discards a packet whose last beat has ``tuser`` set. The cut is counted in
  CNT_OUT_CUT.
* The ports reopen once the channel is out of reset and both FIFOs are empty.
  Host-domain registers keep their values.

Host reset alone
~~~~~~~~~~~~~~~~

``rst_host_n`` low clears the host-domain registers and both FIFOs and holds
both stream ports closed. The channel sees the host reset through a
synchronizer and then drops every queued command that has not started, resets
its packet parser and advances its epoch. Commands already started (a write
under its gate, a read being received or decoded) run to their end, but their
completions are discarded in the channel and counted in CNT_EPOCH_DROP. A
completion whose status beat has left the queue before the channel sees the
host reset, for example one already in the completion FIFO, is lost with the
FIFO and is not counted. Commands that never started are dropped without a
completion and without a count, including ones already completed (FLUSHED or
BAD_COMMAND) and not yet sent. The channel keeps its registers, including the
profiles and the drive key. Commands sent after the host reset complete
normally, even if they reuse command IDs. A halt survives the host reset,
however, so while the queue is halted they complete FLUSHED until software
writes QUEUE_RESTART.

After ``rst_host_n`` rises, the host side does not yet know whether the
channel is up, and the channel learns only some cycles later that the host is
back. An access to a channel register in that time is held with
``apb_pready`` low until the stream ports have reopened (``HOST_STATUS`` reads
0), and then completes like any other channel access, with ``apb_pslverr``
only if the channel is really down. The same hold applies at power-up and
after a channel reset once the channel logic has left reset. The ports reopen
only after the channel logic itself is out of reset, so no access is taken
while its release is held back.

Stopped host clock
~~~~~~~~~~~~~~~~~~

``clk_host`` may stop while ``clk_ch`` runs. Transfers between the two
domains then wait, and the channel goes on with the sectors it has. A channel
reset in that time is applied as Channel reset alone describes.
