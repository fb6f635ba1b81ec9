=========
Test plan
=========

The block is verified at two levels. The hardest units have a testbench of
their own, and the top-level testbench checks everything that the ports show
against one transaction-level reference model written from the specification.
Every test is self-checking, runs on a fixed seed, and ends with a line
``RESULT <name> checks=<n> errors=<m>``. ``make test`` runs every test under
the simulator and again under Verilator.

Top-level environment
=====================

The testbench in ``dv/tb`` drives ``kt_top`` through four front-end macro
models, an APB4 host and an AXI4 memory model. Its monitors report every APB
access, every macro event and every change of ``irq_o`` to the reference model
in ``dv/model``, which predicts each of them and every result word bit for
bit.

The macro model works in real time. Each channel has 256 taps drawn uniformly
from 27 to 63 ps, a metastability window of a few picoseconds around the clock
edge, bubbles near the transition, a 32-bit Gray event counter that a test can
preset, disarm races and a free-running calibration oscillator. The input has
a frequency, an offset, drift, jitter and an optional stop time. The model
records every true edge time it captured, so the testbench also checks stamps
against true time (within the nominal table's error while the block is
uncalibrated) and counts against true event counts.

A cycle watchdog ends every test that runs past its budget, as a failure.

Unit testbenches
================

==============  ==========================================================================
Testbench       What it checks
==============  ==========================================================================
kt_timebase     every output in every cycle against a cycle model: tick spacing, boundaries,
                deferral and merging, timeout disarm, switch at the first boundary at or
                after w + 2, start at w + 3, stop with disarm and token, reset window, coarse
                count preset and wrap; three latencies at once; random commits with resets
kt_capture      popcount with bubbles, overrange, Gray wraps, 48-bit extension and wrap,
                spacing flag, tokens behind arms, by-stop marking, reset discard window,
                fastest response rate; kt_calib's nominal lookups and table path
kt_seq          kt_stamp and kt_seq together: stamp assembly and latency, markers, every
                sequencing rule (boundary, no-signal, gap, stop, switch, edge change,
                timed-out switch, no-data) and job order under arbitration; a pair that
                alternates between time interval and gate-by-partner totalize with
                old-epoch re-arms answered after the switch (R5-3); timeouts that only
                flag the open gate missed in every mode and the gap after it (R6-2, R6-4,
                R8-2, R8-7); old-epoch empty TRIG records after a switch (R8-5); the old
                and the new partner's records before A's late switch stamp (R7-3, R8-4);
                a new-mode gate held behind a late regression job (R6-3); tick stamps
                of the old or the new partner between a gate-by-partner channel's switch
                and its switch stamp, when it becomes B of its partner, changes mode or
                counts on a new partner (R8-8)
kt_regs         the register map, every reachable refusal code and its order, shadow
                locks, disjoint commits, W1C against set, window snapshots, irq timing,
                resets with accesses in the first cycle after them; PAIRING of self
                partners and unpaired B, ROOM at the exact cycle of a return (R4-10, R5-6)
kt_regs_header  the C header's offsets, fields and codes against kt_pkg
kt_fin          binary64 and fixed-point results of thousands of random and constructed
                jobs (exact ties both ways, exact quotients, saturation, dn = 0) against
                exact wide-integer arithmetic; queue, order and reservations; the
                hand-over (taken cycle, held staging register, jobs of all three
                sources in one cycle, each source at its spacing), full load and a
                stop storm under ROOM
kt_fin_budget   kt_fin under the jobs of the design review R6-2 input: four regression
                channels, each with one flagged gate and one block closed early per 960
                cycles, boundary stamps deferred, for 40 windows; no job meets a full queue
kt_ram          RAM wrappers and the reset synchronizer
kt_ref_model    the reference model's own arithmetic against hand-worked cases, including
                time interval classes of a B record whose epoch is newer than A's loaded
                one but not A's active one (class other)
kt_ref_stream   the model's stream merge (ties, markers, the 2^64 wrap), its ring check
                against every kind of faulty ring, the mode values and the statistics
                block rules, all against hand-worked cases
==============  ==========================================================================

Top-level tests
===============

The list is ``dv/tests/top_tests.txt``.

=============================  ==============================================================  ==========
Test                           Scenario                                                        Review row
=============================  ==============================================================  ==========
recip_one                      one channel in reciprocal mode, read over APB
recip_four                     four channels at once with random settings
freq_range                     inputs from 10 kHz to 400 MHz events
limits                         S = 96 cycles and 10 us gates
edge_sweep                     an edge swept across a clock edge in 1 ps steps
edge_near_clock                edges within one tap of a clock edge, both sides
count_wrap32                   the 32-bit event counter wraps mid-gate                         DR-2
count_wrap48                   the extended count wraps at 2^48                                DR-1
ts_wrap64                      the coarse count starts just below 2^48, so stamps wrap 2^64    DR-1
no_signal                      the input stops mid-gate and comes back
stop_mid_gate                  a stop commit mid-gate gives exactly one partial result
commit_change                  commits change S, G and the edge at boundaries                  DR-12
commit_rules                   every reachable refusal code, disjoint pending commits          DR-6, DR-11
spacing                        a response gap beyond the spacing limit                         DR-2
reset_traffic                  resets with arms outstanding, access and commit after each      DR-8
random_init                    traffic after a start from random register contents
stop_after_timeout             a commit whose switch arm times out, then a stop                R2-4
stop_four                      back-to-back stops on four channels                             R2-6
ftb_commit                     F changed by a global commit naming every running channel       R2-5
reserve_storm                  stop and start commits back to back on every channel            DR-4, R2-6
commit_random                  random commits on four channels under load
stream_four                    four channels at 1 MS/s, memory at one beat in four with 5 us   R2-3
                               stalls; every record of both rings checked, nothing lost
stream_wrap                    the stream across the 2^64 timestamp wrap with commits          DR-1
ring_full                      software stops reading, a commit while the ring is full, then
                               the overflow record accounts for every dropped record
ring_change                    the stream ring moved three times with bursts in flight;        R2-3
                               OLD_HEAD and the old ring's last records
ring_slverr                    SLVERR on the stream ring: HEAD, DMA_ERR, the other ring goes
                               on, a ring change restarts it
ring_decerr                    the same with DECERR on the result ring
reset_burst                    resets with bursts in flight, an APB access and an AXI          DR-8
                               handshake in the first cycle after each
tail_race                      tail writes at random moments against head updates
stream_overflow                a one-page ring and a slow memory: loss, LOST and overflow
                               records
mode_ratio                     ratio with offset, drift and jitter, exact against B's gates
mode_ratio_stopped             ratio with B's input stopped
mode_interval_30ns             time interval with B 30 ns behind A                             DR-3
mode_interval_*                B before A plus holdoff, 0 ns, and a fast B flagged ambiguous   DR-3
mode_partner_commit            commits that change B's edge and the holdoff under a pair       DR-5
mode_pulse_*                   pulse width at a 15 ns pulse, at several duties on four         DR-10
                               channels, an input that stops, a disable mid-gate, an edge
                               change, and streaming at S = 287 and 288
mode_epoch_purity              commits that change the partner's edge and holdoff in time      DR-5
                               interval, pulse width and gated totalize
mode_interval_rearm_commit     a commit that keeps B's edge with B's re-arm outstanding; the   R3-3, R4-6
                               old-epoch re-arm answers after A's switch stamp, never pairing
calib_ti_partner               B of a time interval pair takes its run's calibration arms in   R3-2, R5-4
                               quiet slots and swaps, no ambiguous result on a clean input
commit_rules_holdoff           a time interval holdoff above S_f + TIMEOUT is refused          R3-4, R4-9
mode_fin_storm                 stop and start storm in regression mode, three channels at      R3-1
                               10 us gates and a commit at every boundary
mode_room_cap                  ROOM's cap of eight reservations
mode_pulse_fast_tick           pulse width at S = 96 and S = 520 on a 100 kHz square wave,     R4-1
                               every gate holds measurements
mode_interval_rearm_chain      B's re-arms counted per tick of A after R3-3 switches and       R4-3
                               while A times out
mode_interval_rearm_edge       R3-3 with B's edge changed, the first measurement pairs B's     R3-3
                               first new-edge edge or gate 0 is ambiguous
mode_interval_to_pulse         a time interval pair turned into reciprocal and pulse width     R4-4
                               while B's re-arm is still to go out, steered so that it goes
                               out after B's switch arm (also a drifting form, _drift)
mode_interval_b_pause          B pauses over three ticks of A, its merged tick arm goes out    R5-1
                               late and pairs after the event count check
mode_interval_partner_move     commits that move A's partner between two channels while the    R5-1
                               old partner's re-arm is out
mode_interval_late_fast_b      B at 24 MHz back from a pause 3 cycles before A's threshold,    R5-2
                               its late tick arm pairs with skipped edges, ambiguous
mode_interval_rearm_late_tick  the same with B's tick arm behind a re-arm that waited          R4-3
                               across A's tick
mode_interval_trig_ahead       B's tick capture and its re-arms all before A's stamp of the    R5-5
                               tick: ahead TRIG records
mode_interval_to_total         a time interval pair turned into reciprocal and gate-by-        R5-3
                               partner totalize while B's re-arm is still to go out
mode_interval_old_partner      A moves between partners at a switch whose stamp comes 410      R7-3
                               cycles late, the old partner's answer in between is past the
                               threshold, before it or empty
mode_interval_new_partner      the same move, with the new partner's first edge after A's      R7-3, R8-4
                               switch past the threshold, taken by its own last tick arm
                               (ignored) or by its switch arm (ahead), before the old
                               partner's answer pairs
mode_interval_old_empty_cal    the same move with the old partner's answer empty, while a      R7-3
                               calibration run on the new partner takes the slots that the
                               ended measurement frees before A's switch stamp
mode_total_to_partner_b        a gate-by-partner counted channel made B of its own partner,    R8-8
                               the partner's old-epoch stamp swept across the window between
                               the counted channel's switch and its switch stamp
mode_interval_empty_other      B's re-arm of tick m - 1 times out while measurement m waits,   R7-1
                               B's late tick arm or its re-arm pairs (S = 960, TIMEOUT = 480,
                               H = 700)
mode_ratio_fast_b_stream       streaming ratio with B at 24 MHz and A at 1 MHz at S = 96, and  R7-4
                               a 24 MHz gate-by-partner counted channel, no re-arm of either
                               B and exact records per tick
mode_pulse_stop_trigger        pulse width stops written r + 7 to r + 14 after an r1           R7-6
                               response, the trigger of w + 1 dropped and no arm after w + 1
commit_rules_pairing           PAIRING for a time interval or ratio channel naming itself or   R5-6
                               with an unpaired B, ratio refused and time interval accepted
                               with a disabled B, SPAN's 10 s limit on the own SAMPLE of a
                               partner-armed channel
mode_room_exact                a stop and a start written again after each ROOM refusal, on    R4-10
                               four channels, every ROOM outcome predicted exactly
mode_regression_to_recip       ten switches of a regression channel to reciprocal beside       R6-3
                               three regression channels, inputs paused so that kt_lsq holds
                               two samples per channel at the switch and the next tick times
                               out, gate 0 closing at its boundary after the old regression
                               job, results in the order they leave kt_fin
nosignal_budget                four regression channels at S = 96, G = 10 and TIMEOUT = 16     R6-2
                               on an input with one pulse per tick that misses every third
                               pulse, each closing one gate per 960 cycles, flagged missed or
                               no-signal, with 7 or more samples
nosignal_pulse_room            three pulse width channels whose every measurement times out,   R6-4
                               beside a regression channel, and commits of all four written
                               while kt_fin holds ordinary jobs, every ROOM answer predicted
nosignal_modes                 five layouts that hold every mode, switched by commits, with
                               edges dropped mid-gate, at boundaries, at switch arms and over
                               two ticks so that a no-signal event finds no gate open
nosignal_burst                 two regression and two reciprocal channels at S = 96 and G =    R8-1
                               10 whose boundary arms wait for an edge across the next
                               boundary, so that three gates of every channel close within
                               one tick, in each of eight rounds
order_into_regression          a ratio channel switched into regression and into time          R6-3
                               interval while its B answers late and kt_seq's staging
                               register is busy, results of every channel in gate order
order_hold_envelope            a ratio channel switched into regression and back as soon as    R8-3
                               ROOM takes each commit (S = 96, G = 10), B silent so that the
                               ratio job waits at every first regression close, and a pause
                               that bunches that close with two samples behind it
calib_triggered_deferred       background calibration beside B of a time interval pair at      R5-4
                               S = 96 and a gate-by-partner counted channel, both with ticks
                               deferred by their triggered arms, then the partner silent
                               for 240,000 cycles and no calibration arm on the counted
                               channel until the partner answers again
review_partner_burst           three channels count in gate-by-partner totalize on a channel
                               at S = 960 and G = 1, and every input pauses after the
                               partner's tick stamp, so the counted trigger, the partner's
                               waiting stamp, its merged arm and the next tick close four
                               gates of every counted channel within one partner tick, in
                               each of eight rounds with the offsets swept
review_partner_burst_stop      review_partner_burst with a stop of the counted channels
                               written right after the third or fourth close of each round
review_interval_burst          time interval at S = 96 and G = 10 beside three regression
                               channels, A's input paused across two boundaries so that
                               three boundary stamps with their intervals reach kt_lsq
                               within a few dozen cycles; every job timed from its closing
                               record into kt_fin and to its result
switch_leader_stop_join        a commit stops a leader, puts its follower on its own schedule
                               and makes a third channel follow that one, written so that
                               all three are free in w + 2; both switches in w + 2, the
                               third's old gate short, PENDING clear by w + 120
switch_leave_partner_join      a commit makes a leader follow another channel and puts its
                               follower on its own schedule, with the other channel starting
                               (all switch in w + 3) or running with a boundary of the
                               leader's own schedule before its switching boundary, where a
                               calibration run wants the waiting follower, which takes no
                               calibration arm in w + 2 and later ones only in slots whose
                               spans hold no tick of either schedule; then two pairs swap
                               crosswise, all four switches in one cycle
switch_stop_tick_gate          a leader stopped by a commit written two cycles before its
                               boundary tick, its follower moved to a starting channel; the
                               follower's gates of the old epoch carry rising indices
switch_trigger_chains          B of a time interval pair at 10.9 to 12 MHz re-armed in chains
                               while A's input is silent, then running, with B's deferred
                               tick arm free in the cycle a trigger of B is driven
switch_counted_cal             a counted channel and its partner swap roles while a
                               calibration run wants the counted channel, no calibration arm
                               of it from its switch until its first answer
switch_counted_cal_join        a counted channel joins a partner that leaves a third
                               channel's schedule at FE_LATENCY = 44, after counting on that
                               partner and following the third channel with it (also _own:
                               after its own schedule, and _third: after counting on the
                               third channel), with the first calibration run since reset on
                               it; no calibration arm of it until its first answer
calib_triggered_channels       background calibration beside a time interval pair and pulse    R4-5, R5-4
                               width, runs on all four channels, A's intervals without uncal
                               once A and B are calibrated
calib_triggered_background     B of a time interval pair, a pulse width channel and a          R5-4
                               gate-by-partner counted channel each swap a table while they
                               measure, results checked on both sides of every swap
mode_total_partner_pause       gate-by-partner totalize while the partner's input stops for    R4-7
                               three to five ticks
commit_rules_partner           PAIRING at partner S = 959 and 960, STREAM at the limits of     R4-2, R4-8
                               partner-armed channels and of B of a time interval pair
stream_status                  a streaming channel whose input stops, then a stop with its
                               arm out, status records in the stream ring
mode_total                     gated totalize on the channel's own schedule
mode_total_partner_gate        gated totalize gated by the partner's edges
mode_raw                       raw streaming: stream records and no result
mode_disabled_commit           commits that leave a disabled channel in each mode 1 to 6
mode_pairs_load                pairs formed and broken by commits while four channels stream   DR-6
mode_room                      stops and starts under load until ROOM refuses a commit
stats_epoch                    a block cut by an epoch change                                  R2-2
stats_no_signal                a block cut by a gate that lost its signal                      R2-2
stats_smallest                 blocks of four gates
stats_large                    a block of 300 gates
stats_one_gate                 a block of one gate, reported as no-data
stats_wrap                     blocks across the coarse count wrap                             DR-1
reconfig                       50 random commits under full streaming load: modes, intervals,
                               gates, edges, enables, stream settings and F; a commit refused
                               with ROOM is written again
reconfig_cal                   reconfig with background calibration running
cal_table                      2^12 hits on four channels; every later stamp against the
                               model's table, bit for bit
cal_swap_race                  captures whose lookups fall in the swap's own cycle and in the
                               cycle after it
cal_stop                       stops stepped through the eight phases of a slot, some with a   DR-7
                               calibration arm outstanding
cal_busy                       four channels at S = 96 complete their runs
cal_osc_10p5                   oscillator at 10.5 T: only first-sample-cycle hits count        R2-1
cal_timeout                    runs that cannot collect their hits before CAL_TIMEOUT
cal_dead_taps                  dead taps fail GAP and keep the old table; a small CAL_MAXBIN
                               fails WIDE
cal_background                 background runs on four live channels, one result per stamp
cal_never_idle                 500 kHz at 1 us sampling: calibration arms go first on          DR-9
                               deferred ticks and the run completes
lsq_four                       regression on four channels at 1 MS/s with offset, drift and
                               jitter
lsq_count_wrap                 the 32-bit event counter wraps inside a regression gate
lsq_input_stop                 the input stops mid-gate in regression mode
lsq_full_load                  regression on every channel at 10 us gates, a commit at every
                               boundary, no job lost
precision_short                four tables of 2^12 hits, then ten regression gates of 200 us   DR-13
ratio_leave_b_switch           a ratio A stopped 14 and 23 cycles after its boundary tick of
                               gate N + 1 while its silent B goes on its own schedule; B's
                               switch closes B's gate N, A's partial job leaves by B's
                               position, FIN_ROOM idle and the pair taken again
ratio_leave_stop_order         one commit stops a ratio pair whose B lags by one gate, with
                               B's stop token in kt_seq before A's; A's gate N pairs with
                               B's partial gate N and A's partial gate N + 1 leaves at once
ratio_leave_a_joins            a commit stops B and puts A in gated totalize by a silent
                               third channel; A's last ratio gate, closed short by its
                               switch, leaves by B's stop and ROOM takes the next commit
ratio_leave_both_silent        A and B silent, A switched to mode 0 with B kept on A's
                               schedule; B's switch closes no gate and A's last ratio job,
                               closed by A's timed-out switch, leaves by B's position
ratio_partner_change           a follower turned into a ratio A with a new B, its switch
                               stamp 1,200 or 2,100 cycles late; the old leader's gates of
                               the new epoch never pair, every gate pairs with B's own
ratio_third_gate               a ratio pair stopped one cycle before a tick in B's gate
                               N + 2 while A's arm waits, both stop tokens in one cycle;
                               A's partial gate N takes B's gate N
ring_error_burst               SLVERR on a stream burst answered one or two cycles after its   R10-7
                               last beat, while records wait in the FIFO and the address
                               slot has just come free: no burst after the response, HEAD
                               at the error burst, STREAM_LOST read back to back steps by
                               the records of the bursts out at the response two cycles
                               after it and nowhere else, and after each of eight ring
                               changes every other record is in the old or the new ring
mode_interval_previous_pulse   a pulse width channel becomes B of a time interval A, and its
                               switch arm, late behind a pulse width arm, takes the next edge
                               one count above its last pulse width stamp: gate 0 uses it
mode_interval_previous_other   the same for a B whose last stamp was taken as B of another
                               time interval channel, its input silent up to T + 1,600
mode_interval_previous_ratio   the same for a channel that joins a ratio A, which named
                               another partner, as B of that A in time interval
seq_order_follower_move        a follower moved to another leader while its old leader
                               switches first, so its old epoch's last gates take the
                               leader's new indices from 0; results leave in close order
seq_partner_stop_near_switch   a regression channel whose partner field names a pulse width
                               channel switches while that channel is stopped, the stop swept
                               across the cycle in which the switch record reaches kt_seq
pairing_renumbered_b           a ratio A put on its own schedule while its B moves to a far    R10-14
                               leader, so B follows A's new schedule under its old epoch from
                               gate 0, with B running and with B silent; A's last job takes
                               only B's gate closed by B's record of A's switching tick,
                               every job within its leave bound
pairing_b_three_ahead          A's input paused in gate N while B closes gates N to N + 2,     R10-15
                               ended by stop tokens or by A's late edge; A's job N should
                               take B's clean gate N (known failure, a limit that the
                               specification states)
pairing_new_partner_kept       a new B given while the old B is silent, so the new B's gate 0  R10-16
                               closes while A's old job waits; A's job of gate 0 held to the
                               bound from the new B's first record after the old job left
pairing_b_moves_first          B moved onto a faster schedule before A switches, closing two   R10-17
                               gates there; A's job N should take B's short gate N (known
                               failure, the limit of R10-15)
pairing_b_lags_gate            B's input paused so that B's clean gate N closes after A's      R10-27
                               close of gate N + 1; A's job N should take it (known failure,
                               A's next close ends the wait as the specification states)
pairing_merged_switch_tick     the ratio A of R10-14 switches while B, silent over A's gate    R11-2
                               1, answers late, so B's deferred arm merges A's switching tick
                               into A's new gate 1; A's job of gate 1 must leave without B,
                               flagged no-signal and no-data, within its leave bound, in three
                               rounds, at the default FE_LATENCY and at 44
ring_error_waiting_address     as ring_error_burst, but the address waiting at the SLVERR      R10-22
                               response is taken 40 cycles after it: that burst is written
                               and answered, LOST steps by the records of all three bursts
                               two cycles after the response, and they lie in the records
                               from HEAD to the end of the last burst issued
ring_change_waiting_address    a ring change while AWREADY is held low for 600 cycles, with    R10-22
                               an address waiting from before the change or rising in w + 1:
                               that burst goes to the old ring and is answered before
                               OLD_HEAD is loaded, nothing is written past OLD_HEAD, and
                               LOST does not move
switch_far_leader              a ratio A stopped while its B moves to a leader whose boundary  R10-18
                               is some 90,000 cycles off; B must be armed at least once per
                               tick plus TIMEOUT
switch_stop_partner_arms       two followers of a leader stopped in w + 2 = t, one on its own  R10-24
                               schedule and the other joining it; one arm each in t, no arm
                               of the old epoch, new gates from 0
mode_interval_first_b          time interval B silent from reset, its first edge placed in a   R10-23
                               disarm gap so that a late arm takes its second; A's gate must
                               be ambiguous, empty or hold the interval to the first edge
mode_interval_late_trigger     a re-arm of B answered 180,000 cycles after its tick at         R10-20
                               FE_LATENCY = 1; every result of A matches the model's replay
switch_move_stop               channel 1 moved from channel 2 to channel 3 (S = 2,000,         R11-1
                               G = 40) by a commit that stops 2 one tick after 3's boundary,
                               at both latencies; 1 must be armed on each of 3's ticks from
                               w + 2, switch on 3's next boundary and close its old gate
                               short on the switch stamp with every stamp of the wait in it
switch_move_join               the same move while channel 2 joins channel 0 at 0's near       R11-1
                               switching boundary; 1 stays on 2's ticks up to the join and
                               takes 3's ticks from it
switch_move_cal                the join form with a calibration run collecting on channel 1;   R11-1
                               no calibration arm in w + 2, later ones only in slots whose
                               spans hold no tick of channel 3 (nor of channel 2 up to the
                               join), some after the join, and the switch arm still on 3's
                               boundary
sweep_moves                    random rounds of commits that move followers whose old partner  R11-1,
                               stops, joins a third channel or runs on, move a ratio B while   R11-2
                               A switches first, stop, start and join leaders and swap pairs
                               (plain and crosswise), written just before, on, just after or
                               far from a boundary, with random modes, input pauses and
                               FE_LATENCY per list line (odd seeds with background
                               calibration); checked at the ports without the model: every
                               enabled channel armed within two ticks of the slowest schedule
                               in play plus its TIMEOUT and 2 * FE_LATENCY + 16, every commit
                               complete within its bound, every ratio that is not no-signal or
                               no-data paired with a B gate whose stamps' arms lie from A's
                               opening tick to before A's closing arm (or stop), its closing
                               one at most B's TIMEOUT and 2 * FE_LATENCY + 12 after A's
                               closing arm, every time interval within (S + TIMEOUT) * 2^16;
                               +SWEEP_ROUNDS=n sets the rounds (10 by default; 60 rounds
                               run about 6.6 million cycles, two minutes in the simulator)
switch_wait_cal                channel 1 follows channel 0 (S = 960, G = 10) and a commit      R11-4
                               just after a boundary of channel 3 (S = 2,000, G = 60) makes
                               it follow 3 while 0 runs on, with a calibration run on 1; 1
                               must take calibration arms in the wait, none in w + 2 and all
                               in slots whose spans hold no tick of 0 or 3, and join on 3's
                               switching boundary
mode_interval_moved_epoch      time interval A (channel 2) is given channel 1, which moved     R11-5
                               onto 2's schedule under an older epoch. With both inputs
                               silent over tick T - S, 1's stamp of that tick reaches kt_seq
                               after A's switch and before A's own, in three rounds with 1
                               back 20, 110 and 260 cycles after T. The model must class the
                               stamp other, re-arm nothing on it and end no measurement on
                               it. The stream must hold no stamp of 1's old epoch after that
                               one and no record of it after 1's marker, and each gate of 2
                               must hold exactly the model's ambiguous measurements less any
                               that such a stamp ended (at least one round must reach the
                               case, counted by the model)
stream_moved_budget            channels 0 and 1 stream pulse width on channel 2 (S = 288) and  R11-8
                               channel 3 streams mode 0 at S = 96, memory at one beat in four
                               with 5 us stalls every 300 to 500 free cycles; a commit just
                               after 3's boundary that stops 2 and moves 0 and 1 to 3 must be
                               refused with STREAM, then accepted after a commit that clears
                               their stream bits; STREAM_LOST 0, no overflow record, at most
                               100 + 2k records of a channel in any 9,600 cycles, and the
                               join on 3's next boundary
commit_moved_rules             rounds of moved followers: an old partner that goes to S = 96   R11-8,
                               while its streaming pulse width followers wait for a far        R12-3
                               partner (STREAM), a gated-totalize-by-partner follower moved
                               onto S = 480 and riding its old partner's new S = 480
                               (accepted, results and later commits sound), a new partner
                               that leaves a schedule of S = 96 (STREAM), and accepted
                               controls; each round runs past the join with the budget and
                               loss checks of stream_moved_budget
mode_interval_new_b_stream     time interval A (channel 0, 1 kHz) takes its streaming          R12-1
                               follower channel 1 as B while channel 1's stream bit is
                               cleared, in eight rounds that place 1's last response before
                               A's switching boundary from 0 to 5 cycles ahead at 1 MHz and
                               24 MHz; no record of 1's old epoch after its new marker, no
                               streamed record of 1 beyond its arms before the boundary, at
                               most 101 records in 9,600 cycles, and A's results as the model
                               gives them
=============================  ==============================================================  ==========

The ring checker reads each ring up to its HEAD the way software would, and
holds every record against the model. A stream ring record must be the next
record of the merged stream, and an overflow record must stand for exactly the
run of records it counts, with the time, channel and epoch of the last of
them. A result ring record must be its channel's next result. The AXI memory
checks every burst rule of the specification, refuses a write into bytes that
software has not read yet, and the checker refuses a HEAD that passes bytes
without an OKAY response.

Time interval results are compared exactly with the sums that the model's
time interval sequencer collected for each gate, and pulse width results with
a replay of the records the model saw by the sequencing rules of the
specification (the standard deviation, a square root, to 1e-12 relative).
Ratio results are compared exactly with the partner's own gate of the same
epoch and index. The pairing tests also require every ratio result with data
to carry the operands of a B gate of its epoch that lies in A's gate by A's
tick numbers, whatever its gate index. The model also keeps each ratio A's holding register, the
B gates and B position it keeps, and takes the records of one cycle with A's
first, so it predicts every word of a ratio result, its flags and the cycle
from which it can be written. For each kept B gate it notes B's record just
before the one that closed the gate (B's latest record that is not a TRIG
record, of any kind). It pairs the gate with A's job when that record carries
a tick of A's schedule before the tick of A's record that closed the job's
gate, or when the note is unknown (a token, or no record of B since A began
keeping B), or when the job has no closing tick. It takes B's position as
past the job's gate once B's latest record of its epoch carries that tick or
a later one. It also
takes B's record of A's switching tick by its gate index, and once B has
passed that tick or left A's schedule it keeps none of B's later gates of
that epoch. It checks that each ratio job enters kt_fin
after the record that let it leave has reached kt_seq and within 16 cycles
of it, 10 more for each kt_seq job that arrived ahead of it, or that much
after a kt_lsq job of its channel that held it. ROOM itself is still counted
from the probe below.

The model counts the cases of time interval pairing, gate-by-partner totalize
and ROOM that the directed tests must reach, and each of those tests fails
when its case never occurred. The counts are printed at the end of every run (``model cases
reached``):

========================================  ==========================================================
Count                                     Case
========================================  ==========================================================
ti_ahead_tick, ti_ahead_trig              a tick or TRIG record of B of A's next tick
ti_b_merged                               a tick record of B two or more ticks after B's last one
ti_late_paired                            a late tick stamp of B pairs, its count checked
ti_late_skipped_behind_tick               a late tick stamp that waited for B's previous arm pairs
                                          with skipped edges
ti_late_skipped_behind_rearm              the same for a tick arm that waited behind a re-arm
ti_partner_moved_rearm_out                A's switch moves its partner while the old one has a
                                          re-arm out
ti_old_epoch_after_switch                 an old-epoch TRIG stamp of B while the measurement of
                                          A's switch stamp waits
ti_old_partner_paired,                    a current stamp of the old partner pairs, a stamp before
ti_old_partner_before,                    the threshold ends the measurement, or an empty record
ti_old_partner_empty                      ends it, between A's switch cycle and its switch record
ti_new_partner_ahead,                     in the same window, an ahead stamp of the new partner
ti_new_partner_ignored                    re-arms it, or another record of it is ignored
cal_arm_partner_window                    a calibration arm of A's new partner before A's switch
                                          record, after the old partner's record ended the
                                          measurement
total_partner_after_switch                a tick record of P reaches kt_seq after the counted
                                          channel's switch and before its switch record (counted,
                                          not required)
total_partner_kept_after_switch           the same for a stamp that would have triggered, when the
                                          commit keeps P as the partner (C made the B of P)
close_burst_regression,                   three boundary stamps of a regression or a reciprocal
close_burst_recip                         channel close gates within one tick of its schedule
close_burst_four                          such closes on all four channels within one tick
room_gate_out                             ROOM refuses for a gate reservation still out
room_first_cycle                          a commit is accepted in the first cycle after the
                                          return (counted, not required)
ratio_waits_at_mode1_close,               a ratio job still waits for B when its channel's first
ratio_waits_at_mode3_close                regression or time interval close goes to kt_lsq
join_on_partner_stop_switch               a channel joins a follower that switches onto its own
                                          schedule because its leader stops
leave_on_partner_join                     a follower goes onto its own schedule as its leader
                                          joins another channel
switch_swap,                              a leader and its follower swap roles at the leader's
switch_swap_crosswise                     switching boundary, or two pairs swap crosswise at the
                                          boundary of the lower-numbered follower's partner
stop_tick_boundary_follower               a follower is armed on its leader's boundary tick in
                                          the leader's stop cycle
tick_free_in_trigger_cycle                a deferred tick arm could go out in the cycle in which
                                          a trigger of its channel is driven
trigger_met_waiting_trigger               a trigger of a channel is driven while an older one
                                          still waits for the channel
join_on_leaver_switch,                    a channel joins a follower that goes onto its own
join_leaver_counted                       schedule at its leader's switching boundary, or such a
                                          channel joins it in gate-by-partner totalize
cal_withheld_deferred_interval_b,         the first cycle of a deferred tick of a triggered
cal_withheld_deferred_total_partner,      channel meets every condition of the calibration arm
cal_withheld_deferred_pulse               that goes ahead of a deferred tick but the role (pulse
                                          width counted, not required)
cal_withheld_deferred_quiet               the same with the channel's quiet bit high and its
                                          response age at 11 or more (counted, not required)
ratio_left_by_position                    a ratio job leaves without B because B's position is
                                          past its gate and no B gate is kept
ratio_left_by_position_before_close       the same with the position taken before the job's gate
                                          closed
ratio_left_by_close                       a ratio job leaves without B at A's next close
                                          (counted, not required)
ratio_third_gate_dropped                  a third kept B gate drops the oldest in the next
                                          cycle (counted, not required)
========================================  ==========================================================

In order_hold_envelope the testbench takes the kt_fin arrival cycles of the
probe below and, for every ratio job that waited at a regression close,
counts the cycles in which kt_lsq could not take that close (from 10 cycles
after its response up to the ratio job's arrival), and A's samples that
reached kt_lsq in that span, which waited in A's queue behind the close. It
requires a hold in every round, samples behind a held close, and at least
half the holds less than 4,800 cycles after the previous one. Every
regression job must arrive after the ratio job and by m + 763, where m is
the cycle in which its closing record reaches kt_seq. In ``make test
TESTS=top:order_hold_envelope`` (seed 186, both
simulators) all 12 rounds hold the close for 20 cycles with two
samples in A's queue, 2,880 cycles apart, and no assertion fires. So the
test reaches holds more often than the bound of Regression sums assumes,
but a queue of two, far from the eight entries, because a 200-cycle hold
needs kt_seq's queues full of other channels' jobs at the moment of the
close, which this stimulus does not produce.

calib_triggered_deferred reaches the first cycle of a deferred tick of B
and of the counted channel with every other condition of the calibration
arm that goes ahead of a deferred tick met. It requires 20 of each, and in
``make test TESTS=top:calib_triggered_deferred`` (seed 187) it reaches 936
and 20 under the simulator and 946 and 20 under Verilator. The model
predicts a tick arm there, so a calibration arm in that cycle fails the
test at ``fe_cal_o``, and a copy of the model that lets B and the counted
channel calibrate there fails it against the design. In none of those
cycles were the quiet bit high and the response 11 or more cycles old as
well. For these two roles that cannot happen, because their deferred tick
arms two cycles after the response of the arm that held it, so a fault that
kept the quiet bit and the age rule would not show.

While the partner times out, the counted channel's quiet bit stays low by
its tick rule, so the specification gives it no calibration arm even while
a run wants it. The test counts ``fe_cal_o`` arms of that channel over
240,000 silent cycles and requires none, with ``cal_want`` high for 75,509
of them under the simulator and 75,605 under Verilator, and one after the
partner answers again. A copy of the model without the tick rule fails the
test.

Note that B's runs in this test end by CAL_TIMEOUT without a single hit. At
S = 96 with a holdoff of 88 cycles, B's measurement pairs 88 cycles or more
after A's stamp, close to A's next tick, so B's quiet bit is never high in a
slot whose span ends before that tick. The specification allows this, and the
model predicts it, but such a B keeps its table for as long as the pair
runs.

ROOM depends on the cycles in which kt_fin takes each job and presents each
result, which the ports do not show. A probe bound into ``kt_top``
(``dv/tb/kt_fin_probe.sv``) reports the job valids with the job's channel,
epoch, gate and reserved mark, the results and the two release strobes, and
the model counts them one cycle late as the specification states. The probe
reports nothing while the core's own reset is low. The model
then predicts every ROOM outcome, so a refusal where it expects acceptance or
the reverse fails the test. Only the counting is checked this way; the cycles
of the jobs themselves come from the design.

The three review tests read every result from the result ring, because four
closes within a few hundred cycles overwrite a result window before software
reads it. review_partner_burst and its stop form count the closes of each
counted channel that fall within fewer than 960 cycles and require 4 (5 with
the stop's partial gate), and record the most kt_fin entries in use as the
probe reports them. review_interval_burst requires three closes of A within
one tick in half its rounds. It takes each job's arrival at kt_fin from the
probe and fails a kt_lsq job that enters kt_fin later than m + 335, or a
result written later than m + 1,128, where m is the closing record's cycle
in kt_seq. Each reach check was seen to fail on a copy of the test whose
inputs never pause.

The switch tests time their COMMIT writes from the cycle they aim at and
check the arms at the ports in the switch cycles that the specification
gives, PENDING, and the gate indices and flags of the results in the result
ring. Each counts the rounds in which the write landed where it aimed and the
model switched the channels as the case needs, and fails without them.
switch_trigger_chains requires a deferred tick arm of B that was free in the
cycle of a trigger of B in every round (B at 10.9 to 12 MHz; at 10.2 MHz and
below that case did not occur). The three switch_counted_cal_join tests
follow the description of a calibration arm seen on a counted channel that
joins a partner leaving a third channel, but none of them gives such an arm
on the design before its mend either, so that cause is not shown by a test.

The streaming and reconfiguration targets run the long forms of two of these
tests outside CI. ``make streaming`` runs stream_four for 10 million cycles
and prints the highest fill of the stream ring and of the stream FIFO. The
FIFO's fill is not visible at the ports, so tb_top reads it from inside
kt_dma, and that line has to go before the testbench runs on a netlist.
``make reconfig`` runs reconfig with 1,000 commits. Each passes only on its
RESULT line with no errors, and ``SIMULATOR=verilator`` runs either of them on
a Verilator build of the same testbench. In the last run of ``make streaming
SIMULATOR=verilator`` (commit 1a2cfb7) the stream ring took 416,684
records in 10 million cycles with none lost. Its fill peaked at 848 of 65,536
bytes with software reading every 400 cycles, and the stream FIFO's at 44 of
256 records.
``make reconfig`` draws every mode and pairing that
commit validation accepts, and ROOM's answer to each of its commits is
predicted exactly. In its last run, on commit 1a2cfb7, it accepted 1,000
commits after 622 ROOM refusals, checked 43,078 stream records with none
lost, duplicated or mis-epoched and no overflow record, counted 439 gap flags
and no switch whose gate 0 did not open on the closing stamp, and replayed 344
pulse width results. None of its 200 time interval results has an interval
past the holdoff plus one period of B.

In the calibration tests the reference model predicts every calibration arm
and its disarm, the histogram of every run, its outcome, the cycle of the
swap and CAL_STATUS, so a stamp looked up in the wrong bank shows as a wrong
result word. Calibration arms fall on slots 8 cycles apart. An oscillator
without drift whose period is close to a simple fraction of 8 T would then be
sampled at a few phases only (at exactly 10.5 T, at 21), and the histogram
would fail GAP. The tests therefore move the oscillator's phase by a random
amount every 53 cycles, as a free-running ring oscillator drifts against the
clock.

Cover points
============

The top-level testbench binds ``kt_cover`` (``dv/tb/kt_cover.sv``) into
``kt_top``. Its cover properties watch the ports of ``kt_top`` and the nets
between its units, and drive nothing. Verilator counts their hits in the
coverage data of every run. The testbench cannot read them itself, because
Verilator's ``get_coverage()`` returns 0. ``make coverage`` adds up the hits of
all runs and fails when a point of this table has none and is not excluded
below, when the coverage data has no cover points, or when the data and this
table name different points. It reads both tables of this section. The runs of
tests in ``dv/tests/known_fail.txt`` count as well, since a point records what
the design did and not what the model predicted. Verilator merges the copies of
a cover property in a generate loop into one point, so a point that can fall
on any channel is written once, as the OR over the channels. The test named
with a point is one that hit it in the last run of ``make coverage``.

============================  ==========================================================  ====================
Cover point                   Hit when                                                    Test
============================  ==========================================================  ====================
reset_with_arms_out           a reset starts while a macro holds an arm                   reset_traffic
reset_with_bursts_out         a reset starts while a burst waits for its response         reset_burst
apb_first_cycle_after_reset   an APB access starts in the first cycle after the internal  reset_traffic
                              reset ends
count_carry_32                a stamp's count moves to a new value of its top 16 bits     count_wrap32
count_wrap_48                 a stamp's count wraps at 2^48                               count_wrap48
coarse_wrap                   the coarse count reaches 2^48 - 1                           ts_wrap64
spacing_flag                  a capture carries the spacing flag                          spacing
empty_response                a macro answers an arm with an empty response               no_signal
capture_by_stop               a capture is marked as closed by a stop                     stop_after_timeout
stamps_same_cycle             two or more channels deliver a stamp in one cycle           recip_four
no_signal_raised              a sequencer reports a lost signal                           no_signal
triggered_arm                 a capture triggers an arm of another channel                mode_interval_holdoff
commit_all_channels           a commit takes effect on all four channels at once          ftb_commit
commit_globals                a commit carries the global settings                        ftb_commit
apb_error                     an APB transfer completes with PSLVERR                      commit_rules
irq_raised                    ``irq_o`` rises                                             recip_one
cal_run_done                  a calibration run ends with a swap                          cal_table
cal_fail_gap                  a run fails GAP                                             cal_dead_taps
cal_fail_wide                 a run fails WIDE                                            cal_dead_taps
cal_fail_timeout              a run fails on CAL_TIMEOUT                                  cal_timeout
cal_abandoned                 a run is abandoned                                          cal_stop
cal_arm_disarmed              a calibration arm is cancelled while outstanding            cal_stop
lookup_in_swap_cycle          a fine lookup falls in the cycle of its channel's swap      cal_swap_race
lookup_after_swap             a fine lookup falls in the cycle after the swap             cal_swap_race
result_recip                  a reciprocal result                                         recip_one
result_lsq                    a regression result                                         lsq_four
result_ratio                  a ratio result                                              mode_ratio
result_interval               a time interval result                                      mode_interval_30ns
result_pulse                  a pulse width result                                        mode_pulse_shortest
result_total                  a gated totalize result                                     mode_total
result_stats                  a statistics result                                         stats_smallest
raw_stamp                     a stamp of a channel in raw streaming                       mode_raw
result_partial                a result flagged partial                                    stop_mid_gate
result_no_signal              a result flagged no-signal                                  no_signal
result_no_data                a result flagged no-data                                    stats_one_gate
result_gap                    a result flagged gap                                        commit_change
result_ambiguous              a result flagged ambiguous                                  mode_interval_fast_b
stream_marker                 an epoch marker enters the record stream                    commit_change
stream_status                 a status record enters the record stream                    stream_status
stream_across_wrap            a stream record follows one from before the 2^64 wrap       stream_wrap
aw_stalled                    ``awvalid_o`` waits for ``awready_i``                       stream_four
w_stalled                     ``wvalid_o`` waits for ``wready_i``                         stream_four
burst_16                      a burst of 16 beats is accepted                             stream_four
bursts_4_out                  four bursts wait for their responses at once                stream_four
response_slverr               a burst is answered SLVERR                                  ring_slverr
response_decerr               a burst is answered DECERR                                  ring_decerr
ring_error                    a ring stops on an error response                           ring_slverr
ring_watermark                a ring crosses its watermark                                ring_full
ring_overflow                 a ring loses records                                        stream_overflow
ring_changed                  OLD_HEAD of the stream ring changes                         ring_change
trig_older_epoch              a triggered capture of an older epoch than a switch that    mode_interval_rearm_commit
                              its channel or its partner has recorded
trig_stamp_streamed           a triggered capture streams                                 mode_pulse_stream_refuse
result_pulse_fast_tick        a pulse width result with a measurement at S of 192 or      mode_pulse_fast_tick
                              less
total_partner_no_signal       a gate-by-partner totalize result flagged no-signal         mode_total_partner_pause
cal_run_beside_triggered      a calibration run swaps while a channel takes triggered     calib_ti_partner
                              arms
============================  ==========================================================  ====================

Excluded cover points
---------------------

No cover point is excluded.

Resolution and precision
========================

Two requirements are measured by long runs outside CI, each scored by a
NumPy script in ``dv/scripts``.

``make resolution`` calibrates channel 0 with 2^20 hits on taps drawn from 27
to 63 ps and then takes 2,000 gates of one stamp each. Every calibrated stamp
that the design reported as the opening or closing stamp of a result is
compared with the macro model's true edge time. The target is 20 ps RMS and
70 ps worst case, and ``score_resolution.py`` fails when either is missed, when
fewer than 1,000 stamps are scored, or when the run itself failed. It writes
the measured RMS error to ``build/resolution/summary.json``. Both scores also
fail a run calibrated with fewer than 2^20 hits (``RESOLUTION_HITS`` and
``PRECISION_HITS`` give log2 of the hits for short diagnostic runs), though
they still print its figures. A run of
``make resolution SIMULATOR=verilator`` on commit 305283c took 550 s for
10.7 million cycles, about 8.7 million of them in the calibration run. The last
run, on the RTL of commit d82effb, ended with no error in 7,477,706 checks and
gave the same 14.68 ps RMS and 35.28 ps worst case. Long runs set CAL_MAXBIN to a quarter
of the hits, because the reset value of 4,096 is below the average bin at
2^20 hits and such a run must fail WIDE. The design swaps that table in
instead: with ``+WIDE_HITS=20 +WIDE_TAP=0`` (seed 55), ``cal_wide_bin`` ends
its run with CAL_DONE where the model expects CAL_FAIL and outcome WIDE. At
2^14, 2^16 and 2^17 hits the design does fail WIDE. The probe takes about 14
minutes, so it is not in the test list.

==========================================  ===============  =======================================
Figure                                      Value            Measured by
==========================================  ===============  =======================================
Stamps scored                               2,000            ``make resolution SIMULATOR=verilator``
Single-shot error, RMS (target 20 ps)       14.68 ps         ``make resolution SIMULATOR=verilator``
Single-shot error, worst case (target 70)   35.28 ps         ``make resolution SIMULATOR=verilator``
==========================================  ===============  =======================================

``make precision`` calibrates all four channels with 2^20 hits and then runs
100 regression gates of 200 us at 1 us sampling on jitter-free inputs. For
each channel, ``score_precision.py`` takes value0 back to the testbench clock
(10.417 ns, while FTB is 96,000,000 Hz) and requires the spread of the
fractional frequency error to stay within 1.25 sigma_t sqrt(12 / N) / tau,
with sigma_t from the last resolution run, N the samples of a gate and tau
its length. With sigma_t = 14.68 ps, N = 201 and tau = 200 us the bound is
2.242e-8. By default channels 0 to 2 take generic frequencies, and channel 3
takes 10 MHz plus 0.1 ppm on the testbench clock, an input that is nearly
commensurate with the sampling (DR-13). Its edges keep almost the same phase
to the clock over a gate, so its errors do not average, and it is reported
apart as a stated limitation without easing the target. ``PRECISION_INPUTS``
sets other inputs (``+INPUT<c>_HZ=<Hz>``), and ``PRECISION_LIMITATION`` names
the channels scored apart. The four calibration runs take about 36 million
cycles, so the target is run under Verilator.

The run also dumps its stamps, tables and the macro model's captures, and the
score then breaks every spread down. A stamp's error against its true edge is
split into the mean error of its tap code over the run (the table's own
error, which comes back wherever the code does) and the rest (where the edge
fell within the bin). Each part is fitted over the gates like the stamps. The
two runs of ``make precision SIMULATOR=verilator`` on the RTL of commit
fbd962b, which is the released RTL except for gate-by-partner totalize, met
the bound at seven generic inputs: with the default inputs (seed 61) 1.852e-8,
1.716e-8 and 1.686e-8 at 7.31, 13.17 and 2.72 MHz, with channel 3's
near-commensurate input at 1.194e-7 scored apart, and with seed 62 and the
inputs below 1.942e-8, 1.529e-8, 1.872e-8 and 1.402e-8. The earlier
two runs of ``make precision SIMULATOR=verilator`` on commit 395c8bb
took eight generic inputs through ``PRECISION_INPUTS`` with
``PRECISION_LIMITATION`` empty (seed 61 with channel 3 at 4.41271 MHz, and
seed 62 with 2.71828, 11.6219, 19.7392 and 5.38113 MHz) and met the bound on
every channel:

====  =========  ===========  ===========  ===========  ==========  ===========
Seed  Input      Spread       Table part   Bin part     Codes       White noise
====  =========  ===========  ===========  ===========  ==========  ===========
61    7.31 MHz   1.861e-8     0.94e-9      1.830e-8     154         1.773e-8
61    13.17 MHz  1.813e-8     1.47e-9      1.803e-8     157         1.785e-8
61    2.72 MHz   1.688e-8     4.43e-9      1.649e-8     122         1.736e-8
61    4.41 MHz   1.302e-8     1.97e-9      1.310e-8     78          1.759e-8
62    2.72 MHz   1.978e-8     2.53e-9      2.009e-8     122         1.755e-8
62    11.62 MHz  1.586e-8     0.87e-9      1.579e-8     107         1.736e-8
62    19.74 MHz  1.877e-8     1.09e-9      1.871e-8     157         1.775e-8
62    5.38 MHz   1.432e-8     1.30e-9      1.429e-8     154         2.427e-8
====  =========  ===========  ===========  ===========  ==========  ===========

Codes is the median count of distinct tap codes in a gate of 201 stamps, and
the white-noise column is the channel's own RMS stamp error times
sqrt(12 / N) / tau. That error is 14.2 to 14.6 ps on every channel but one,
whose tables are within about 2 ps RMS of the bin centers, and the spread
within bins averages like white noise. At 2.72 MHz a gate samples fewer
phases. With seed 61 the table part there is twice its white-noise value and
correlates from gate to gate (+0.33 between neighbours), so that input leans
most on the table. Channel 3 of seed 62 (5.38 MHz) has a stamp error of
19.9 ps RMS, because its table bows by up to 23 ps at mid-period. Its
calibration hits were not uniform in phase (up to 0.9 % off in a tenth of
the period, which adds up to 22 ps at 60 % of it). The likely reason is that
its oscillator of 1.1493 T moves only 0.04 of its period from one calibration
slot to the next, so the hits between two phase moves of the testbench crowd
into about a quarter of the period and fewer of them are independent. The spread of that channel is still well within the
bound. The earlier run with 2^16-hit tables missed there
(2.511e-8), and a short run with 2^12-hit tables (precision_short, seed 53,
run by hand under Verilator and scored over its ten gates) shows the same effect magnified: table error of
23 to 26 ps RMS, and at 2.72 MHz a table part of 8.1e-8 against 3.1e-8 for
white noise.

The breakdown finds every gate in the dumped stamps from the result's own
open_ts and sample count. The gate's closing stamp must be the next gate's
opening stamp, and its value0 must equal the regression over exactly those
stamps, computed from exact integer sums and rounded once, or the run fails
on any channel. The score used to place the gates at a fixed stride from the
first offset whose fit gave the first gate's value0. Most gates of channel 3
keep one tap code, so that fit comes back at other offsets, and the score
then matched channel 3's value0 in only 45 of 100 gates. The run of ``make
precision SIMULATOR=verilator`` on the RTL of commit d82effb (seed 61) gave the
same spreads as above, and value0 equals the exact regression over the gate's
own stamps in all 100 gates of every channel. In the 44 gates of channel 3
that hold a code change, a window shifted by one sample, or with one sample
dropped or repeated, does not give value0.

The same run scores the single-shot error of every channel's regression
stamps against the true edge times, with each channel's own 2^20-hit table.
This is informative, since the target is measured by ``make resolution`` on
channel 0. That run calibrates only channel 0, and calibrating all four would
take about four times its 8.7 million calibration cycles. Channel 3's stamps
fall in only 45 tap codes, because its input drifts by 2 ns against the clock
over the run.

=======  ========  ========  ==============  ======================================
Channel  RMS       Worst     Stamps (codes)  Measured by
=======  ========  ========  ==============  ======================================
0        14.50 ps  36.02 ps  20,001 (226)    ``make precision SIMULATOR=verilator``
1        14.62 ps  35.92 ps  20,001 (227)    ``make precision SIMULATOR=verilator``
2        14.22 ps  34.39 ps  20,001 (229)    ``make precision SIMULATOR=verilator``
3        14.44 ps  33.53 ps  20,001 (45)     ``make precision SIMULATOR=verilator``
=======  ========  ========  ==============  ======================================


Cases still open
================

These cases are fixed in the specification and have no passing test yet.

* The ratio note of a kept B gate is the tick of B's record just before the
  record that closed the gate, so gates of 2^27 ticks or more pair. Such a
  gate takes over 1,000 s of simulated time at the top level, so the kt_seq
  unit testbench covers it, and the top-level tests check the short gates.
* The regression sums at the largest gate's widths are checked in the kt_lsq
  unit testbench (accumulators driven to their top values), not at the top
  level, where a gate of 2^30 samples would take 1,000 s of simulated time.



Mutants
=======

``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` on a
fixed seed, three per unit and half of them in control logic, each named with
the test that must catch it. ``make mutants`` applies each to a copy of the
RTL. A survivor needs a new test, an equivalence proof (a miter in
``dv/mutants/equiv`` proved by SymbiYosys), or one of at most two waivers with
a reason.
