Test plan
=========

The block is tested at three levels. Python tests check the code tables and
the reference model against independent facts. Unit testbenches check each
unit against its own specification, and for the detector and the decoder
against bit-exact models written from those specifications. Top-level tests
run on ``kr_tb`` with the whole block inside. Every test is listed in the
runner's test lists with a fixed seed and runs in ``make test``. A test that
fails today stays in the suite and is named in the known-issues list.

Host interface and sequencer
----------------------------

The host interface and the sequencer are tested at the top level, on
``kr_tb`` with the whole block inside. The testbench drives both clocks with a
phase that depends on the seed, and it drives APB4, the command stream, the
completion stream and the servo inputs through bus-functional models. Every
test is self-checking, runs on a fixed seed and has random ``tvalid`` gaps on
the command stream and random ``tready`` on the completion stream. Expected
values come from the interface specification alone.

Testbench
~~~~~~~~~

=======================  ==============================================================
Part                     What it does
=======================  ==============================================================
Clocks and resets        ``clk_ch`` 2,083 ps and ``clk_host`` 4,167 ps with a seed-dependent
                         offset. Each reset is asserted and released at a random phase.
                         A test can hold ``clk_host`` low, and it resumes on its own
                         grid.
APB master               One access at a time, random idle cycles before it, random
                         ``PPROT``. Counts the wait states of each access.
Command master           Sends queued beats in order with random gaps
                         (``+cmd_gap_pct``, 20 by default) and records, for every beat
                         taken, the packet it belongs to and how many channel resets had
                         started and ended at that edge.
Completion sink          Random ``tready`` (``+cpl_ready_pct``, 80 by default), a hold
                         switch, and whole packets with the ``tuser`` of their last beat.
Servo                    Sector pulse, and read and write gates held for an exact number
                         of ``clk_ch`` edges.
Write capture            With ``+case_dir``, one file per write gate with the NRZ and
                         precompensation of every cycle under the gate and 10 after it.
Port monitors            A stalled completion beat stays offered and unchanged. No
                         unknown handshake or APB response. ``cmd_axis_tready`` is low
                         from the fourth host cycle of a channel reset on, and no new
                         completion beat starts then. Both stream ports are closed
                         during a host reset. The write outputs are zero 1 ps after
                         ``rst_ch_n`` falls. The reset tests also check them in the
                         middle of every ``clk_ch`` cycle from the fall to the next
                         write.
Watchdog                 ``+max_cycles`` channel cycles, then an error.
=======================  ==============================================================

Tasks drive their signals 1 ps after a clock edge and sample APB responses in
the middle of the cycle, so results do not depend on the simulator's event
order. The same testbench also builds in Verilator for coverage.

Tests
~~~~~

All tests below exist and are listed in the host test list with their seeds.

======================  ==========================================================  ==============================
Test                    What it checks                                              Covers
======================  ==========================================================  ==============================
``host_regs``           Reset value of every host and channel register and of       Interface: Registers, Zone
                        every word of the eight profiles. RW, RO, WO and W1C        profiles
                        behaviour, ``PSTRB`` byte masking (W1C too), one wait
                        state on host registers, ``irq`` as the OR of enabled
                        events, ``PSLVERR`` on unaligned and unmapped addresses,
                        the profile holes and the adaptation range, and that
                        refused writes change nothing. The adaptation words
                        (ADAPT_CTRL, ADAPT_STATUS, ERR_HIST0 to 15) at reset, and
                        PSLVERR on the unlisted words of their range. Also run
                        with ``FIR_TAPS`` 8 and 16 for the tap reset value.
``host_bad_cmd``        BAD_COMMAND for a bad opcode (opcode field 0), each         Interface: Commands,
                        reserved field, the capture flag on WRITE and REDECODE,     Completions, Halt after an
                        READ and REDECODE without ``tlast``, WRITE with early       ignored gate or a refused
                        ``tlast`` and without ``tlast`` on beat 257. Discard to     command
                        ``tlast``, all completion fields, the halt (commands after
                        it complete FLUSHED in order), ERR_STATUS, CH_STATUS,
                        CNT_FLUSHED, QUEUE_RESTART, then a good write.
``host_write_gate``     WRITE then gate gives OK no earlier than the sector end.    Interface: Gates and the
                        A gate of 4,713 edges and an early fall give WRITE_SHORT,   sector pulse, Halt; review
                        a gate before the data is in gives WRITE_UNDERRUN, none of  case 1
                        them halts. Gates on an empty queue, on a READ, with a
                        WRITE under a read gate, and both gates together: error
                        bit, halt, NRZ quiet, later gates counted with no new
                        error bit, queued commands FLUSHED, QUEUE_RESTART, then a
                        good write.
``host_queue_full``     Completion stream held, 32 WRITEs started by gates fill     Design review R5
                        the completion FIFO and then the queue (CH_STATUS shows
                        16 entries). The next WRITE stops after the 16 beats of
                        the command FIFO, extra gates find nothing to start and
                        halt the queue, then on release every command completes
                        once and in order and the waiting one is FLUSHED.
``host_queue_depth``    Completion stream held, a refused packet and then 64        Design review R5
                        READs, each flushed at once. Exactly 49 commands are
                        taken (queue, completion FIFO with the port register,
                        and command FIFO),
                        CH_STATUS shows 16 entries and the halt, and on release
                        all complete in order.
``host_reset_host``     Host reset with a WRITE under its gate, one WRITE and one   Interface: Host reset alone;
                        READ queued. The started write's completion never appears   design review R6
                        and CNT_EPOCH_DROP counts it, queued ones vanish, host
                        registers reset, channel registers and the epoch kept. An
                        APB access and a command beat in the first cycle after the
                        reset, and new commands reusing the same IDs complete.
``host_reset_channel``  Channel reset in the middle of a WRITE packet: PSLVERR on   Interface: Channel reset
                        channel registers at once, HOST_STATUS, the rest of the     alone; design review R7
                        packet dropped and counted in CNT_IN_DROP, CH_DOWN and
                        IN_DROP events, channel registers at reset values, host
                        registers kept. A command waiting at the port is taken
                        when it reopens and completes, and back-to-back channel
                        reads from the release on see reset values at the first
                        one not refused. A completion beat offered
                        through a reset is held until taken. The reset ends a
                        halt. A reset under a write gate stops the NRZ and loses
                        the write.
``host_reset_phase``    Twelve channel resets at random phases while WRITEs and     Review case 6
                        refused packets stream, with gates in between. Every
                        packet taken whole after the last reset completes, in
                        order, once. Cut packets never complete, and CNT_IN_DROP
                        equals the beats of cut packets taken after the ports
                        reopened.
``host_cut_output``     Ten channel resets while status-only completions wait       Review case 3, the part
                        under slow ``tready``. No packet gets a closing beat,       possible without read data
                        CNT_OUT_CUT and OUT_CUT stay zero, nothing is lost or
                        reordered.
``host_random``         Random WRITE, READ, refused packets, gates of random        Interface: Commands, Gates,
                        length and timing, early gates, and register traffic on     Halt, Registers
                        profiles and the drive key against a shadow. A scoreboard
                        predicts every completion and its status, and at quiet
                        points CNT_FLUSHED, CNT_GATE_IGNORED, ERR_STATUS and the
                        halt. This is the long test of the set.
``host_reset_short``    Pulses of ``rst_ch_n`` of 50, 300 and 550 ps, 200, 1,500    Interface: Channel reset
                        and 3,800 cycles into a WRITE with its gate held high, at   alone, Gates and the sector
                        three phases of ``clk_ch``. The write port reads zero on    pulse
                        every ``clk_ch`` cycle from the fall to the next write.
                        Channel reads from the pulse on see the old value,
                        PSLVERR and the reset value, in that order. The WRITE is
                        lost without a completion, CH_DOWN is set, CNT_OUT_CUT
                        and CNT_IN_DROP stay zero, the channel registers are at
                        reset, and the gate still high as the channel leaves
                        reset halts the queue with GATE_EMPTY. Then a WRITE,
                        and a READ that returns its data.
``host_stop_write``     ``clk_host`` held low from before a reset of 1 and of 50    Interface: Channel reset
                        ``clk_ch`` cycles under a write gate until 3,000 cycles     alone
                        after the release. The checks of ``host_reset_short``,
                        with the reset taken once ``clk_host`` runs again and
                        the channel reads starting as it resumes.
``host_stop_idle``      ``clk_host`` held low through a 50-cycle reset with no      Interface: Channel reset
                        traffic and resumed 2,000 cycles after the release. Once    alone, Host reset alone
                        CH_DOWN is set, a WRITE is offered at the port and
                        channel reads run back to back. The first read not
                        refused sees the reset value, the WRITE is taken whole
                        when the ports reopen, and it and a READ of it complete.
``host_reset_gate``     The gate of ``host_reset_short`` through resets of 4 and    Interface: Channel reset
                        24 ``clk_host`` cycles, with the same checks.               alone
``host_reset_irq``      A write gate high through eight resets of 2 to 40           Interface: Channel reset
                        ``clk_host`` cycles at random phases, its first error       alone, Registers
                        cleared before each. GATE_EMPTY as the channel leaves
                        reset sets CH_ERROR, with the checks of
                        ``host_reset_short``.
======================  ==========================================================  ==============================

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests take the following readings where the interface specification
leaves a choice.

* Input beats taken between the fall of ``rst_ch_n`` and the closing of the
  port go into the FIFO and are lost with it, and only the beats taken after
  the ports reopen count in CNT_IN_DROP (``host_reset_channel``,
  ``host_reset_phase``, ``host_cut_output``).
* CNT_CMD is not checked exactly after a packet cut by a channel reset.
* The random test sends a refused packet only when no command is waiting to
  start, because one behind a queued WRITE holds that WRITE until the next
  QUEUE_RESTART. The reset tests drain such a queue by restarting it, as
  software would on the BAD_COMMAND error bit.
* A WRITE under its gate when ``rst_ch_n`` falls is a sector in flight. It
  is lost without a completion, and CNT_OUT_CUT does not count it, because no
  completion packet was cut.

Write path
----------

The write tests generate their commands and expected NRZ with the Python
reference model (generate step), run the block, and compare every captured
cycle with the model (check step). On every full sector the check step also
de-interleaves the captured bits itself, computes H·c with galois, descrambles
with the seed derived from the specification and compares the CRC with
``zlib.crc32``.

=========================  ==========================================================  ==============================
Test                       What it checks                                              Covers
=========================  ==========================================================  ==============================
``write_basic``            Two writes bit-exact, first bit 6 cycles after the gate,    Use case 2, write timing
                           zero tail, H·c = 0, CRC and tag, status OK
``write_zero_seed``        The LBA whose seed would be zero gets the substitute        Corner case: zero seed
                           seed, and its neighbour
``write_full_rate``        Six sectors with a pulse every 4,736 cycles and random      Use case 2, full rate
                           backpressure on both streams
``write_zones``            All eight profiles with random precompensation tables,      Zone profiles, seed from the
                           a random key per sector, random data and LBAs               key at acceptance
``write_underrun``         Gate before the data: zero NRZ, WRITE_UNDERRUN, the next    Gates, errors
                           write bit-exact
``write_short``            Early gate fall: exact up to the fall plus the latency,     Write timing
                           then zero, WRITE_SHORT
``write_reset_channel``    NRZ clears at once mid-sector, registers at reset values,   Channel reset alone
                           the next write bit-exact
``write_reset_host``       The sector under the gate goes out exactly, its             Host reset alone
                           completion is dropped and counted
=========================  ==========================================================  ==============================

Read path
---------

The read tests write a sector through the block, play the capture back
through the testbench's plant, and read it with a sector pulse and a read
gate. The profile carries Wiener equalizer taps computed by the signal-path
model for the plant and the reset target.

===========================  ==========================================================  ==============================
Test                         What it checks                                              Covers
===========================  ==========================================================  ==============================
``read_basic``               30 dB, no offset: status OK, mark SM1, no erasures, 256     Use case 1 (one sector)
                             data beats equal to the written bytes
``read_wrong_lba``           The same sector read at another LBA: CRC_FAIL (the seed     Use case 1, wrong LBA
                             differs), status beat alone
``read_phase``               Start phase -0.4 T and -0.2% frequency offset               Use case 3 corner
``read_basic_small``         ``read_basic`` at LLR_W 5, FIR_TAPS 8, 6 cores, one         Parameter range
                             circulant per cycle
``read_basic_large``         ``read_basic`` at LLR_W 7, FIR_TAPS 16, 12 cores            Parameter range
``read_freq_pos``            +0.2% frequency offset at 30 dB (known to fail)             Use case 3 corner
``read_jitter``              2% RMS transition jitter at 30 dB (known to fail)           Use case 3
``read_sm1_err1``,           SM1 with one and two bit errors: framed on SM1, data        Use case 5, framer
``read_sm1_err2``            correct
``read_sm2_frames``          SM1 with three errors: framed on SM2, data block 0 placed   Use case 5
``read_sync_lost``           Both marks with three errors: SYNC_LOST, status beat alone  Framer
``read_asperity_sm1``        Asperity over the end of the preamble and SM1: framed on    Corner case: asperity over
                             SM2, erasure count as the front end predicts, data          the sync mark
                             correct
``read_model_compare``       Block against the floating-point read model on the same     Use case 1 (short; known to
                             ADC words at 22 and 12 dB                                   fail at 22 dB)
``read_model_compare_30db``  The same at 30 and 12 dB                                    Use case 1 (short)
``read_low_snr_covers``      Three reads at 18.7 dB and one at 12 dB against the read    Corner case: saturated LLRs
                             model, failing unless the decoder checker's shortened-      at the shortened positions
                             circulant and converged-syndrome checks were reached
``read_cut_output``          Channel reset during the data beats of a read: one          Review case 3
                             closing beat with ``tlast`` and ``tuser``, CNT_OUT_CUT,
                             then the next read arrives whole
===========================  ==========================================================  ==============================

Planned: the three SNR points of use case 1 over 200 sectors against the
floating-point model, 64 sectors at full rate under backpressure, the
asperity and lost-mark cases of use case 5, adaptation and re-decode of use
case 6, the framer cases at the top level (SM1 with 0, 1 and 2 errors, SM2
framing, both lost, no false detection in the preamble), and a decode that
overruns its deadline while the next sector streams. The framer cases and
the channel reset during read output now exist as the read tests above.

Units
-----

=====================  ==============================================================================
Unit                   Unit tests and what they compare against
=====================  ==============================================================================
Common                 ``async_fifo``: random traffic on two clocks, reset of each side mid-traffic;
                       ``ram_1r1w``: random traffic with collisions against a reference array,
                       on the behavioural two-port RAM and on its synthesis model with the kit's
                       macro models (``ram_1r1w_syn``), at flop, one-bank and many-bank shapes,
                       with and without early addresses
Host interface         ``hif``: smoke test of registers, streams and resets, with the write port's
                       reset order checked on every edge; ``hif_host_stopped``: a channel reset
                       with ``clk_host`` stopped, taken once it runs again; ``hif_reset_order``:
                       sub-cycle pulses, two pulses before the core reset, pulses inside the
                       release hold and host resets during a pending channel reset;
                       ``hif_error_events``: one channel error event at each of the first 30
                       edges after 744 channel resets at every sixteenth of the host period,
                       and events while ``clk_host`` is stopped, each setting CH_ERROR once
Sequencer              ``seq_s1``, ``seq_s2``: a model of the interface specification in the testbench,
                       with read gates and sector pulses 0 to 3 cycles apart in either order,
                       and read gates sampled with the replay flag's last high cycle and one and
                       two cycles later
Write formatter        ``wrf``: H·c, CRC and fields of the captured sectors, checked in Python;
                       ``wrf_port_hold``: the port held in reset while the formatter runs on
Front end              ``fe_*``: FIR against a direct convolution, AGC, baseline, asperity flag span;
                       ``fe_first``: the record mark on the first word of each gate or replay,
                       after low times of 1 to 12 cycles, ignored gates and replays, and read
                       gates held over a replay start, from the middle of a replay past its end,
                       and at its last word and the edge after it, none of whose words reach the
                       replay record
Timing recovery        ``tr``: RMS timing error against the plant's true phase from 32 starting
                       phases at each offset limit, over preamble bits 128 to 191 without jitter
                       and through the sector with 2% jitter; ``tr_uc3_0`` to ``tr_uc3_7``: use
                       case 3 on jittered reads at 30 dB (see Use case 3 in the unit testbench);
                       ``tr_zone_freq``: the written frequency against the plant's offset, none
                       after a fallback, a replay or a tripped monitor, a write-back after cold
                       reads at 17.75 dB that the plant shows in lock and whose integrator sat at
                       ``FREQ_LIMIT`` for a while, and none at +0.25%, beyond the limit;
                       ``tr_back_to_back``: two records with different targets after low times of
                       1 to 12 cycles, every adaptation-port decision and error against a
                       reference Viterbi and slicer on its own record's target, and the second
                       record's timing error; ``tr_viterbi``: decisions bit-exact with the model's
                       windowed Viterbi, including records that change target; ``tr_gate_long``:
                       gates held 4,300 cycles past their records, the written frequency equal to
                       the integrator at the record's end and within 0.08 codes a word of the
                       plant's offset, nothing written after an early fall or a replay
Framer                 ``sync*``: mark decisions and every output LLR against its media index
Detector bank          ``det*``: noiseless decisions and branch metrics; ``det_exact*``: every LLR and
                       decision against the bit-exact detector model, and the pass length bound
                       (``det_exact_gaps`` with long input gaps that hold the cores between periods);
                       ``det_exact_global*`` and ``det_global*``: the same at 24 lanes on 24 and 6
                       cores, with the pass length and the rate of records back to back
Interleave buffer      ``ilv``: every LLR at its circulant and offset, erasures, export, global pass,
                       two receptions at full rate, loads and exports of both decoders at once,
                       two overlapping global passes and an abort of either, records whose start
                       comes while the previous record's trailing words still arrive, and a gate
                       that falls inside its record
Decoder                ``ldpc*``: random codewords; ``ldpc_exact*``: every decision, extrinsic value
                       and cycle count against the bit-exact decoder model
Scheduler              ``sched``, ``sched_s2``: admission, grants in deadline order to the bank and
                       both decoders, two global passes in flight, deadlines, output checks, and
                       each completion's erasure count over its record's 4,724 words
Adaptation             ``adapt_*``: capture and replay, histogram counts
Plant                  ``plant_*``: the SystemVerilog plant against its Python twin
=====================  ==============================================================================

Use case 3 in the unit testbench
--------------------------------

The timing-recovery testbench measures use case 3 on the unit with the plant
in front of it. Every read is a whole sector with 2% RMS jitter and white
noise at 30 dB, and every read is its own playback, so the plant gives it
its own jitter and noise. Each of the 32 starting phases (24 across the bit
from -0.5 T, and 0.49, 0.495, 0.499 and 0.4999 T each way) is read 16 times
at +0.2% and 16 times at -0.2%, always cold (zone frequency not known).

The figures come from the plant's record of the sampling instants, never
from the unit. For each phase and offset the testbench sums the squared
phase errors and the sample counts of all 16 reads over preamble bits 128 to
191, and the acquisition figure is the RMS of that sum. The tracking figure
is taken the same way over record bits 192 to 37,711. Beside them it prints
each read's own RMS over both spans, the worst read and the number of reads
at 3% of T or more. A phase and offset passes when its acquisition figure is
below 3% of T and its tracking figure below 5% of T. Every read must also
stay below 5% of T through the sector and keep the lock rule of the
timing-recovery specification (section Lock), which the testbench applies to
the error against the bit grid held over the last 16 preamble bits.

The 32 phases are split over eight tests that can run side by side:
``tr_uc3_N`` takes every eighth phase from phase ``N``, at both offset
limits, with a plant seed of its own. Each writes its reads to
``uc3_reads.txt`` in its run folder. ``make tr-uc3-unit`` runs the eight tests
and then ``dv/unit/tr/uc3_summary.py``, which recomputes every figure from
those files and prints one line per phase and offset. It fails on a missed
figure, as the tests do, and also when a part is missing, did not finish or
holds fewer than 16 reads of a phase.

Python tests
------------

``test_code_tables`` checks the base matrix (structure, girth 8, adjacency,
balance), the interleave (bijection, bursts, banks) and the sync-mark
distances. ``test_model_codec`` checks the codec model against galois and
zlib. ``test_det_model``, ``test_ldpc_model`` and ``test_plant_model`` check
those models against worked examples and independent forms.
``test_signal_model`` checks the floating-point signal path and measures use
case 3 on the documented timing loop, where the acquisition tests are known to
fail.

Coverage
--------

``make coverage`` builds the unit testbenches and the top level in Verilator
with line and branch coverage and runs chosen unit and top-level tests in one
runner on every core, the longest first. ``scripts/merge_coverage.py`` then
merges the data of every test that passed or is a known issue. A test whose data is
missing, a test that fails and is not a known issue, and a build that does not
finish all fail the target. Points are merged by source position, so a line
reached from a unit testbench and from the top level counts once. Only the
design files of the units' file lists are counted, not the checkers, bind
files or testbenches. A line point is one block of statements and a branch
point is one arm of an ``if``, ``case`` or ``?:``. The target is 90% of both
over the design. Every exclusion is a line range in
``rtl/lint/coverage_exclude.txt`` with its reason, and the merge fails when a
range no longer starts with its recorded text or matches no point.

The top level is built once, with its default parameters. Points are merged
without their parameters, and over all 68 unit tests the builds at the
parameter corners reach no point that the default builds miss. Verilator inlines every test
task of the testbench into one function of about 150,000 lines of C++ (11 MB),
and an optimized compile of the build had not finished after more than five
minutes. That function is alone in a file of over 4 MB, so
``rtl/lint/coverage_build.mk`` compiles such a file without optimization and
the rest of the build at ``-O1``. ``host_regs`` then ran in 66 s against 225 s
with every file at ``-O0``, and wrote the same coverage data. The build took
19 minutes on two cores that also built and ran the unit tests. The runner
stretches every time limit by ``COVERAGE_TIMEOUT_SCALE`` (3). Only the
top-level tests that reach lines or cover points that the unit tests miss
are run (``COVERAGE_TOP``). We chose them greedily by the points each adds to
all unit tests and the tests already chosen. The top-level tests so chosen
reach 2,749 of the 2,815 points (lines, branches and cover points) that all
tests together reach. The unit tests that add the other 66 were chosen the
same way (``COVERAGE_UNIT``), 11 tests in 7 builds instead of 68 tests in 35
builds, and ``COVERAGE_UNIT=all`` runs every one. The long random and queue tests
(``host_random``, ``host_queue_full``, ``host_reset_phase``) are left out,
because they ran past their time limits in the unoptimized build, so what they add was
not measured.

Cover points
~~~~~~~~~~~~

The cover points are SVA ``cover property`` statements in
``dv/tb/kr_cover.sv`` and ``dv/tb/kr_cover_sched.sv``, bound into the block by
``dv/tb/kr_cover_bind.sv`` in every top-level build. ``make coverage`` reads
their counts from the merged coverage data, and fails if one was not hit and
is not named in the known-issues list as ``cover/NAME``.

======================================  =====================================================
Cover points                            Event
======================================  =====================================================
``c_status_*``                          A completion status beat with each of the ten status
                                        codes
``c_frame_sm1``, ``c_frame_sm2``        A completion with mark SM1 and with mark SM2
``c_read_ok_sm2``, ``c_redecode_ok``    A READ that delivers data framed on SM2, a REDECODE
                                        that delivers data
``c_refused_opcode``,                   A refused packet with a bad opcode, and with a bad
``c_refused_fields``                    field or length
``c_error_*``                           Each error bit of the sequencer set, a read gate in a
                                        replay and both gates at once counted apart
``c_freq_writeback``                    A read writes its zone frequency back
``c_freq_write_in_read``,               A software write of the read's zone frequency during
``c_freq_write_at_start``,              the read, in its start cycle, in the cycle of the
``c_freq_write_meets_writeback``,       write-back, and of another zone during the read
``c_freq_write_other_zone``
``c_deadline_decoder_round``,           A deadline that aborts a decoder round, a global
``c_deadline_global_pass``,             pass, a job waiting for either engine, or a job still
``c_deadline_waiting``,                 receiving, and one that finds the job past its last
``c_deadline_receiving``,               round
``c_deadline_after_last_round``
``c_free_last_round``,                  A slot freed on entry to the last round, on
``c_free_converged``,                   convergence, on SYNC_LOST and at a deadline
``c_free_sync_lost``,
``c_free_deadline``
``c_decoder_last_live``,                A job on the last decoder, and a job on every
``c_decoders_all_live``                 decoder at once
``c_reset_ch_*``, ``c_reset_host_*``    A channel or host reset during a write, a read, a
                                        replay, a decoder round, a command packet, a
                                        completion packet, an APB access, and (channel only)
                                        a high gate
======================================  =====================================================

Figures
~~~~~~~

The figures below come from the coverage step of one ``.ci/run`` on a clean
clone of the landed code, on 8 cores with nothing else running (750 s). Every
test started from random flop values, and all 33 tests ran to their end and
passed, except ``unit/tr_kick``, a known issue.

=================  =================  =================  ==============================================
Unit               Lines              Branches           Notes
=================  =================  =================  ==============================================
Common             100.0% (33/33)     100.0% (42/42)
Host interface     97.8% (44/45)      98.6% (71/72)
Sequencer          97.5% (115/118)    100.0% (176/176)
Write formatter    96.7% (117/121)    100.0% (150/150)
Front end          100.0% (76/76)     100.0% (68/68)     function arms that Verilator never counts
                                                         are excluded
Timing recovery    94.1% (160/170)    98.2% (218/222)
Detector bank      100.0% (114/114)   100.0% (162/162)
Framer             100.0% (68/68)     99.1% (107/108)
Interleave buffer  100.0% (116/116)   99.0% (208/210)
Decoder            97.8% (88/90)      99.2% (131/132)
Scheduler          97.8% (134/137)    99.5% (193/194)
Adaptation         99.4% (154/155)    99.2% (129/130)
Top level          100.0% (1/1)       100.0% (2/2)
Total              98.1% (1220/1244)  99.3% (1657/1668)  target 90% of both
=================  =================  =================  ==============================================

Verilator does not count an ``if`` arm or a ``case`` arm that ends in
``return`` inside a function, although the arm runs. On a small function an
arm that ran 18 times counted 0. Such arms in the front end's saturation and
square-root functions are therefore excluded, as were the detector core's and
the constant functions before them.

Of the 56 cover points, 55 are hit. ``c_deadline_waiting`` is not, and it is
named in the known-issues list: since the bank takes every job that waits for
it, no coverage test has a deadline while its job waits for an engine (the
job of ``sys_deadline`` that used to wait now takes the bank and is aborted in
its pass, which ``c_deadline_global_pass`` counts).

System tests
------------

The system tests read sectors the way a drive does: many in a row, at full
rate, under completion backpressure, with hard sectors, deadlines,
asperities and lost marks. ``dv/tests/system/system_case.py`` writes each
sector with the codec model, sets the plant's knobs for it, and generates the
operation list. The testbench plays the list, takes completions as they come
in a process beside the gates, and records the true sampling phase of every
read from the plant. The full-rate tests send up to four more sector pulses
after the last read, as a drive's servo does, so that every read meets its
deadline pulse. The testbench stops them once the last completion is in,
because a pulse then has no job left to act on. The check step then runs the
floating-point read model
on the ADC words that the block took and applies the rules below.

Every read must keep these rules:

* Data comes only with status OK, and it equals the written bytes.
* Completions come in command order, with the command's ID and LBA.
* Per SNR point the block fails at most two reads more than the model.
* DEADLINE appears only on a sector that the model also fails.
* At the end ERR_STATUS is clear (so no OVERFLOW), CNT_GATE_IGNORED is 0 and
  the CH_ERROR interrupt bit is clear.
* The timing loop holds lock, except on a read that is expected to fail.

Lock is judged on the plant's record over record bits 192 to 37,711. In
``make uc1``, ``make uc4``, ``make uc6`` and the ``sys_uc3`` tests the
testbench writes the position of every sample (``+phase_dump``), and the
check applies the lock rule of the
timing-recovery specification (section Lock) with the model's own code: an
RMS error above 10% of T over any 1,024 consecutive samples, or a mean above
0.5 T over any 64, against the bit grid that the loop held at the end of the
preamble. The shorter tests keep the record's coarser form, where a read has
lost lock when one of the aligned 1,024-bit windows has an RMS sampling error
above 10% of T, or when position minus sample number changes by a whole bit
over the span. The span of an asperity and the 128 bits after it are left
out there, because the loop coasts through it on purpose. In the run's
summary each failing read is put in one class, for block and model alike:
lock lost first, then DECODE_FAIL, DEADLINE, or other (SYNC_LOST, CRC_FAIL,
TAG_MISMATCH). A read that loses lock is a block failure even when the block
delivers it or the model fails the same samples.

The SNR points are those of ``make operating-points`` with the decoder's
check scale of 7/8: 17.75, 17.81 and 17.92 dB for the 30%, 10% and 1%
points, so the use case 5 asperity runs at 18.92 dB.
Every generate step and long run takes the 1% point as a parameter
(``--snr``). The clean stretch
before SM2 in the preamble asperity tests (256 bits, and half of it) is
likewise our own choice until that specification states the bound
(``--clean``).

================================  ==========================================================  ==============================
Test                              What it checks                                              Covers
================================  ==========================================================  ==============================
``sys_full_rate``                 Eight reads at the 1% point with a sector pulse every       Use case 4 (short)
                                  4,736 cycles and ``tready`` random at 40%, each against
                                  the model
``sys_full_rate_margin``          Twelve reads at 30 dB at full rate in a zone whose          Use case 4; interleave
                                  deadline is two sector pulses. Each converges in its        buffer, Scheduler contract
                                  first round and frees its slot long before its second
                                  pulse, so every read must decode. A receive path that
                                  falls behind the media by a little every sector fails
                                  here within a CI run.
``sys_queue_full``                Sixteen READs fill the descriptor queue before the first    Interface: Commands, Gates
                                  gate, then all are read at full rate at 30 dB and must      and the sector pulse; use
                                  decode                                                      case 4
``sys_hard_sector``               Six reads at 30 dB at full rate. The third has 300 data     Design review R1
                                  bits inverted on the media, so no round decodes it. It
                                  must end DECODE_FAIL after three global iterations, as
                                  the model does, and the others decode.
``sys_late_converge``             Eight reads at full rate with ``tready`` random at 15%.     Design review R4
                                  The third is played at 17.62 dB, below the 30% point,
                                  and drawn so that the model, on the plant's samples at
                                  ideal timing, decodes it only in its third global
                                  iteration. The block must decode it in its third global
                                  iteration, the model must use all three on the block's
                                  own samples (it may still fail, because it fails sectors
                                  near the 30% point that the block decodes), and no
                                  OVERFLOW may occur.
``sys_deadline``                  Six reads at full rate. The first three have 300 inverted   Design review R11; corner
                                  data bits, and the third sits in a zone whose deadline is   case of a decode that
                                  two sector pulses. The third meets its deadline at the      overruns its deadline
                                  pulse before the fifth gate, as the first meets its own,
                                  while the second still holds its slot and the fourth is
                                  received, so the fifth read can only start in a slot freed
                                  at that pulse. The third ends DEADLINE with the status
                                  beat alone, the first two fail as in the model, the last
                                  three decode, and no gate is ignored.
``sys_asperity_data``             A 1,000-bit asperity over record bits 5,000 to 5,999 at     Use case 5
                                  1 dB above the 1% point: decodes on SM1, with 1,120 to
                                  1,136 erased samples
``sys_sm1_lost``                  SM1 with three bit errors at the 1% point: framed on SM2,   Use case 5
                                  decodes
``sys_asperity_sm1_long``         A 1,000-bit asperity from preamble bit 150 over SM1 into    Corner case of an asperity
                                  data block 0, 1 dB above the 1% point: framed on SM2,       over the sync mark; timing
                                  decodes, 1,112 to 1,144 erased samples                      review T1
``sys_asperity_preamble``         A clean read at +0.2% offset gives the zone its             Design review R10; timing
                                  frequency. Then an asperity from the gate over the          review T1
                                  preamble and SM1 leaves 256 clean bits before SM2:
                                  framed on SM2, decodes
``sys_asperity_preamble_short``   The same with 128 clean bits: SYNC_LOST or DECODE_FAIL,     Design review R10; timing
                                  the status beat alone                                       review T1
``sys_track_pos``,                2% jitter at the 1% point, +0.2% offset from start phase    Use case 3; corner case of
``sys_track_neg``                 -0.495 T and -0.2% from 0.495 T, cold reads: RMS sampling   the offset at its limit with
                                  error below 3% of T over preamble bits 128 to 191 and       the worst phase; timing
                                  below 5% of T over record bits 192 to 37,711                review T2
``sys_uc3_pos``,                  Three cold reads at 30 dB with 2% jitter, at +0.2% from     Use case 3; corner case of
``sys_uc3_neg``                   -0.4999 T and at -0.2% from -0.25 T, the phases with the    the offset at its limit with
                                  largest acquisition figure on the model. ``make tr-uc3``    the worst phase; design
                                  writes them to a case file that the test reads, and the     review W1
                                  test fails if the file is missing or a line is not
                                  understood. Software clears zone 0's frequency word
                                  before the second and third read. Every read must decode
                                  with the written data and keep the lock rule
                                  (``+phase_dump``), with below 5% of T over record bits
                                  192 to 37,711. The RMS over preamble bits 128 to 191,
                                  taken over the three reads, must be below 3% of T. Each
                                  read's own figure is printed.
``sys_asperity_sm1_cold``         The asperity of ``sys_asperity_sm1_long`` on a cold read.   Corner case of an asperity
                                  Its outcome is logged; it fails today (a known issue)       over the sync mark
``sys_small_spaced``              The smallest build (``DET_CORES`` 6, ``GLOBAL_CORES`` 6,    Design review U5
                                  ``DEC_CPC`` 1) with a sector pulse every 10,000 cycles
                                  reads a sector that converges in its third global
                                  iteration, as the model does
``sys_zero_seed_read``            The LBA whose seed would be zero, written by the block and  Corner case of the zero seed
                                  read back at 30 dB: data correct. The write is compared
                                  bit-exact with the write model, and the check shows that
                                  the payload taken with a zero seed would differ.
``sys_gate_gap``                  25 reads at 30 dB at full rate, alternating between zone    Interface: Gates and the
                                  1, whose target is mis-set to (16, 24, 0, -24, -8), and     sector pulse; zone
                                  zone 0 at the reset target. Each gate rises 3 cycles        profiles; use case 3
                                  after its sector pulse and stays high until 1 to 12
                                  cycles before the next one rises, and the plant puts the
                                  preamble 0, 16 or 64 bits after the gate. Every low time
                                  occurs once after a read of each zone, and every lead four
                                  times. Every read must complete OK with the data written,
                                  and every zone 0 read must keep the lock rule and stay
                                  below 5% of T over record bits 192 to 37,711. The check
                                  also verifies from the ports that the pulses were 4,736
                                  cycles apart and each low time was as planned.
``sys_gate_gap_small``            Seven reads of the same kind on the smallest build          As above; design review U5
                                  (``LLR_W`` 5, ``FIR_TAPS`` 8, 6 and 6 cores, one
                                  circulant per cycle) with a sector pulse every 10,000
                                  cycles. Each gate stays high (up to 9,999 cycles) until
                                  1 to 12 cycles before the next one, which the interface
                                  specification allows, as it sets no longest gate.
                                  Software clears the frequency word of the zone read next
                                  but one during each read, so every read starts cold and a
                                  frequency written back after a long gate (see
                                  ``sys_gate_long``) cannot decide the outcome.
``sys_gate_long``                 Four reads of zone 0 at 30 dB with a sector pulse every     Interface: Gates and the
                                  10,000 cycles, each gate held 9,000 cycles, far past its    sector pulse, zone
                                  record. Every read must decode with the written data,       frequencies
                                  keep the lock rule and stay below 5% of T, so the zone
                                  frequency that a read writes back at its record's end
                                  must serve the next read.
================================  ==========================================================  ==============================

In the three gate-gap tests the testbench plans every pulse and gate of the
run ahead and drives them from one process that counts ``clk_ch`` edges, and
a monitor records when the block sampled each pulse and each rise and fall
of the gate. The plant is loaded for the next read in the cycles between one
gate's fall and the next one's rise, and each read's phase record is taken
at its fall. The timing of zone 1 reads is printed but not judged, because a
mis-set target also misleads the decisions of the timing loop. A read that
does not complete OK is also read by the floating-point read model on its
own ADC words under its zone's target, and the outcome is printed beside it.
Every low time from 1 to 12 cycles at each of the three leads, after a read
of each zone (73 reads, 70 to 90 s of simulation), runs outside ``make
test`` as ``sys_gate_gap_sweep`` (``make system-long``).

Two long runs stay outside ``make test``. Both read as a drive does after
power-up. Every run is one simulation that starts from reset, so the zone
frequency register holds its reset value and only the block's own write-back
sets it, and the plant runs at a frequency offset at the limit of the
requirements (+0.2% or -0.2%). Every read starts from its own random phase,
with white noise only, as at the operating points.

``make uc1`` reads ``UC1_SECTORS`` sectors (200 by default) at each of the
three points in ``UC1_SNR``, in runs of ``UC1_RUN_READS`` reads (20 by
default, so ten runs share a point). The runs of a point alternate between
+2,000 and -2,000 ppm, starting with +2,000, and the last run of each point
adds one read at a wrong LBA that block and model must both reject.
``UC1_SIM_JOBS`` runs are simulated at a time. Zone 0's frequency word is
read after every read, so the check marks each read as cold or as started
with the zone frequency known. Each run's check writes one
line per read to ``check.log`` in its folder, and the sweep prints one line
per point: reads, model failures (all, and on the reads that kept lock),
block failures with lock losses included, the excess over the model on the
reads that kept lock, lock losses, DEADLINE, OVERFLOW, wrong data, the
wrong-LBA read and the simulation time per read. A point fails on an excess
above two, any lock loss, any wrong data, an OVERFLOW or ignored gate, or a
wrong-LBA read that either side accepts. ``UC1_RUNS`` limits a sweep to
the runs it names (run 0 is the first), with the seeds that the whole sweep
gives them, so that a long sweep can be split over processes by point
(``UC1_SNR`` with ``UC1_SEED`` raised by 1,000 for each earlier point) and by
run. Such a part prints the same lines but no verdict on the use case.

``make uc4`` reads ``UC4_SECTORS`` sectors (64 by default) at full rate at
``UC4_SNR`` (the 1% point, the last of ``UC1_SNR``) in one run, at +2,000 ppm
for an even ``UC4_SEED`` and -2,000 ppm for an odd one, with eight READs
queued ahead of the gates, then one read at a wrong LBA, under the rules
above. It also prints the counts of block and model failures, lock losses,
DEADLINE and OVERFLOW, and the outcome of the wrong-LBA read, which both
sides must reject. Both targets run the model reads ``MODEL_JOBS`` at a time.
The full-rate tests and ``make uc4`` print a table with one line per read
(gate and completion cycle, their distance, status, iterations, mark, erased
samples, the model's status and iterations on the same ADC words, and the
class of a miss with whether the model fails too), then one line per rule
with ``held`` or ``NOT HELD``. The table and the rules are printed from what
the simulation logged even when it ends with an error, and a rule whose data
is missing is not held.

The figures below come from ``make uc1 UC1_SNR="17.75 17.81 17.92"
UC1_SECTORS=200 UC1_RUN_READS=50``, four runs of 50 reads per point, split by
point and run over four simulations at a time on a shared machine, with the
per-point lines printed by the sweep's ``--check-only`` over the twelve runs
together, and from ``make uc4 UC4_SNR=17.92`` at both offset limits. A run of 50 reads took 10
to 47 minutes of simulation (11 to 57 s a read, depending on the machine's
load), and the check of a run another 2 to 12 minutes. The 65 full-rate
reads of ``make uc4`` took 12 minutes at +0.2% and 15 minutes at -0.2%, the
build included.

Only cold reads lost lock: of the 21 reads that started with the zone
frequency unknown, 9 lost lock, all of them from bit 192, the first sample
after the preamble, and none of the 579 reads that started with the zone
frequency known lost it. A cold read that loses lock can leave the zone
frequency unwritten, so the next read is cold too (run 1 at 17.92 dB lost
reads 0 to 2 that way), and a cold read that keeps lock does not always
write it back either. The model fails the samples of 6 of the 9, and the
block decodes 3 of them. Both use cases fail on these lock losses, while the
count of block failures stays within 2 of the model at every point. Every
other read that the block fails, the model fails too, and the block decodes
many reads that the model fails, because the model scales the check
messages by 7/8 without the decoder's rounding. In these runs the lock monitor still refused every
read whose integrator had reached ``FREQ_LIMIT`` while it tracked. It now
looks only at the integrator at the end of the read, and the runs have not
been repeated since.

=====================================  ================================  ===============================================  ================================================
Figure                                 Target                            Result                                           Measured by
=====================================  ================================  ===============================================  ================================================
Use case 1 at 17.75 dB, 200 reads      block failures at most 2 above    block 7: 3 lock losses (run 0 read 0, run 2      ``make uc1 UC1_SNR="17.75 17.81 17.92"``
from reset in four runs of 50 (runs    the model's on reads in lock,     read 1, run 3 read 0, all cold, the last two     ``UC1_SECTORS=200 UC1_RUN_READS=50``,
0 and 2 at +0.2%, 1 and 3 at -0.2%)    no lock loss                      decoded), 1 DECODE_FAIL and 3 SYNC_LOST that     with ``UC1_SNR=17.75 UC1_SEED=1`` and
                                                                         the model fails too; model 85 (84 on reads in    ``UC1_RUNS`` per process
                                                                         lock); excess -77; no DEADLINE, OVERFLOW or
                                                                         wrong data; the wrong-LBA read rejected by
                                                                         both (CRC_FAIL)
Use case 1 at 17.81 dB, as above       as above                          block 1, a lock loss (run 1 read 0, cold,        as above, ``UC1_SNR=17.81 UC1_SEED=1001``
                                                                         decoded); model 25 (24 on reads in lock);
                                                                         excess -23; no DEADLINE, OVERFLOW or wrong
                                                                         data; the wrong-LBA read rejected by both
Use case 1 at 17.92 dB, as above       as above                          block 6: 5 lock losses (run 0 read 0, run 1      as above, ``UC1_SNR=17.92 UC1_SEED=2001``
                                                                         reads 0 to 2, run 3 read 0, all cold, all
                                                                         failed by the model too) and 1 SYNC_LOST that
                                                                         the model fails too; model 9 (4 on reads in
                                                                         lock); excess 2; no DEADLINE, OVERFLOW or
                                                                         wrong data; the wrong-LBA read rejected by both
Use case 4, 64 reads at full rate at   no OVERFLOW, DEADLINE only where  block 1 failure, a lock loss (read 0, cold,      ``make uc4 UC4_SNR=17.92``
17.92 dB from reset at +0.2%           the model fails, no lock loss     from bit 192, decoded), model 0; no DEADLINE,
                                                                         OVERFLOW or ignored gate; completions in
                                                                         order; the wrong-LBA read rejected by both;
                                                                         loads: bank 55.6%, decoders 37.8% and 35.5%
Use case 4, 64 reads as above at       as above                          block 4 failures, all lock losses (read 0,       ``make uc4 UC4_SNR=17.92 UC4_SEED=1``
-0.2%                                                                    cold, 4 bits slipped, DECODE_FAIL as in the
                                                                         model; reads 1 to 3 from bits 217, 192 and
                                                                         504, decoded); model 2 (read 0, and read 52,
                                                                         which the block decodes); no DEADLINE,
                                                                         OVERFLOW or ignored gate; the wrong-LBA read
                                                                         rejected by both; loads: bank 54.9%, decoders
                                                                         37.5% and 35.9%
=====================================  ================================  ===============================================  ================================================

Saturated LLRs at the shortened positions are not visible at the block's
ports, because a completion carries neither the syndrome nor the decisions of
circulant 171. The decoder's checker therefore asserts that the posterior of
circulant 171 is never read, nor written by an update, and that a round which
converges had all 24 layers checked with zero parity and no changed decision
in its last iteration. It forms that parity itself from the hard decisions as
each layer reads them. ``read_low_snr_covers`` fails when either check was
never reached. The decoder's exact testbench drives circulant 171 to the most
negative code and compares every output with the model, whose decisions there
are 0, and ``unit/ldpc`` feeds random values into it.

Adaptation and use case 6
-------------------------

The adaptation unit is checked against ``dv/model/kr_adapt_model.py``, which
we wrote from the adaptation specification. The model follows the LMS
section update for update in integer arithmetic, so the unit testbench
compares taps and target exactly. It also carries the baseline and AGC
formulas of the front-end specification, which give the FIR input ``a`` of a
sector from its ADC words, and a Wiener solver (least squares with SciPy over
a range of delays). The Python tests in ``dv/tests/adapt`` check the model
against the AGC example of the front-end specification, against window sums
computed sample by sample, against ``numpy.linalg.lstsq``, and show that the
specified update, given correct decisions, brings 12 taps from a single unit
tap to within 0.5 dB of the Wiener solution on a Lorentzian channel. A last
test closes the model's LMS around the decision-feedback slicer of the
timing-recovery specification on the plant model at PW50/T 2.8 and 30 dB:
from the nominal reset taps (1.94 dB above the Wiener solution) it reaches
0.38 dB after one sector and 0.19 dB after two with ``DECIMATION`` 3 and
``TAP_MU`` 3. With ``TAP_MU`` 0 the same run drifts back up after the first
sector, and on one top-level capture the taps went to zero, so the top-level
tests use ``TAP_MU`` 3.

Unit tests
~~~~~~~~~~

The unit testbench ``dv/unit/adapt`` drives the ports of ``kr_adapt``
directly. For the LMS it closes a small front end around the tap port: a
Lorentzian channel at PW50/T 2.5 with white noise gives the FIR input, the
testbench filters it with the taps in force (profile taps from the start, then
every tap load, applied from the word taken three edges before the load) and
sends the written bits, delayed by the best equalizer delay, as the decisions.
Every edge's port values go to ``lms_trace.txt``, and ``check_lms.py`` builds
the unit's stream from them as the specification aligns it, replays starts,
resets and register writes through the model in edge order, and requires
every tap load at its edge with the model's taps, the target port at every
start and every LMS register read to match.

=====================  ==============================================================================
Test                   What it checks
=====================  ==============================================================================
``adapt_capture``      Capture and replay timing and contents, arm, clear, reset (unchanged)
``adapt_hist``         Error histogram counts, register map, ``slverr`` outside the map (the new
                       LMS and LLR histogram registers are mapped)
``adapt_lms``          Reset values, then six sectors: taps from a unit tap with the full error
                       and 64-word windows (2,048 words); taps and target carried on with the
                       sign of the error, 8-word windows, 15% decision gaps, a 6-word asperity
                       flag, the target written off its best value first and read in mid-sector;
                       a new profile with a tap write, a ``TAP_FREEZE`` and a full register read
                       in mid-sector; a start that follows at once with updates still in the
                       pipeline; taps and target written near their limits with the largest
                       steps, so that about 120 updates saturate; a reset in mid-sector and a
                       read right after it. About 190 tap loads and 150 register reads are
                       compared. The taps read back after the first sector must also
                       be within 1 dB of the Wiener solution of that sector's stream (0.40 dB).
``adapt_lms_taps8``,   The same at ``FIR_TAPS`` 8 and 16 (``LLR_W`` 5 and 7)
``adapt_lms_taps16``
``adapt_llr``          LLR histogram against the testbench's own count at the edge of every read:
                       sector mode over 2.5 sectors with 40 reads in traffic, a clear (sector count
                       kept), more than 65,535 LLRs of one magnitude accumulated and the first
                       snapshot after the switch back saturated at 0xFFFF, a reset in traffic and
                       the sector count restarting from it. Random valid and ready.
``adapt_llr_w5``,      The same at ``LLR_W`` 5 and 7
``adapt_llr_w7``
=====================  ==============================================================================

The 32-bit saturation of the live LLR counters is not reached in simulation
and is not tested.

Top-level tests
~~~~~~~~~~~~~~~

These tests run the read interpreter of the read tests with a few operations
of their own (``dv/tests/adapt``). Sectors are written by the codec model
straight into captures that the plant plays, and the profile has the Wiener
taps of the read tests, except in ``adapt_lms_short``. Every completion is
logged and checked after the run. A completion with status OK must carry the
written data in every test.

=========================  ==============================================================  ==========================
Test                       What it checks                                                  Covers
=========================  ==============================================================  ==========================
``adapt_target_redecode``  A READ with capture under the target with its polarity          Use case 6, re-decode
                           reversed fails (SYNC_LOST, since the detector inverts every
                           bit while timing recovery is unaffected). The read model on
                           the same ADC words fails with that target and decodes with
                           the right one. Software writes the right target and a
                           REDECODE delivers the written data. Its twin
                           ``adapt_target_redecode_low_snr`` does the same at 18.92 dB,
                           the 1% point plus 1 dB.
``adapt_capture_held``     A second captured READ replaces a held capture and a READ       Corner case: capture
                           without the flag keeps it. The REDECODE at the second LBA       request while a capture
                           delivers the second sector, and at the first LBA fails as the   is held
                           sector format predicts for the first seed (CRC_FAIL). After
                           five sectors the LLR histogram bins sum to 37,712 and the
                           bins above ``2^(LLR_W-1) - 1`` read 0.
``adapt_target_lms``       The same failed read, then the right target written to          Use case 6, re-decode
                           LMS_TARGET with ``TARGET_EN``, ``TARGET_FREEZE`` and
                           ``CARRY``: LMS_STATUS shows it applied and the REDECODE
                           delivers the data. Software copies LMS_TARGET into another
                           zone's profile, whose target was also reversed. With
                           ``TARGET_EN`` clear a REDECODE in zone 0 runs on its own
                           target and fails again, and one in the other zone decodes.
``adapt_redecode_empty``   A REDECODE with nothing captured completes SYNC_LOST and sets   Corner case: REDECODE
                           REPLAY_EMPTY; a capture afterwards replays and decodes          with nothing captured
``adapt_reset_replay``     A channel reset during a replay: no completion for the          Corner case: channel
                           REDECODE, ADAPT_STATUS at 0, then a REDECODE replays zeros      reset during a replay
                           (SYNC_LOST) and a new capture decodes on replay
``adapt_lms_short``        Use case 6, short: LMS from the default taps over a live read   Use case 6
                           and two replays on a PW50/T 2.8 channel at 30 dB, where the
                           default taps start more than 1 dB from the Wiener solution
=========================  ==============================================================  ==========================

Use case 6 measurement
~~~~~~~~~~~~~~~~~~~~~~

The taps are read after the live read and after every replay. The check
derives the FIR input of the sector from the captured ADC words with the
model's front end (as a replay feeds them, with the loops started at word 0),
takes the written bits as the decisions and the profile's target as the
goal, and solves the Wiener equalizer with SciPy over the data after the
first 1,024 bits. The figure is the equalizer error of the read-back taps at
their best delay, in dB above the Wiener error, and it must be 0.5 dB or less
after the last replay. The same bits played through the model plant at the
bit centres give the Wiener error of a read without timing error, and a
capture more than 3 dB above it has slipped and fails the run. The written
bits stand in for the block's decisions, which are not visible at the ports.

``make uc6`` runs the nominal plant (PW50/T 2.5) and a PW50/T 2.8 plant, each
at the 1% point of use case 1 (17.92 dB) and 30 dB, with six replays per
point, ``DECIMATION`` 3 and ``TAP_MU`` 3. It is outside CI, and
``adapt_lms_short`` runs the 2.8 plant at 30 and 17.92 dB with two replays in
CI. Each run starts from reset, so
its first live read finds the zone frequency unknown. The testbench writes
the sample positions of every live read, and a live read that breaks the
lock rule fails the run. ``make uc6`` ends each point with one more replay
under the last taps, frozen (``TAP_FREEZE`` with ``CARRY``). For every point
the check prints the outcome of the live read and of each replay beside the
model's read of the same captured words with the default taps, the taps
after the live read and the taps after the last replay. The model's signal
path is floating point, so a single sector near an operating point may go
either way, and the two are not required to agree.

The last ``make uc6`` ran at the 1% point of the model's earlier check scale
(``make uc6 UC6_SNR="17.76 30"``) and gave the figures below. The tap figures
are in dB above the Wiener solution of each capture, and use case 6 holds at
every point. The run fails on the lock of the live read at 17.76 dB on the
2.8 plant, which is in the known-issues list. It has not been run at 17.92 dB.

==========  ======  =======  =========  ===========  =================================  ======================
PW50/T      SNR dB  Default  Live read  Last replay  Live read, worst 1,024 samples     Frozen replay, model
==========  ======  =======  =========  ===========  =================================  ======================
2.5         17.76   0.25     0.02       0.04         9.0% T, held (cold)                DECODE_FAIL, DECODE_FAIL
2.5         30      0.46     0.20       0.24         4.1% T, held                       OK, OK
2.8         17.76   0.23     0.03       0.05         10.2% T from bit 32,928, lost      DECODE_FAIL, DECODE_FAIL
                                                     (cold)
2.8         30      2.13     0.21       0.11         4.6% T, held                       OK, OK
==========  ======  =======  =========  ===========  =================================  ======================

The same cold read on the 2.8 plant with ``TAP_EN`` clear, and so with the
default taps throughout, peaks at 7.5% T (a scratch run with the same plant
seed and simulator seed), so the rise comes with the LMS moving the taps
during the live read.

The reads at 17.76 dB end DECODE_FAIL on the live read and on every replay
while their taps meet use case 6, and the cause lies in the taps, not in the
block. The LMS converges to the minimum-error taps at that noise level (a main
tap near 131, against 148 for the default taps and 153 for the taps with which
use case 1 defines its points), and these taps cost the detector more than the
margin of the 1% point, where 0.14 dB separates the 30% and 1% points. On the
captured words of a live read at 17.76 dB, taken after a 30 dB read had
written the zone frequency back, the model decodes with the default taps and
with the taps of use case 1, and fails with the adapted taps as the block does
(``make uc6 UC6_SNR="30 17.76" UC6_PASSES=1``). Scaling the adapted taps up by
5% or 10% did not recover that sector, so the loss is not their gain alone (a
scratch run of the read model). Through the model's timing loop, with the zone
frequency known, at 0 ppm and 17.76 dB, the same 20 sectors failed 0 times
with the taps of use case 1, 3 times with the default taps and 20 times (one
of them with lock lost) with the adapted taps of that read (also a scratch
run, not a make target). In ``adapt_lms_short`` the replays at 17.92 dB frame
on SM2 for the same reason, and the live read and both replays end
DECODE_FAIL, as the model's reads of the captured words do. The model,
reading the captured words with the adapted taps, misses SM1 and frames on
SM2 as the block does, and with the default taps it frames on SM1. On the 2.8
plant the 1% point is not an operating point, because the same noise per sample meets a wider pulse, and the model
fails those captures with the default taps too. The cold live read and the
zone frequency were ruled out, because a live read that held lock by the rule
failed in the same way, and the target (the profile's reset target) and the
capture (the words that the model reads are the block's own ADC words) were
checked as well.

Mixed traffic, resets and random starts
---------------------------------------

The mixed tests run writes, reads and REDECODEs through one block, with a
reset of one clock domain in the middle of a read. Like the read tests,
their generate step (``dv/tests/mixed/mixed_case.py``) writes an operation
list for the testbench and the completions it must see. The expected status
of every command comes from the interface specification and the sector
format: a read at the written LBA returns the written bytes, a read at
another LBA gets the status that descrambling with that LBA's seed gives,
and a REDECODE decodes the held capture at its own LBA or, with no capture
held, replays zeros and ends SYNC_LOST. The check step compares every write
capture with the write model bit for bit, as the write tests do.

A reset in these tests comes in the middle of a READ with capture, with a
WRITE and a REDECODE queued behind it. From the first ``clk_host`` edge
after the release, channel or host registers are read back to back until
one read is not refused, and the next command waits at the port to be
offered from that edge on. The phase interpolator model accepts one step of
``pi_code`` to 0 while a channel reset is marked, which the interface
specification allows. Every top-level test marks it, from the fall of
``rst_ch_n`` to 16 edges after its rise, and so at power-up too.

=========================  =====================================================  ==========================
Test                       What it checks                                         Covers
=========================  =====================================================  ==========================
``mixed_reset_channel``    Channel reset in mid-read. No completion for the       Interface: Channel reset
                           read or the two queued commands. The first channel     alone; review R7
                           read after the release is refused at least once and
                           then returns the reset key. A WRITE offered from the
                           first cycle after the release is taken with the
                           reset key, written bit-exact and read back, and a
                           REDECODE then finds no capture (SYNC_LOST,
                           REPLAY_EMPTY). ``pi_code`` stays at 0 for the PI
                           latency plus two edges after the release.
``mixed_reset_host``       Host reset in mid-read. The read runs to its end,      Interface: Host reset
                           its completion is dropped and counted in               alone; review R6
                           CNT_EPOCH_DROP, the queued commands vanish. A read of
                           DRIVE_KEY_LO from the first cycle after the release
                           returns the kept key with no PSLVERR. A REDECODE
                           offered from that cycle decodes the kept capture,
                           and a later READ with a reused ID completes.
``mixed_reset_pulse``      One ``clk_ch`` cycle of channel reset in mid-read,     Review T4
                           with the read gate falling. The same checks as
                           ``mixed_reset_channel``, and ``pi_code`` at 0 for
                           the PI latency plus two edges once it has returned
                           to 0. The WRITE offered from the first cycle after
                           the reset is either taken whole, or cut because
                           its first beat was taken before the host side
                           closed its ports, in which case CNT_IN_DROP counts
                           the rest and the test sends it again.
``mixed_random_s1``        Six random steps on a fixed seed after one write:      Interface: Commands,
                           writes, reads at the right and a wrong LBA, reads      Completions, Resets;
                           with capture followed by a REDECODE, REDECODEs, and    review R6, R7
                           channel and host resets in mid-read, with 40%
                           ``tvalid`` gaps and 40% ``tready`` on the streams.
                           Every kind of step comes at least once.
``mixed_random_s2``        The same with another seed, from a random two-state    Requirements: random
                           start of the block's flops (``init=random``)           initial state
``mixed_zone_change``      Reads in zones 0, 1 and 0 at -0.1% frequency offset.   Interface: Zone
                           Every ZONE_FREQ word reads 0 at first, a read writes   frequencies
                           back its own zone only, with KNOWN set and FREQ
                           within 40% of minus the code's drift (+4,194), or
                           within 100 ppm where there is no offset.
``mixed_freq_write``       A software write to ZONE_FREQ0 during a read of zone   Interface: Zone
                           0 stands after the read. A REDECODE leaves it          frequencies, Requests
                           unchanged, and the next read writes back its own.      that meet
``mixed_lead_max``         A READ with capture and a REDECODE with the read       Review T5
                           gate 64 bits ahead of the preamble, the largest lead
                           (``+plant_gate_offset=64``): both OK with the
                           data.
``mixed_reset_decode``     A host reset in mid-WRITE packet with a READ offered   Requirements: each
                           in the first cycle after it, host and channel resets   reset alone in mid-
                           while a READ decodes, and a host reset during a        traffic
                           REDECODE replay. Every completion is as the model
                           expects.
``mixed_gate_errors``      A read gate during a replay (GATE_CONFLICT, halt, the  Interface: Errors,
                           queued command FLUSHED), clearing error and interrupt  Counters
                           bits, QUEUE_RESTART, the sector, command, completion,
                           ignored-gate and flush counters, and a write gate
                           held through a channel reset, which is a new gate
                           that finds the queue empty.
=========================  =====================================================  ==========================

The three timing tests are written from the revised interface
specification of the timing unit (Zone frequencies, and the read-gate lead
under Gates and the sector pulse). Until that revision is in the block they
fail and are listed as known issues.

The tests take these readings where the specification leaves a choice:

* A servo that resets the channel in mid-read lets the read gate fall with
  a one-cycle reset, and keeps the gate high through a longer one only
  while the reset lasts, so the channel never leaves reset under a high
  read gate.
* After a host reset alone, a channel register answers without PSLVERR,
  because the channel is not down.
* A one-cycle channel reset ends before the host side has closed its
  ports, which it may do up to four host cycles after the fall, so a packet
  offered right after it may be cut.
* ``pi_code`` may jump to 0 within 16 ``clk_ch`` edges after a channel reset
  is released. For a one-cycle reset that bound covers the host side's
  four cycles to close its ports.

Random start
~~~~~~~~~~~~

The coverage build starts every test, unit and top-level, from random flop
values drawn from the test's seed (Verilator's random reset). In the
simulator, a test list entry with ``init=random`` runs the block from random
values through its two-state mode (see ``tools/``), and the other tests start
from unknown values. A test that fails only from random values points to
state that relies on its initial value, and that is fixed in the RTL.

The testbench drives both resets high at time 0 and low 1 ps later, so every
flop reset directly by them sees an edge. A flop whose reset is low from
time 0 sees no edge in an event simulator and keeps its random value up to
its first clock edge, where its reset branch runs. That is harmless behind a
reset synchronizer, which holds its fanout in reset at that edge. The
channel core reset is the exception: its input is a decode of flops, so the
release flop could start high with the input low, and the core would take
the first ``clk_ch`` edge out of reset. The core reset is therefore gated with
its input level, and the reset checker fires if the core is out of reset
while that input is low.

Testbench state must not depend on a start value either, and the testbench
judges nothing during the power-on reset. The monitor flop that opens a
write capture is two-state, because a random start value would open a
capture at the first edge and overwrite the first capture that the generate
step has written. The probes that count resets finding a decoder busy skip
the power-on reset, where the flop they read still holds its start value.

Verilator and the bring-up testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In Verilator, several nonblocking writes from one process to one signal,
or to elements of one packed array, in one time step did not leave the last
value written, and two testbench processes woken by one edge ran in another
order than in the simulator. The interleave buffer's and the decoder's
bring-up testbenches therefore build each beat in a local variable and write
every port once per step, and the interleave buffer's global bank model
counts its output beats in the process that drives them. ``unit/ilv`` and
``unit/ldpc`` now pass in Verilator and in the simulator.

Long random runs
~~~~~~~~~~~~~~~~

``make mixed-long`` runs the random mixed test for 30 steps on two more
seeds (``dv/tests/mixed/long_tests.txt``), outside CI, in about three
minutes each. On main's RTL the seed-12 run passes. The seed-11 run fails
one read with capture and its REDECODE with DECODE_FAIL at 30 dB, where
every other read passes, which points at a loss of timing lock on that read
(the REDECODE replays the same bad samples).

Errors, deadlines and resets
----------------------------

These tests reach the cover points that the other top-level tests miss
(``dv/tests/errors``). Their generate step (``error_case.py``) reuses the
mixed tests' operations, writes every sector with the codec model straight
into a capture that the plant plays at 30 dB, and gives the expected status
beat of every completion and the data of every OK read. A few probes inside
the block count the events that each test is meant to reach, and a test
fails when its event did not happen as often as planned. The same probes
time the software writes of the zone-frequency test, as described below.

======================  ==========================================================  ==============================
Test                    What it checks                                              Covers
======================  ==========================================================  ==============================
``err_deadline``        Seven reads with a deadline of one pulse in three zones,    Scheduler: Deadline; corner
                        each deadline pulse being the next sector's pulse. It       case of a decode that overruns
                        finds the first job receiving (DEADLINE with the mark and   its deadline while the next
                        no iterations), the second in its first round (DEADLINE,    sector streams
                        no iterations), the fourth in its global pass (DEADLINE
                        after one round of four) and the sixth, in a zone of one
                        global iteration, in its last round (DECODE_FAIL after
                        one round of four). Each is the status beat alone, the
                        slot is freed once for each of the first three, and the
                        easy sectors after them decode.
``err_redecode_gate``   A REDECODE at the head and a READ behind it. The read       Interface: Gates and the
                        gate judged in the sector pulse's cycle gets GATE_EMPTY     sector pulse, Halt, Requests
                        and both complete FLUSHED. Judged one and two cycles        that meet
                        later it gets GATE_CONFLICT, the REDECODE completes from
                        the capture and the READ is FLUSHED. Each time HALTED,
                        the CH_ERROR interrupt and the counters, then
                        QUEUE_RESTART. A sector pulse in the cycle after a gate
                        that starts a READ with a REDECODE behind it: no replay
                        during the reception, and the REDECODE runs on the next
                        pulse. Read gates first sampled at the last replayed word
                        and one edge later are ignored with GATE_CONFLICT, and one
                        two edges later starts the READ, which completes.
``err_overflow``        Seven READs at full rate with the completion stream held:   Interface: Gates and the
                        six bind every result buffer, so the seventh gate finds     sector pulse, Halt; design
                        one free buffer for one read in flight. OVERFLOW and        review R5
                        HALTED, the CH_ERROR interrupt, one gate ignored, the six
                        reads complete with their data and the seventh FLUSHED
                        behind them. After QUEUE_RESTART a new READ runs on the
                        next gate.
``err_freq_write``      A sector built by the codec model with a good CRC under     Interface: Status codes,
                        the command's seed and a tag that is not its LBA: status    Requests that meet
                        TAG_MISMATCH alone. During that read zone 1's word is
                        written (both it and the read's write-back are stored).
                        Then zone 0's word is written in the start cycle of a read
                        of zone 0, and again in the cycle of a read's write-back.
                        Each time the software value stands.
``err_reset_decode``    A host reset while a failing last round runs: the read      Interface: Host reset alone,
                        runs on, CNT_EPOCH_DROP counts it and a READ offered from   Channel reset alone
                        the first cycle after the release completes. A host reset
                        with that READ's completion part-way through the port:
                        the next READ's completion is the first packet after it,
                        whole. A channel reset while a round runs: nothing
                        completes and the channel registers read their reset
                        values.
======================  ==========================================================  ==============================

A software write reaches the channel some edges after the APB access
starts, and a read gate's rise or fall reaches the sequencer's start or the
timing unit's write-back some edges later. The zone-frequency test measures
both offsets (the write on a scratch write of zone 7 just before, the gate
offsets on every gate) and places the write and the gate edge so that both
land in one cycle.

The tests take these readings where the specification leaves a choice:

* A read gate refused with OVERFLOW is an ignored gate like the others, so
  it halts the queue and the READ at the head completes FLUSHED.
* A deadline pulse that finds a job past its last round leaves it alone, so
  the job completes with the status of that round.
* A host reset during a completion packet drops the rest of that packet.
  Whether CNT_EPOCH_DROP counts such a packet is not stated, and it is not
  checked.

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per harness in ``dv/formal``, in
parallel, and prints one line per proof with its result, its method and its
depth. It is part of CI. A proof that fails, times out after five minutes or
cannot run fails the target, unless the known-issues list names it as
``formal/NAME``, in which case it is reported as known. Each harness drives
the block from free inputs, restricted only by the block's stated contract
with its neighbours, and states each property as an immediate assertion. The
same property is written as concurrent SVA in a bound checker, which runs in
every simulation.

=====================  ==========================================  ==================  ==============================
Proof                  Property                                    Method              Simulation assertion
=====================  ==========================================  ==================  ==============================
``kr_ilv_map``         The interleave of the package maps the      k-induction,        ``a_interleave_bijection``,
                       media bits one to one onto the circulant    unbounded, depth 3  ``a_media_entries``,
                       bits other than circulant 171. A group                          ``a_media_banks``
                       column is one LLR word. Every address                           (``kr_ilv_map_sva``)
                       function of the interleave package is one
                       to one and gives the bank and address of
                       the specification. The 2 words of an
                       inline beat, the 3 words of a global beat,
                       24 consecutive group entries, the 24 rows
                       of a column and the 16 words of a decoder
                       beat each fall in distinct banks. The
                       24-lane media map gives every data lane
                       the group and entry of its own media
                       index.
``kr_seq_queue``       Every allocated descriptor retires exactly  k-induction,        ``a_retire_in_order``,
                       once, in allocation order. The queue has    unbounded           ``a_count_bound``
                       its full 16 entries, because the depth is                       (``kr_seq_checker``)
                       a package constant.
``kr_async_fifo``      At depth 2, with both clocks free, every    PDR, unbounded      ``a_wr_level``,
                       written word is read once and in order.                         ``a_rd_level`` (level only)
``kr_sched_jobs``      A slot has at most one holding job, the     k-induction,        the slot-holder and slot-table
                       slot table agrees with the job records, a   unbounded,          assertions,
                       read starts only on a free slot, and the    depth 2, 8 jobs,    ``a_start_free_slot``,
                       two decoders and the two global passes      2 decoders,         ``f_load_slot``, ``f_pass_slot``,
                       touch only a slot that the table gives      2 passes            ``a_slots_apart``,
                       them, never the same one. A read picked                         ``a_no_lost_job``,
                       at its start stays in exactly one job                           ``a_cpl_outstanding``
                       record until its one completion.                                (``kr_sched_checker``)
``kr_det_acs``         Two states whose newest ``k`` bits differ   induction step and  ``a_spread_bound``
                       have metrics within ``k`` branch ranges,    base case, so       (``kr_det_acs_checker``)
                       so the spread stays within ``4R``, for any  unbounded
                       branch metrics within one range per step.
                       ``kr_det_acs_backward`` proves the same
                       for the backward recursion.
=====================  ==========================================  ==================  ==============================

One run of ``make formal JOBS=3`` on a shared machine (load average about
15 on 8 cores) passed all six proofs in 86 seconds. The scheduler proof took
about 10 seconds of that.

Together the queue proof and the job-record proof cover a sector from its
descriptor to its completion. The queue hands out and retires entries in
order, and the scheduler neither drops nor repeats a read that it started.
The scheduler's completions leave in job order, not start order, and the
sequencer matches them to queue entries by tag, so the order itself rests on
the queue proof. That every read completes at all is a liveness property and
is not proved. The deadline is what bounds it in the design.

The queue and FIFO harnesses follow one item, picked freely as it enters,
which alone carries a marker bit. We count the items ahead of it, and an
item leaving must carry the marker exactly when that count is zero. Since
the pick is free, this covers every item, so nothing is lost, duplicated or
reordered. The queue never looks at the fields it stores, so one marker bit
stands for all of them. The queue proof holds the sequencer to its contract
(no allocation when full, no retirement before the entry is ready, no start
or underrun without a head), and leaves completions, seeds, packet ends and
flush marks free. Both resets of the FIFO are released once at the start, so
resets in mid-traffic are left to the unit testbench.

The scheduler harness runs ``kr_sched_jobs`` with its reception tracker,
both decoders' round controls and the global bank engine. It models the sequencer as
admitting a read or replay one cycle before it starts on the offered slot,
with a tag that no unfinished read holds. The decoder loads in one unbroken
stretch after its start, gives its hard decisions only after the load and
its done only after them, and each of the two decoders has its own such
model. The interleave buffer takes its two pass contexts in turn and gives
a context's done only for a pass that was started in it, also after an
abort. Its ready and every other input are free. The induction
closes with a handful of invariants that tie the engines and these
models to the job records, once per decoder where they concern a decoder.
Among them, a job is on at most one decoder or pass, and a live engine holds exactly
one job. They name these parts of the scheduler, which a rework must keep or
rename in the harness:

* in ``kr_sched_jobs``, the job and slot-owner state codes, ``state_q``,
  ``slot_owner_q``, ``is_idle``, ``holds_slot``, ``job_slot``,
  ``job_q[].tag`` and ``older_q`` (the age order must stay antisymmetric
  between live jobs, or two jobs can both be first and the grant is their
  OR);
* in the picks ``u_picks``, the completion register's ``cpl_valid_q`` and
  ``cpl_job_q``;
* in each decoder's round control ``u_engines.g_decoder[d].u_dec``, the state
  codes, ``state_q``, ``live_q``, ``job_q``, ``job_index`` and ``load_req_q``;
* in the global bank engine ``u_engines.u_bank``, ``busy_q``, ``live_q``, ``job_q``
  and ``next_q``, one entry per pass context. The start register's slot is
  that of the last pass started.

Granting one job to both idle decoders at once, planted in a copy, fails the
induction.

The interleave harness checks the package's ``ILV_SKEW`` with the
interleave formula of the sector format specification. It calls the
interleave package's address functions, the ones the RTL calls, and
compares them with the formulas of the interleave buffer specification,
which the harness writes out itself: sample word ``w`` in bank ``w mod 4``,
LLR word ``(c, b)`` in bank ``2b + c mod 2``, entry ``l`` of group ``g`` in
bank ``l mod 32`` of half ``g mod 2``, and row ``11 (k - p) mod 32`` of
column ``p`` in bank ``k``. It runs the RTL of ``kr_ilv_media_map`` at the
global bank's 24 lanes, with its straddle and group-end flags. The data start
is held to the record (``D0`` at most 328) and the reader stops at the last
beat, as both readers do. The rule that a beat never holds data of both
blocks holds with no lane to spare, because the mark is exactly 24 bits
long. A row function with 13 in place of 11, planted in a copy, fails the
base case.

The detector proof checks the pairwise bound, which implies the spread bound
of the detector bank specification, section Path-metric arithmetic, and is
inductive on its own. It is run for both recursions at ``LLR_W = 7``, where
the margin is smallest. The harness proves the induction step on
``kr_det_acs`` itself: any start vector that meets the bound and any branch
metrics within one range give next metrics that meet it. The start vector of
a step is the all-zero vector after a reset, a clear or a zero start (which
the harness checks against the bound too), a loaded vector from a warm-up
recursion of the same kind (assumed to meet it), or the metrics of the step
before, so the bound holds at every step. A k-induction of the same bound
over the flops did not finish in ten minutes with yices, boolector or
bitwuzla, nor PDR in six, because the solvers had to work out from the
modulo-4,096 metrics that the assumed vector lies in one window. The harness
therefore writes the start vector as state 0's metric plus a 13-bit offset
per state, with the bound on the offsets, which is the same set of vectors.
ABC's ``bmc3`` then proves all 120 pairs in about 75 seconds. A planted fault
that drops the sign extension of one branch metric fails it, while taking
the larger candidate instead of the smaller keeps the bound, as the argument
predicts. The FIFO checker asserts pointer levels
only, so the order of the data is checked in simulation by the scoreboard of
the FIFO unit testbench, not by a concurrent assertion.
