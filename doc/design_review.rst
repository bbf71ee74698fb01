Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later from the requirements and the plan
by a second reviewer. Each finding below was shown with a concrete failing
case. The last column names the test or run that would fail if the fault came
back, or says that none exists yet.

First review
------------

=====  ==============================================  ========  ==================================================  ==============================
Id     Failing case                                    Severity  Fix                                                 Covered by
=====  ==============================================  ========  ==================================================  ==============================
R1     With three slots, sector N+3's read gate finds  High      Four slots, and a slot is freed once the decoder    Slot-table assertions in the
       every slot held, so a hard sector loses its               has loaded it for the last round                    scheduler checker and the
       third global iteration                                                                                        slot-access checker at the
                                                                                                                     top, ``unit/sched``,
                                                                                                                     ``unit/ilv``,
                                                                                                                     ``top/sys_hard_sector``,
                                                                                                                     ``top/sys_late_converge``,
                                                                                                                     ``make formal``
R2     Zero-phase start landed after bit 128           High      Estimate on raw ADC samples, predict the phase at   ``unit/tr`` (known issue: 6 of
                                                                 the step, frequency from a later window             32 starting points miss)
R3     A global pass on 8-wide ports takes at least    High      16-wide sample, a-priori and LLR streams on both    ``unit/det_exact`` (16-wide
       4,968 cycles, so three iterations miss the                detector bank instances                             ports, pass length bound),
       deadline                                                                                                      ``top/sys_late_converge``
R4     Result buffers run out at full rate with no     High      Six result buffers bound at convergence, admission  ``unit/sched``, one-user and
       backpressure                                              at read start counts reads in flight                admission assertions in the
                                                                                                                     scheduler checker,
                                                                                                                     ``top/sys_full_rate``,
                                                                                                                     ``top/sys_late_converge``,
                                                                                                                     ``make uc4``
R5     An OVERFLOW completion had nowhere to live      High      The descriptor queue is also the completion queue   ``top/host_queue_full``,
                                                                                                                     ``top/host_queue_depth``
R6     After a host reset, queued commands from        High      Drop unstarted commands, reset the parser, advance  ``top/host_reset_host``
       before it still ran                                       an epoch and discard old completions
R7     The input port took beats while the channel     High      Close the ports from registers before the channel   ``top/host_reset_channel``
       was in reset, and the rest of a cut packet                enters reset, drop a cut packet to ``tlast``
       was parsed as a command
R8     The inline lag is about 320 cycles, not 60      Medium    Budget uses the real lag                            ``unit/det_exact`` (296 cycles)
R9     Export took 196 cycles because the channel      Medium    The decoder keeps a copy of the channel LLRs        ``unit/ldpc_exact_*`` (export
       LLRs lived only in the slot it writes                                                                         beats timed)
R10    An asperity in the acquisition windows loaded   Medium    An asperity ends the estimate, and a read with no   ``unit/tr_zone_freq``,
       a garbage frequency                                       clean preamble pulls in on the zone frequency       ``top/sys_asperity_preamble``
R11    A deadline abort raced the read start in the    Medium    Aborts happen at the sector pulse, before any       ``unit/sched``,
       same pulse                                                read gate                                           ``top/sys_deadline`` (the next
                                                                                                                     read starts in the slot that
                                                                                                                     the pulse frees)
R12    Framing offset and mark used had no per-slot    Low       Slot metadata                                       ``top/read_sm2_frames`` (mark
       home                                                                                                          used in the completion)
R13    A normalizing subtract in the add-compare-      Low       Modulo path metrics with a proved spread bound      Spread assertion in
       select loop may not close at 480 MHz                                                                          ``unit/det*``; the formal
                                                                                                                     proof of the bound is open
R14    The SM2 delay line had 24 bits of margin        Low       Size it with mark-detector latency and lane         ``unit/sync*`` (SM2 framing)
                                                                 alignment
R15    A greedy shift choice cannot reach girth 8      Low       Hill-climbing search, girth checked by a test       ``pytest/...test_code_tables``
=====  ==============================================  ========  ==================================================  ==============================

Second review
-------------

=====  ==============================================  ========  ==================================================  ==============================
Id     Failing case                                    Severity  Fix                                                 Covered by
=====  ==============================================  ========  ==================================================  ==============================
S1     One ignored gate makes every later write land   High      The queue halts on an ignored gate or a refused     ``top/host_write_gate``,
       one sector off with good status, and a                    packet, flushes queued commands with FLUSHED and    ``top/host_bad_cmd``
       refused WRITE slips the other way                         ignores gates until software restarts it
S2     A 64-code acquisition step shortens one         High      At most 16 codes per cycle, and the channel clock   Slew assertion in ``unit/tr``,
       ``clk_ch`` cycle to 1.95 ns, below the                    is constrained to 2,046 ps                          2,046 ps in the SDC
       signed-off period
S3     A channel reset during read output joins two    High      The host side holds an offered beat and closes a    ``top/read_cut_output``,
       sectors in the host's buffer                              cut packet with a ``tuser`` beat                    ``top/host_cut_output``
S4     A later sector takes the free global bank and   Medium    The bank is reserved for the earlier-deadline       ``unit/sched`` (bank order A,
       the earlier one misses its deadline                       sector while it runs or waits for a round that is   A, B)
                                                                 not its last
S5     Sector spacing a little above full rate cuts    Medium    The deadline counts from the sector's own pulse,    ``unit/sched_spacing``
       the deadline by a whole sector                            four pulses, and a replay starts after a pulse
S6     ``tready`` dropped asynchronously makes the     High      Synchronize the raw channel reset, close the ports  ``top/host_reset_phase``
       tracker and the master disagree on a beat                 from registers, then let the channel into reset
=====  ==============================================  ========  ==================================================  ==============================

Timing-recovery revision
------------------------

The revised timing-recovery part of the plan (decision device, acquisition
window, frequency kept per zone, asperity handling) was reviewed the same way
from the requirements and the revised plan.

=====  ==============================================  ========  ==================================================  ==============================
Id     Failing case                                    Severity  Fix                                                 Covered by
=====  ==============================================  ========  ==================================================  ==============================
T1     An asperity over preamble bits 100 to 1,099     High      No acquisition update from a word before its        Hot-word assertion in the
       reaches the unit's flag after its raw words,              asperity state is known (the unit checks the raw    timing checker, ``unit/tr``,
       so acquisition takes saturated angles and the             words itself), an asperity in the preamble ends     ``top/sys_asperity_sm1_long``
       clean bits 0 to 99 are thrown away, and the               the estimate and the loop coasts to SM2
       sector ends SYNC_LOST
T2     The acquisition latency budget did not close:   High      Raw-word-to-code path stated in the timing          ``unit/tr`` and the model's
       a start at half a bit still had a 16-code                 specification, first step planned with the drift    acquisition tests
       error at preamble bit 128                                 direction, least-squares fit of every clean word
T3     The inline bank's decisions lag about 300       Medium    A windowed 16-state Viterbi in the timing unit,     ``make tr-lock`` (model),
       cycles, and the loop coasts on the preamble's             decision delay below 40 cycles with the front end   ``unit/tr_viterbi``
       frequency for thousands of bits
T4     A short channel reset lets the channel logic    Medium    The channel logic stays in reset for the PI         ``top/mixed_reset_pulse``,
       run through the PI's short cycle                          latency plus two cycles after the raw release, and  release-delay assertion in the
                                                                 a pulse of any length is a full reset               reset checker
T5     A read gate that rises early pushes the         Medium    The gate may rise up to 64 bits before the          ``top/mixed_lead_max``,
       sector's tail out of the slot and the capture             preamble, and the receive stream, slots and         ``unit/sync`` (leads 0 to 80),
       buffer                                                    capture hold a read record of 4,724 words           ``unit/fe_preset``
=====  ==============================================  ========  ==================================================  ==============================
