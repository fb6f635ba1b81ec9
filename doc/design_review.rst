=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second reading of the plan
against the requirements added the R2 rows. Where the design departed from
the plan (calibration hits in the second cycle after the arm, reservations
returned before their jobs leave kt_fin, three arithmetic units, triggered-arm
tags, the merge horizon), a reviewer who had no part in the design worked
cases through the changed parts, which added the R3 rows. The R4 rows come
from the same kind of review of pulse width, gate-by-partner totalize, the
fixes of the R3 rows and kt_fin's reservations returned at retirement, and R4-11 from the long reconfiguration run. The R5 rows
come from the same kind of review of the fixes of the R4 rows. The R6 rows were
found while the job path to kt_fin was rebuilt around one staging register per
source, by the unit tests and by working cases through it; R6-2 to R6-4 come
from a reviewer outside the design who worked cases through the new text, and
they hold for the job path before the rebuild as well. The R7 rows come from
the same reviewer's cases through the tick-number pairing of time interval and
the new commit rules, and R7-8 from the top tests of the background
recalibration of triggered channels. The R8 rows come from a review of the
no-signal, job order and R7-3 rules as first amended, which also showed how
a channel's closes bunch after a wait for an edge (R8-1), and R8-8 from the
top test nosignal_modes. The R9 rows come from a reviewer outside the design
who read only the requirements, the specification and this table, and worked
cases through the R8 changes (kt_fin's queue of 32 and ROOM, the holds
between kt_seq and kt_lsq, the queue sizes, the missed flag, the R7-3 window
and R8-8). The R10 rows are faults that show at the block's ports with
settings that commit validation accepts, each with its failing case at the
ports, and R10-12 and R10-13 came up while their tests were written. The
R10-14 to R10-27 rows come from a reviewer outside the design who read only
the requirements, the specification and this table, and worked cases by
hand through the rules that the R10 fixes changed. R11-1 and R11-2 are
faults at the block's ports that the R10 rows had left as stated limits
(R10-18 and the residual case of R10-14). R11-3 to R11-9 come from a
reviewer outside the design who read only the requirements, the
specification and this table, and worked cases by hand through the mends of
R11-1 and R11-2. R11-10 came up while R11-1 was mended, and R11-11 from the
random top test sweep_moves. R11-8 was later shown to lose stream records
and mended. R12-1 to R12-6 come from a reviewer outside the design who read
only the requirements, the specification and this table, and worked cases
by hand through that mend, and R12-1 was also found by a reading of the
RTL. R12-7 and R12-8 come from a second such reviewer, who worked cases
through the mend of R12-1. Each row is a fault that was shown with a
failing case, the fix, and the test or run that covers it. Where no fix or
test exists yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - After the 48-bit coarse wrap a stamp borrows to near 2^64, never passes the merge horizon and blocks its channel; the event count wraps after 8.1 days at 400 MHz.
     - high
     - Timestamps modulo 2^64 and counts modulo 2^48, compared by the sign of the difference everywhere; parameters preset the coarse count and the count extension.
     - top tests ts_wrap64, count_wrap48, stream_wrap and stats_wrap; the formal proof merge_two, which starts just before the coarse wrap
   * - DR-2
     - A channel armed only by another channel goes over 10.74 s without a capture, so the 32-bit extension misses a wrap.
     - high
     - Every enabled channel is armed on every tick; commits keep S + timeout + holdoff at or below 10 s; a record whose spacing exceeds 960,000,000 cycles is flagged.
     - top tests count_wrap32, spacing and commit_rules (SPAN refusals); kt_capture unit testbench
   * - DR-3
     - Time interval with B 30 ns behind A: B armed after A's capture misses B and pairs the next B edge.
     - high
     - A and B both armed on A's tick; the first B at or after A plus holdoff pairs; B re-armed after early captures; skipped B edges flag the measurement ambiguous.
     - top tests mode_interval_30ns, mode_interval_zero, mode_interval_holdoff and mode_interval_fast_b; kt_seq unit testbench (B 30 ns behind A, B before A plus holdoff, fast B)
   * - DR-4
     - A commit at every 10 us boundary gives eight or more kt_fin jobs per 960 cycles, more than one radix-4 unit can do; blocks of one gate divide by zero.
     - high
     - Budget of 8 jobs per 960 cycles with two recurrence units; commits refused without room in kt_fin's queue; a block of fewer than two gates is no-data.
     - top tests lsq_full_load (regression at 10 us gates with a commit at every boundary) and reserve_storm, with the kt_fin queue assertions; kt_fin unit testbench (full-load windows, worst occupancy 8 of 16); top test stats_one_gate
   * - DR-5
     - An arm triggered by a capture after the switch reads the new settings, mixing two epochs in one measurement.
     - high
     - A triggered arm takes epoch, switch and settings from the triggering capture's tag.
     - top test mode_partner_commit; kt_timebase unit testbench (triggered arms carry the trigger's tag)
   * - DR-6
     - A pair broken by disabling one side leaves the partner on a stopped schedule or divides by a zero count.
     - high
     - The commit mask must be closed under pairing in active and shadow settings.
     - top tests commit_rules and mode_pairs_load; kt_regs unit testbench (PAIRING refusals, including a partner-armed channel whose partner is not on its own schedule)
   * - DR-7
     - A stop while the outstanding arm is a calibration arm loses the switch, so the commit never completes.
     - high
     - The stop travels as a token of its own behind any outstanding arm; a calibration arm at a stop is disarmed.
     - top tests stop_mid_gate, stop_after_timeout and cal_stop (stops stepped through a calibration slot); kt_timebase and kt_capture unit testbenches
   * - DR-8
     - Reset in mid-traffic leaves a macro armed; its late response misaligns every later tag.
     - high
     - Disarm held in reset; no arm and every response discarded for FE_LATENCY + 1 cycles after reset.
     - top test reset_traffic; kt_timebase and kt_capture unit testbenches (reset window)
   * - DR-9
     - A channel that is never idle never offers a calibration slot, so recalibration stalls for every channel.
     - medium
     - After a deferred tick one calibration arm may go first; a run that takes too long is abandoned.
     - top tests cal_never_idle (500 kHz at 1 us sampling), cal_busy and cal_timeout; kt_timebase unit testbench
   * - DR-10
     - Pulse width streams three records per tick and overloads memory at four channels and 1 us.
     - medium
     - Stream budget per record: k captures per tick stream only with S of at least k us, enforced at commit.
     - kt_regs unit testbench (STREAM rule); top test mode_pulse_stream_budget waits for the pulse width mode, which is not built
   * - DR-11
     - One pending commit on a 1,000 s gate blocks every other commit for up to 1,000 s.
     - medium
     - Commits refused only where masks overlap a pending commit.
     - top test commit_rules (disjoint commits pending together); kt_regs unit testbench
   * - DR-12
     - An edge-change commit opens the new gate on the old edge's boundary stamp.
     - high
     - The new gate opens on the first new-edge stamp, flagged gap; the old gate closes on its last stamp, flagged short.
     - top test commit_change (edge change flags short and gap)
   * - DR-13
     - Regression precision on a near-commensurate input is 5.8 to 6.7 times the bound.
     - medium
     - None possible in the design: the samples hold no more information. The precision run scores generic frequencies and reports this case as a limitation.
     - make precision, which scores generic frequencies and the near-commensurate input apart; top test precision_short
   * - R2-1
     - Calibration arms on clock edges wait a uniform time over a non-integer number of periods, so the folded histogram is biased by 248 ps at 10.5 T.
     - high
     - Calibration arms on the engine's own interval, and only hits sampled in the cycle after the arm are counted.
     - top test cal_osc_10p5; kt_calib unit testbench. Hits are counted when sampled in the first cycle the macro can sample after the arm, which is a + 2 under the macro contract (the plan said a + 1)
   * - R2-2
     - A gate cut short by signal loss enters the statistics and dominates the block's Allan deviation without a flag.
     - high
     - Only clean full gates enter a block; a flagged gate or an epoch change closes the block early, flagged partial.
     - top tests stats_no_signal and stats_epoch; kt_stats unit testbench
   * - R2-3
     - Changing a ring's settings with bursts in flight moves the new head over unwritten bytes and loses the old records.
     - high
     - The ring is drained before the change; its final head is kept in OLD_HEAD.
     - top tests ring_change and stream_four; kt_dma unit testbench (ring change with bursts in flight)
   * - R2-4
     - A commit on a channel without a signal never completes, because its boundary arm returns empty.
     - high
     - The switch acts on the boundary arm's response, stamp or empty.
     - top test stop_after_timeout; kt_seq unit testbench (timed-out switch arm)
   * - R2-5
     - A global commit changes F in the middle of other channels' gates.
     - high
     - F is active per channel, loaded at its switch; a commit that changes F must name every running channel.
     - top tests ftb_commit and commit_rules (FTB refusals)
   * - R2-6
     - Back-to-back stops each pass kt_fin's room check, then their partial jobs overflow the queue.
     - high
     - Accepted commits reserve queue entries, returned when their jobs enter the queue or are known not to be needed.
     - top tests stop_four and reserve_storm; kt_regs unit testbench (ROOM against reservations)
   * - R3-1
     - A stop and start storm on one channel in regression mode, with three other channels at 10 us gates: each stop's partial gate job returns its reservation when it enters kt_fin but holds its entry for up to 327 cycles, so ROOM keeps accepting stops until the queue holds 14 jobs, and the next gate jobs find it full.
     - high
     - A reservation now comes back when its job's result leaves kt_fin, and ROOM counts each queue entry once (unreserved entries in use, plus reservations, plus two per named channel, within 16, with the reservations within 8). That alone still let the storm overflow the queue in the unit testbench, because the units fell behind the partial jobs and the other channels' jobs piled up. ROOM therefore also refuses a channel whose gate reservation from its previous commit is still out.
     - kt_fin unit testbench (storm on one regression channel with the other three at the budget's rate, worst occupancy 8); kt_regs unit testbench (return at retirement, entries counted once, four channels at full load); top tests mode_fin_storm and mode_room_cap
   * - R3-2
     - The partner B of a time interval pair runs in its own mode with the partner as arm source, so it still takes calibration arms; a calibration arm in the window before B's re-arm delays the re-arm by up to 6 cycles and about half of the early-B measurements during a run on B come out ambiguous.
     - medium
     - No channel that kt_seq can trigger while it runs takes calibration arms: B of a time interval pair (whatever its own mode and arm source), a pulse width channel and the counted channel of gate-by-partner totalize. kt_timebase learns B from the running time interval channels' partner settings. kt_calib starts no run on such a channel (R4-5).
     - kt_timebase unit testbench (each triggered channel asks for calibration for 1,500 cycles and gets no arm, A of the pair still gets them, a stopped B gets them again; the reference model holds the rule in every cycle of the random commits, which form time interval pairs); top test calib_ti_partner
   * - R3-3
     - A commit that keeps B's edge while B's re-arm is outstanding: the re-arm's stamp carries the old epoch, arrives after A's switch stamp and is dropped, so the first interval of the new epoch is lost without a flag.
     - low
     - An old-epoch re-arm stamp of B is taken as one of the new epoch when A's waiting measurement was started by A's switch stamp and B's active edge is the stamp's edge, so it pairs by the usual holdoff test (or is early, and since R4-3 re-arms nothing, because its re-arm belongs to the old tick). When the commit changes B's edge, the re-arm is ignored, and any older-epoch record of B that is ignored while that measurement waits makes the next B stamp ambiguous if it pairs, so B's switch arm that waited behind it can no longer give an unflagged interval to a later edge. The same rule covers B's old-epoch tick record that arrives after A's switch stamp.
     - kt_seq unit testbench (commits that keep or change B's edge while B's re-arm or B's last tick record is still to come, re-arms answered after A's switch stamp; the model counts the carried-over re-arms, the ignored records under A's switch measurement and the pairings left out for them, and the testbench fails when one of them does not occur); top tests mode_interval_rearm_commit (the edge kept) and mode_interval_rearm_edge (the edge changed) stop at their first commit, which STREAM refuses because they stream B (known failures), so they do not cover the fix yet.
   * - R3-4
     - A holdoff of S or more in time interval is accepted, but every A tick replaces the waiting measurement before a B at or after A plus holdoff can arrive, so every gate is no-data.
     - low
     - Commit validation refuses a time interval channel on its own schedule with a holdoff of S or more, with SPAN. When A follows its partner's schedule the refusal is not made, and the specification states the limit instead.
     - kt_regs unit testbench (holdoff one below S accepted, equal to S and far above refused, the rule's order against RANGE and PAIRING, other modes, disabled channels and A on its partner's schedule accepted); top test commit_rules_holdoff
   * - R4-1
     - Pulse width at S = 96 on a 100 kHz square wave: the tick's deferred successor arms in the cycles between f's response and the trigger for r2, and its stamp abandons the measurement. Every gate is no-data whenever S is shorter than the time from E to E' plus about 16 cycles, and a deferred switch tick lets an old-epoch r2 arm follow the new epoch's marker.
     - high
     - kt_timebase holds a pulse width channel's tick and calibration arms for the nine cycles between a stamp answering a pulse width tick arm, or the arm of the other edge that follows it, and the trigger that kt_seq sends for it, so that trigger arms first. Ticks that fall meanwhile merge into one deferred arm that goes out after r2, so S can be shorter than a measurement. Switching ticks are held too, so the old epoch's triggered arms go out before the new epoch's switch arm. Triggers themselves are not held, and an empty response starts no hold.
     - kt_timebase unit testbench (the reference model holds the rule in every cycle, with random triggers on pulse width channels; directed: S = 96 with edges 75 to 450 cycles apart, every triggered arm ten cycles after the response before it, and an edge change whose switch arm waits behind the old epoch's r2 arm); kt_seq unit testbench (S = 96 on a 100 kHz square wave, a 200-cycle pulse at S = 240, and edge changes with deferred switch arms, all armed with the hold and checked against the model's sums); top test mode_pulse_fast_tick (S = 96 and S = 520 on a 100 kHz input, against the reference model's hold), and the other pulse width top tests and reconfig with the hold
   * - R4-2
     - Gate-by-partner totalize gives the counted channel one gate per tick of its partner. Two such pairs at a partner S of 96 send about 27 jobs per 960 cycles against kt_fin's budget of 8, and RANGE checks only the counted channel's own S and G, which it does not use.
     - high
     - Commit validation refuses gate-by-partner totalize with PAIRING when the partner's S is below 960 cycles, so each counted gate lasts at least 10 us and the pair sends at most one gate job per 960 cycles.
     - reference model's refusal rule in the random commits of top tests commit_rules and reconfig; top test commit_rules_partner (partner S of 959 refused, 960 accepted)
   * - R4-3
     - After the R3-3 rule pairs B's old-epoch re-arm with A's switch stamp, B's deferred switch stamp finds no waiting measurement, counts as early and re-arms B, and each later tick adds an arm, so B is re-armed every few dozen cycles until an empty record. A timeout of A while B runs starts the same chain.
     - high
     - Fixed with R5-1 and R5-2. A re-arm goes out only for a B stamp of A's latest tick while its measurement waits, or for one of a later tick of A whose stamp has not come, so every chain ends once A's measurement has ended. The open part is closed by the late bit: B's tick arm that waited behind a re-arm carries late, and its stamp is checked by its event count like a triggered one.
     - kt_seq unit testbench: B's tick arms deferred behind re-arms and merged, late tick stamps pairing with and without skipped edges, records of A's latest tick after the measurement ended or after A's timeout; the model expects a re-arm only where the rule gives one, and the testbench fails when one of these does not occur. A copy of the design that checks only triggered stamps fails it (68 errors). Top test mode_interval_rearm_chain fails on this branch because the reference model still follows the count of B's tick records. Top test mode_interval_rearm_late_tick (a B tick arm behind a re-arm at A's next tick, reached and required)
   * - R4-4
     - A channel whose arms two sequencers can trigger: B of a time interval or ratio channel that is itself in pulse width or gate-by-partner totalize, or a commit that turns a time interval pair into mode 0 and pulse width with a re-arm still outstanding.
     - high
     - Commit validation refuses with PAIRING a time interval or ratio channel whose enabled partner is in pulse width or gate-by-partner totalize. For the commit that turns a pair into mode 0 and pulse width, pulse width takes only TRIG records of the channel's loaded epoch as answers to its triggers: a TRIG stamp of another epoch neither starts, continues nor completes a measurement, and a switch record sets the count of unanswered triggers to zero. An empty re-arm record of the old epoch still abandons the measurement and, as every empty record not caused by a stop, closes the gate flagged no-signal.
     - reference model's refusal rule in the random commits of top tests commit_rules and reconfig; kt_seq unit testbench (a channel switched from reciprocal into pulse width while an old-epoch re-arm answers right after the switch stamp, a quarter of them empty, checked against the model's sums). Top tests mode_interval_to_pulse and mode_interval_to_pulse_drift, steered so that an old-epoch re-arm answers after B's switch into pulse width (reached and required)
   * - R4-5
     - Channels that take triggered arms get no calibration arms while they run (R3-2), so a run that kt_calib starts on one times out with CAL_FAIL, the channel keeps its old table, and a time interval result carries no uncal flag for B's stamps.
     - high
     - Fixed in kt_calib. A run goes to the next running channel in turn that takes no triggered arms by the active settings, and a run whose channel takes on that role before its H-th hit is abandoned, with no swap and no CAL_FAIL. Such a channel keeps its table while it takes triggered arms and is recalibrated in its turn once a commit takes it out of the role. In kt_seq, a time interval result's uncal and clamp flags also cover the A and B stamps of every interval the gate used.
     - kt_calib unit testbench (runs skip B of a time interval pair, pulse width and gate-by-partner totalize channels, no run while every running channel is triggered, a freed partner recalibrated, a run abandoned when its channel becomes B of a pair while collecting or turns to pulse width while clearing, a run that swaps when its channel turns to gate-by-partner totalize after its last hit); kt_seq unit testbench (uncal and clamp on A and B stamps of used intervals, with results whose flags come only from those stamps counted and required; removing the OR in a copy of the design fails it); top test calib_triggered_channels
   * - R4-6
     - The R3-3 rule puts an old-epoch B stamp into a result of the new epoch, and reads B's edge from the active copy.
     - medium
     - Fixed. An old-epoch B stamp never pairs. When it comes while a measurement of A's new epoch waits and is at or past its threshold, the measurement ends as ambiguous, because B's switch arm waited behind it and can no longer take the first B edge after the threshold. Otherwise it is ignored, and B's switch stamp, which carries late, is checked by its event count and its edge against it.
     - kt_seq unit testbench (old-epoch re-arms answered after A's switch stamp, before and past the threshold, and late stamps whose previous stamp captured the other edge, each counted and required); a copy of the design that lets old-epoch stamps past the threshold pass fails it (24 errors). Top tests mode_interval_rearm_commit and mode_interval_rearm_edge fail on this branch because the reference model still follows the old exception. Top test mode_interval_rearm_commit (old-epoch re-arms before and past the threshold of A's switch stamp, reached and required)
   * - R4-7
     - In gate-by-partner totalize a partner tick that sends no trigger (its arm timed out, or the previous trigger is unanswered) leaves the counted channel's gate open over two or more partner intervals with no flag, and it enters the statistics.
     - medium
     - A tick record of the partner of the counted channel's loaded epoch that sends no trigger (a stamp while the trigger is unanswered, or an empty record not caused by a stop) closes the open gate on its last stamp flagged no-signal, and the next TRIG stamp opens a gate flagged gap. It is taken after the counted channel's own record of the same cycle and does not set NO_SIGNAL.
     - kt_seq unit testbench (closed loop with the partner's tick arms timing out and the counted channel's arms waiting longer than S; both kinds of close are counted and required, and removing the close in a copy of the design fails it); top test mode_total_partner_pause
   * - R4-8
     - STREAM counts one capture per tick for every mode but pulse width and uses the channel's own S, so a partner-armed pulse width channel, a gate-by-partner channel (two records per tick) and a time interval B (one record per early capture) can stream past the budget.
     - medium
     - STREAM takes the S of the schedule the channel follows and k records per tick: 3 for pulse width, 2 for gate-by-partner totalize, 1 otherwise. B of a time interval pair is refused whenever it streams, because each early capture adds a record and the re-arms can go on over a whole tick as long as A's arm waits for its edge, at a record every 17 cycles for one chain and about every 9 for two, which no S bounds.
     - kt_regs unit testbench (partner-gated totalize at partner S of 191 and 192, partner-armed pulse width at 287 and 288 with an own S of 96, a streaming B with and without A named, B in raw streaming mode, B without streaming and the partner of a disabled time interval channel accepted); top test commit_rules_partner (the same limits at the top)
   * - R4-9
     - The holdoff refusal (R3-4) refuses some settings that can pair (A's edge late in S, B close behind) and accepts some that never pair; the real limit is that A's interval must end before A's next tick capture.
     - medium
     - SPAN now refuses a time interval holdoff only above S + TIMEOUT of the schedule A follows. A's next arm goes out within S - 1 cycles of its stamp's sample cycle and its record within TIMEOUT + 1 cycles of that arm, so above this bound no B stamp can pair. At or below it, pairing depends on where the edges of A and B fall, which no setting gives, so no tighter rule can be checked at commit. The old rule refused every holdoff of S or more, which pairs when A's edges are further apart than S (1 PPS on A with S = 1 ms and a 0.5 s holdoff).
     - kt_regs unit testbench (holdoff at S, at S + TIMEOUT and one above, on the own and the partner's schedule, a 0.5 s holdoff at S = 1 ms, the order against RANGE and PAIRING); top test commit_rules_holdoff
   * - R4-10
     - ROOM's refusal of a channel whose gate reservation is still out depends on the cycle a result leaves kt_fin, which the specification gives only as a bound, and the unreserved count starts the cycle after a job arrives.
     - low
     - Fixed in the specification. The Reservation table of the commit protocol gives the cycle of every return and the rule that ROOM sees each change one cycle late: a return or kt_fin result in cycle x counts for a COMMIT that completes in x and not for one that completes in x + 1, and an unreserved job that enters kt_fin in cycle a (the first cycle of its valid) counts from a + 1. The design already worked this way.
     - kt_regs unit testbench (a gate reservation returned in the completing cycle refuses the commit with ROOM, one returned the cycle before does not, and a change of kt_fin's unreserved count in the completing cycle counts while one in the cycle after does not); top tests mode_room, mode_room_cap and reserve_storm, whose model still only allows ROOM until it takes the stated cycles; top test mode_room_exact, and every top test that commits, with ROOM predicted exactly by the reference model
   * - R4-11
     - A ratio pair stopped while B lagged A by one gate: A closes its gate at the boundary and its next one at the stop, while B's stop closes B's older gate. A's partial job then waits for a B gate that never comes, keeps its reservation, and ROOM refuses every later commit naming the pair. The long reconfiguration run showed it, with every commit naming channels 0 or 1 refused after a stop of such a pair.
     - high
     - A B gate closed by a stop (flagged partial) of the same epoch and a lower gate index sends A's waiting job away without B, because B closes no further gate of that epoch.
     - make reconfig; top tests reconfig, reconfig_cal and mode_pairs_load
   * - R5-1
     - The count D of time interval A's sequencer goes wrong by one after B's tick arm stays out past two ticks of A (B's input pauses, the later ticks merge into one arm), or after a commit that keeps A in time interval and moves its partner to another channel (the old B's last tick record never arrives, its outstanding re-arm is never forgotten). From then on B's tick records are taken as of the current tick when they are ahead, pair with A's previous measurement and are not checked for skipped edges, or read as older and send no trigger, so every measurement is lost.
     - high
     - Fixed. kt_timebase puts the tick number of the schedule an arm follows (26 bits, with its channel) in every tick arm's tag, a merged arm carrying its latest tick, and a re-arm keeps the tick of the record that asked for it. A's sequencer classes every B record, tick or TRIG, against A's latest tick: of that tick, of a later one (ahead) or other. The count of due records and the list of re-arm ages are gone, so nothing can drift, and a switch that moves the partner leaves no state behind.
     - kt_seq unit testbench (B pausing over one to three ticks of A, its held capture arriving around A's stamp of the latest tick and the merged late arm after it, counted and required); a copy of the design that takes every tick up to L as current fails it (171 errors). kt_timebase unit testbench (tick and tick_channel of every arm, followers and switch arms included, against its model). kt_seq unit testbench, directed phase: commits that move A between partners 1 and 2 every four ticks, with the old partner's last re-arm answered after A's active partner has changed and the new partner's switch stamp before or after A's; the moves, the late answers and the first pairings with the new partner are counted and required. Top tests mode_interval_b_pause and mode_interval_partner_move (reached and required)
   * - R5-2
     - A pairing B tick stamp whose arm was deferred (behind B's previous response, or behind an older-tick re-arm that now sends no trigger) is used without the check for skipped B edges, which covers only triggered and ahead stamps. With B at 24 MHz after a pause, B's deferred tick arm captures the second B edge after A plus the holdoff, and the interval is 4 cycles long, unflagged.
     - high
     - Fixed. kt_timebase sets the late bit on a tick arm that goes out after the cycle of the latest tick it carries, and a pairing B stamp with late set is checked by its event count like a triggered one.
     - kt_seq unit testbench (after a pause the merged late arm's count is one or two to four edges above the held capture, as a fast B gives, and both outcomes are counted and required); a copy of the design that checks only triggered stamps fails it (68 errors). kt_timebase unit testbench (late bit of every arm against its model, required to occur). Top test mode_interval_late_fast_b (reached and required)
   * - R5-3
     - Gate-by-partner totalize takes any TRIG record of the counted channel as the answer to its trigger. After a commit that turns a time interval pair into mode 0 and gate-by-partner totalize on the same two channels, a re-arm of the old epoch answered after the switch counts as the answer, the trigger count stays one ahead for the whole epoch, and gates span two partner intervals unflagged while the counted input is slower than the partner's ticks.
     - medium
     - Fixed in kt_seq with the rule of pulse width: only a TRIG record of C's loaded epoch answers C's trigger, a TRIG stamp of another epoch is ignored, and every switch record of C clears the unanswered trigger.
     - kt_seq unit testbench (channels 1 and 2 alternate between a time interval pair and mode 0 with gate-by-partner totalize, with a re-arm of the old epoch answered after both switch stamps, one in four empty, and C's input about as fast as the partner's ticks; the run must see old-epoch TRIG records meet an unanswered trigger, and the old rule in a copy of the design fails it with a trigger out of turn); top test mode_interval_to_total (reached and required)
   * - R5-4
     - Channels that take triggered arms (B of a time interval pair, pulse width, the counted channel of gate-by-partner totalize) are skipped by kt_calib while they run (R4-5), so they keep the table they had as long as the role lasts; a pair started from reset flags every result uncal.
     - medium
     - Fixed. kt_seq drives a quiet bit per channel (no time interval measurement waits for the channel as B, no pulse width measurement in progress, and for the counted channel of gate-by-partner totalize the latest own tick answered with no trigger out). kt_timebase gives a channel in a triggered role calibration arms only in slots where the bit is high and its latest record has reached kt_seq (response 11 or more cycles back), never ahead of a deferred tick, and kt_calib goes round robin over every running channel again. An assertion in kt_timebase checks that no trigger of such a channel meets its calibration arm.
     - kt_timebase unit testbench (the model predicts every calibration arm from the quiet bits; a directed case calibrates B of a pair, a pulse width channel and a counted channel while a kt_seq stand-in triggers them, and checks that no trigger meets a calibration arm); kt_seq unit testbench (the model predicts every quiet bit and requires each role to hold one low); kt_calib unit testbench (runs swap on B, a pulse width channel and a counted channel in their roles, and a role taken in mid-run keeps its run); top test calib_triggered_channels once the reference model follows the rule; top test calib_triggered_deferred (B at S = 96 and a gate-by-partner counted channel with deferred ticks in the cycles a calibration arm could go ahead of them but for the role, counted and required, every arm predicted; the counted channel takes no calibration arm while its partner times out, and takes them again once it answers). A copy of the reference model that lets these channels calibrate ahead of a deferred tick fails it.
   * - R5-5
     - "Ahead" in the rule of B's ticks is defined for tick records only, so a TRIG record of B that belongs to A's next tick (a re-arm asked by an ahead record, answered before A's stamp of that tick) sends no trigger, and the next tick stamp of B pairs as ahead with skipped edges and is left out as ambiguous.
     - low
     - Fixed. Every B record of a tick after A's latest is ahead, tick or TRIG, and re-arms B until A's stamp of that tick arrives.
     - kt_seq unit testbench (A's stamp held back 20 to 35 cycles behind B's capture so that the re-arm answers first, counted and required); a copy of the design that does not count TRIG records as ahead fails it (40 errors). Top test mode_interval_trig_ahead (reached and required)
   * - R5-6
     - Rules a verifier needs are unstated: a trigger driven in the cycle of a stop (w + 2), which a pulse width trigger at r + 10 can meet; a time interval or ratio channel whose partner is itself, or whose B runs on its own schedule, is not refused; which mode of A (active or loaded) decides a newer-epoch B stamp; the legal range of FE_LATENCY that the SPAN bound assumes (2 FE_LATENCY + 7 at most S_f). The reference model takes S_f in the 10 s limit of SPAN where the design and the specification take the channel's own S.
     - low
     - Fixed. The specification states each rule: kt_timebase decides a stop in w + 1, so a trigger driven in w + 1 or later, or still waiting then, is dropped and gives no record, and no arm goes out in the stop cycle; a newer-epoch B stamp is decided by A's active copy in the cycle A's sequencer takes it; FE_LATENCY must be at most 44; the 10 s limit of SPAN takes the channel's own SAMPLE, with an example on the partner's schedule. Commit validation refuses with PAIRING a time interval or ratio channel that is its own partner, or whose enabled partner is not armed from it, so such a channel on its partner's schedule is always refused.
     - kt_regs unit testbench (own partner in time interval and ratio, B on its own schedule or armed from a third channel, ratio A on B's schedule, SPAN before PAIRING, a disabled B accepted, the own S at and one above the 10 s limit on the partner's schedule). The stop-cycle trigger and the newer-epoch B rule describe the design as it was and have no new test; top test commit_rules_pairing
   * - R5-7
     - The rule of B's ticks set D to 0 on every record of B while A's loaded mode was not time interval, so when B switched first and its switch stamp and the answer to its re-arm came before A's switch stamp, D lost the -1 of B's ahead capture. B's later capture of A's next tick, taken before A's stamp, then counted as of the current tick after its measurement had paired and sent no re-arm. The long reconfiguration run showed it (cycle 274668 of seed 1).
     - high
     - While A's loaded mode is not time interval, a record of B with a newer epoch than A's counts by the usual rules of B's ticks, and only other records set D to 0.
     - kt_seq unit testbench (a ratio pair taken into time interval with A's switch stamp delayed, B's switch stamp and re-arm answer first); make reconfig
   * - R5-8
     - A ratio channel with a disabled B is accepted, which the first wording of the R5-6 fix stated outright. Each ratio job waits for B's gate of the same index, and a disabled B closes none after its switch, so every job leaves only when A closes its next gate, flagged no-signal and no-data, a whole gate (up to 1,000 s) late.
     - medium
     - Commit validation refuses with PAIRING a named enabled ratio channel whose partner is disabled. A time interval channel still accepts a disabled B, because its jobs do not wait for B.
     - kt_regs unit testbench (ratio with a disabled B refused, time interval with a disabled B accepted)
   * - R6-1
     - With kt_stats' block job waiting for its staging register (up to 10 cycles while kt_fin copies the previous one), the kt_stats unit testbench's flood of 64 flagged results in consecutive cycles, each of four channels closing a block, overflowed the 8-entry result queue.
     - medium
     - kt_fin cannot retire results that fast: its reader passes one job per 12 cycles at most and each unit holds at most two finished jobs, so at most six results leave in consecutive cycles. The specification states that spacing under Block statistics, and the testbench floods at it. Assertions in kt_fin check the run of six and the bound over longer spans (8 + n / 12 results in n cycles, as a leaky bucket). No unit test retires results near the longer bound: in copies of the design, the kt_fin and kt_fin_budget unit testbenches still passed with the bucket refilled once per 40 cycles and failed with once per 200.
     - kt_stats unit testbench (floods of flagged results at kt_fin's retirement rate)
   * - R6-2
     - The budget takes one gate per channel per 960 cycles, but a no-signal empty record closes a gate at any tick. Four channels in regression with S = 96, G = 10 and TIMEOUT = 16 on a 1 MHz input that misses every third pulse close a two-stamp gate every 288 cycles each, 13.3 full regression jobs per 960 cycles (about 4,300 unit cycles against 2,880), so kt_fin's queue grows by about 4.5 jobs per window and a job finds it full after about 3,500 cycles.
     - high
     - Fixed. A no-signal event no longer closes a gate. An empty record flags the open gate missed (R8-7), and the gate closes at its boundary. Only an empty boundary or switch record (in gate-by-partner totalize an empty TRIG record of the loaded epoch) closes it on its last stamp, flagged no-signal, with the gap flag on the next gate. An empty TRIG record of another epoch flags nothing (R8-5). Regression sends no sample for the other empty records. A channel therefore closes one gate per boundary tick outside commits, and kt_seq asserts that an empty record closes a gate only as a boundary.
     - kt_seq unit testbench (timed-out arms in the middle of a gate in every mode, the gate closed at its boundary flagged missed and the next one flagged gap, a timed-out boundary arm and the gap after it, no-signal with no gate open, each counted and required, with every regression sample checked); a copy of the design with the first close rule failed the testbench of that time (1,551 errors). kt_fin_budget unit testbench (the jobs the R6-2 input now gives: one regression job flagged missed and gap, a third of them also no-signal, and one block closed early per channel per 960 cycles, boundary stamps deferred by up to 41 cycles, 40 windows; no job meets a full queue). The R6-2 input itself runs at the top level only. Top test nosignal_budget (the row's input on four regression channels for 24,000 cycles; 25 gate results per channel and at least 92 gates with a timeout and seven or more samples, required; the design before the fix gave 85 results per channel and kt_fin queue-full assertions).
   * - R6-3
     - A commit switches a regression channel to reciprocal mode. The regression job of the switch stamp enters kt_fin up to m + 336 from kt_lsq, while gate 0 of the new mode can close on a timed-out tick near m + 117 and its job enters from kt_seq near m + 125, so the channel's results leave out of gate order.
     - medium
     - Fixed for a switch out of regression or time interval. kt_seq counts each channel's closes sent to kt_lsq whose job has not yet arrived at kt_fin, with the epoch of the last one, and holds a job of a newer epoch at the head of the channel's queue until that count is zero. The job then arrives two cycles after the kt_lsq job at the earliest. A held job is not yet an entry of kt_fin, and the pulse width sums queue now has three entries for the gates that can close during the hold. The switch into regression is not fixed: the old mode's job is never held, and the first kt_lsq job of the new mode, 9 cycles after the next tick's no-signal record, can overtake it when it waits behind a busy staging register or for a ratio partner. The specification states both under Measurement sequencing, and assertions in kt_seq check every channel's gate order over both sources' hand-overs.
     - kt_seq unit testbench (case order: four rounds of a regression gate at S = 96 and G = 10 and a switch to reciprocal whose arm waits 895 cycles for its edge, so that the next boundary stamp closes gate 0 of the new mode 65 cycles after the switch stamp, with kt_lsq's jobs handed over 332 cycles after their closing samples; gate 0's job is held in every round, counted and required; a copy of kt_seq without the hold fails it with 6 errors); the testbench checks every channel's gate order over both sources in all its phases. No test reaches the switch into regression. Top test mode_regression_to_recip (the new-mode gate closes before the old regression job arrives in every round, reached and required). The switch into regression or time interval is covered by kt_lsq's hold (R8-3): top test order_into_regression (a ratio pair whose B answers late switched into regression and into time interval while other channels keep kt_seq's staging register busy, the old job still waiting at the first close of the new mode reached in both directions and required; every channel's results checked in gate order at kt_fin's result port; the design before the hold put results out of order in the time interval direction).
   * - R6-4
     - Pulse width channels close a no-signal gate at every tick when the falling edge comes after the trigger's timeout (three channels at S = 96 give three pass-through jobs per 96 cycles). Behind one regression job of 354 cycles about eleven of them wait for in-order retirement, so ordinary jobs hold 12 entries and a commit accepted by ROOM with 8 ordinary entries in use can no longer place its reserved and block jobs.
     - high
     - Fixed by the rule of R6-2. A timed-out f or r2 arm of the loaded epoch flags the gate missed and abandons the measurement, and the gate closes at its boundary, so a pulse width channel closes one gate per boundary tick whatever its falling edge does. A timed-out re-arm of another epoch abandons nothing (R8-5).
     - kt_seq unit testbench (timeouts of r1, f and r2, each counted and required, with every job checked against the model); the copy with the first close rule failed the testbench of that time. No run of kt_fin under three pulse width channels. Top test nosignal_pulse_room (three pulse width channels whose every measurement times out beside a regression channel, 12 commits accepted by ROOM with ordinary entries in use, every result and ROOM answer against the model; the design before the fix gave 257 results per pulse width channel against at most 40).
   * - R7-1
     - S = 96,000, TIMEOUT = 48,000, HOLDOFF = 70,000. B's re-arm of tick m - 1 is still out when A's stamp of tick m starts its measurement, and times out 12,000 cycles later. Its empty record ended the waiting measurement, which was neither used nor counted, although B's late arm of tick m captures a B edge past the threshold.
     - medium
     - Only an empty record of B of the measured tick (its tick and tick channel equal to A's latest tick, and A's loaded epoch) ends the waiting measurement. An empty record of an older tick only ends that tick's re-arms.
     - kt_seq unit testbench (case TI_EMPTY_OTHER, required); top test mode_interval_empty_other (the row's case with its figures divided by 100, and a form in which B's late tick arm itself pairs, both reached and required); the reference model in every time interval top test
   * - R7-2
     - A commit keeps the pair and changes B's edge from rising to falling while B's old arm is out at A's switch tick, with B at 12 MHz and HOLDOFF = 2. The old arm captures a rising edge, B's late switch arm misses the first falling edge past the threshold and captures the next one, and the count check (at most one above the previous stamp) passes, so an interval one B period too long was used without a flag.
     - high
     - A late or triggered pairing stamp is ambiguous when B's previous stamp captured the other edge, as well as when its count is more than one above that stamp's.
     - kt_seq unit testbench (case TI_EDGE_CHECK, required); top test mode_interval_rearm_edge
   * - R7-3
     - A commit moves A from partner 1 to partner 2 while channel 1's re-arm of A's last old tick is out. Its record reaches kt_seq after A's switch cycle, when A's active partner is already channel 2, so it is not a record of B, and the measurement it would have paired is replaced by A's switch stamp without being counted.
     - medium
     - Fixed. Until A's switch record reaches kt_seq, A's sequencer also takes the records of the partner of its loaded settings, through a second set of registered compares in kt_seq_ti. A stamp of class current at or past the threshold pairs, one before it ends the measurement as ambiguous, an empty one ends it uncounted, every other record is not seen, and none of them re-arms. The skipped-edge check compares such a stamp with the old partner's own previous stamp. R8-4 gives the new partner's records in the same window.
     - kt_seq unit testbench, partner-move phase (in two moves of three A's switch stamp comes 30 to 50 cycles late, and one epoch in three has a holdoff past A's next tick; the old B's re-arm answer comes early in the window, one in four empty, or late behind the new partner's records, or in the cycle of the new partner's switch stamp (R8-4); pairing, ambiguous end, uncounted end and ignored records are each counted and required, and every trigger is checked, so none goes to the old partner); a copy of the design that ignored the old partner failed the testbench of that time (335 errors). Top test mode_interval_partner_move once the reference model follows the rule. Top test mode_interval_old_partner (A's switch stamp about 410 cycles after its switch cycle, the old partner's answer in that window past the threshold, before it and empty, three rounds each, reached and required; it fails on the design before the fix). Top test mode_interval_new_partner (the new partner's first edge after A's switch is past the threshold and comes before the old partner's answer, taken by its own last tick arm as class other or by its switch arm as ahead, each reached in four of four rounds and required, and the old partner's answer pairs after it); copies of the reference model that let the new partner's records end the measurement fail it against the design with 19 errors, or 11 and 18 when only its other or only its ahead records do. Top test mode_interval_old_empty_cal (the old partner's answer empty in every round, and while a calibration run is on the new partner it takes 37 slots between that record and A's switch stamp, which cal_quiet allows only once the record has ended the measurement; reached in 7 of 30 rounds and required); a copy of the model that leaves the measurement waiting fails it with 799 errors, calibration arms not expected.
   * - R7-4
     - The rule that an ahead B stamp re-arms B applied whatever A's mode. A streaming ratio B at 24 MHz with A at 1 MHz and S = 96 was re-armed about every 17 cycles until A's stamp, beyond the stream budget, and a gate-by-partner counted channel would get extra gate boundaries.
     - high
     - An ahead B record of A's epoch re-arms B only while A's loaded mode is time interval, and one of a newer epoch only while A's active mode is.
     - kt_seq unit testbench (every trigger is checked against the model, with ratio pairs and gate-by-partner totalize in the closed loop); top tests reconfig, mode_pairs_load and mode_ratio_fast_b_stream (B records ahead of A counted and required, records per tick and ring records per channel checked)
   * - R7-5
     - Channel 0 follows channel 2's schedule, whose tick count stands near 10,000,000, and a commit takes it onto its own schedule in time interval. L compared without its channel classed B's switch stamp as older or as ahead by the value of an unrelated count, so B was not re-armed and the first interval of the new epoch was lost.
     - medium
     - L keeps the tick channel of A's latest tick record. While it is not A, every tick of A's schedule counts as after L.
     - kt_timebase unit testbench (tick numbers of a channel that leaves its partner's schedule); top test mode_interval_partner_move
   * - R7-6
     - A pulse width response in w - 9 drives its trigger in w + 1 for a commit that stops the channel in w, and its arm would go out in the stop cycle w + 2 and escape the stop's disarm, holding the stop and the commit for up to TIMEOUT.
     - medium
     - The specification now states that a stop drops every trigger from w + 1, so no arm of any kind goes out in w + 2. The design already behaved so.
     - kt_timebase unit testbench (its model holds the stop rule in every cycle with random triggers); top test mode_pulse_stop_trigger (stops swept from r + 7 to r + 14, a trigger in w + 1 reached and required). At the ports the stop's two guards against a trigger in w + 1 (the trigger dropped, and no arm in w + 2) have one outcome. Such a trigger could arm no earlier than w + 2, and from w + 2 the channel is stopped and takes no trigger, so either guard alone keeps the arm out and no top test can tell a fault in one of them. A trigger kept past the stop would arm at the next start, and the model checks every arm of those starts in mode_pulse_stop_trigger.
   * - R7-7
     - The ROOM example of the commit protocol put the stop's marker in m = 1,008, one cycle early, and the reservation text and the job path text defined a job's arrival cycle differently once jobs were held at the staging register.
     - low
     - The example now gives m = 1,009 and the job time symbolically, and a job arrives in the first cycle of its valid in both texts.
     - top test mode_room_exact and every top test that commits (ROOM predicted exactly)
   * - R7-8
     - A pulse width channel whose r2 answers 11 cycles before a calibration slot, while its run collects hits: the specification allows the calibration arm in that slot (r + 11), but kt_timebase counted the response age from ``response_i``, a cycle after the macro's response, and armed in the next slot. The reference model and the design then disagreed arm by arm.
     - low
     - kt_timebase's age counter stops one cycle earlier, so the arm goes in slot r + 11 as stated. The kt_timebase unit testbench's own model counts from ``response_i`` with the same rule.
     - top tests calib_triggered_background, reconfig_cal and calib_ti_partner (under both simulators); kt_timebase unit testbench
   * - R8-1
     - Four regression channels on one input at S = 96 and G = 10, each with a boundary arm that waits for an edge while the input pauses. The ticks of the next two boundaries merge into the waiting arm, and when the input resumes the capture that ends the wait, the merged boundary arm and the arm of the third boundary close three gates per channel within a few dozen cycles. With a block closed after each gate that is 24 ordinary jobs at once, while the 16-entry queue left ordinary jobs only the 8 entries beside the reservations, so a job finds the queue full and is lost.
     - high
     - kt_fin's queue has 32 entries, and each bank is 512 words of 64 bits in two 512x32 macros, still six in all. ROOM refuses when the unreserved entries plus the reservations plus 2 * (channels named) exceed 32, the reservations keep their limit of 8, and FIN_ROOM's free count is bits 5:0. Every bank's read data is registered before the source select, because the 512-word macros are about 1.3 ns slower, and the reader starts in the cycle of the entry's last write, so the job times stay as they were.
     - kt_fin unit testbench (16 bursts on top of full-load windows with 8 reserved entries held, regression and reciprocal jobs from their own sources; worst ordinary occupancy 24 and every job finding room required, every burst counted and required; a copy of the design with the 16-entry queue fails it, with 235 jobs due at a full queue); kt_regs unit testbench (ROOM and FIN_ROOM at 32 entries)
   * - R8-2
     - An arm times out inside a gate and the input then pauses, so the boundary arm waits for its edge across the next ticks. Its late stamp closes the gate, and the gate it opens closes at the next boundary tick a few dozen cycles later. That short gate carried no flag and entered its statistics block as a whole one.
     - high
     - The gate that a missed gate's closing stamp opens is flagged gap, so a gate that a late boundary shortened after a timeout leaves the block. A wait shorter than TIMEOUT leaves no timeout and so no flag, and the design cannot tell it from a slow input. The specification therefore advises TIMEOUT of at most S for statistics on an input faster than 1/S (Measurement sequencing).
     - kt_seq unit testbench (a missed gate and the gap on the gate after it, case GAP_AFTER_MISSED, counted and required; every job's flags checked); a copy without the gap rule fails it (256 errors). The short wait below TIMEOUT is not tested, because it leaves nothing to check.
   * - R8-3
     - Channel 0 switches from ratio to regression while its ratio job still waits for a late B stamp, so its first kt_lsq close must wait for that job, for up to 200 cycles (one pass of kt_seq's staging register over the 20 jobs of its queues). The hold kept the close in kt_lsq's accumulator stage and so stopped the whole engine. Closes of channels 1 to 3 one to three cycles later waited behind it, and under full load the jobs of channels that met no hold left up to 415 cycles after their closing samples, past kt_lsq's stated 332 cycles, the kt_lsq entry times of the commit protocol and the 76-cycle service bound. The two job slots per channel were also too few for three bunched closes and a stop.
     - high
     - kt_lsq's arbiter passes over a channel whose head sample is a held close and serves the others, and the held channel's later samples wait in its queue. A hold of 200 cycles leaves at most seven samples in the queue of eight, a job of the held channel leaves within 760 cycles, and every other channel keeps 332. Each channel has four job slots. Assertions check the 200-cycle hold bound and that every close finds a free slot.
     - kt_lsq unit testbench (20 cases of one channel held for 200 cycles while the other three close gates whose jobs must leave during the hold, with every channel at the input bound, and 12 cases of three closes within 9 cycles and a stop, half of them held; every job checked against 332 cycles, or 760 after a hold of its own channel). A copy with the engine-wide hold fails it with 183 errors, and one with two slots with 304 errors and 305 assertion failures. Top test order_hold_envelope (A switched between ratio with a silent B and regression at S = 96 and G = 10 as fast as ROOM allows, a kt_lsq hold in every one of 12 rounds 2,880 cycles apart, each of 20 cycles with two samples queued, counted and required; no assertion fires). It reaches holds more often than the bound assumes, but not a 200-cycle hold or a queue near eight.
   * - R8-4
     - A commit moves A from partner 1 to partner 2 while channel 1's re-arm is out and A's switch stamp is late. Channel 2's switch stamp (ahead, of the newer epoch) or a late capture of its own schedule (class other) came past the threshold before channel 1's answer and ended the waiting measurement as ambiguous, although channel 2's edges say nothing about channel 1's. When both came in one cycle, channel 2's record went first.
     - medium
     - Until A's switch record, stamp or empty, the new partner's ahead records re-arm it and end nothing, and its records of every other class are ignored. The old partner's record of a cycle is taken before the new partner's. kt_seq_ch hands kt_seq_ti the window and the loaded-partner compare from flops, so no new path runs through the switch decision.
     - kt_seq unit testbench, partner-move phase (the new partner's late own capture and its ahead switch stamp before the old partner's late answer, and its switch stamp in the cycle of that answer; cases TI_WINDOW_OTHER, TI_WINDOW_AHEAD and TI_WINDOW_BOTH, counted and required). Copies that let the new partner's records end the measurement fail it (81 errors), as do one that lets only its other records end it (77), one that lets only its ahead records end it (12) and one that drops the old partner's record in a cycle with a new partner's record (30).
   * - R8-5
     - A pulse width channel switches to reciprocal, or back, while an arm of its old epoch is out, and that re-arm times out after the switch stamp. Its empty TRIG record of the old epoch flagged gate 0 of the new epoch, and in pulse width it also abandoned the measurement that the switch stamp had started, so a flag of one epoch reached a result of another.
     - medium
     - An empty TRIG record of an epoch other than the loaded one only sets NO_SIGNAL[c]. It flags no gate, leaves the gate state alone and abandons no pulse width or time interval measurement.
     - kt_seq unit testbench, pulse width cases (channel 3 goes round reciprocal, pulse width and time interval, with an old-epoch re-arm after every switch, three of four timing out; cases STALE_TRIG_RECIP, STALE_TRIG_PULSE and STALE_TRIG_TI, counted and required). Copies that let the record flag the gate, abandon the pulse width measurement or end the time interval measurement fail it (33, 2,298 and 24 errors).
   * - R8-6
     - The example of kt_seq's hold (a switch out of regression) had gate 0 of the new mode close on a timed-out tick near m + 117. Under the rule of R6-2 a timed-out tick no longer closes a gate, so the example, the kt_seq unit case and the top test mode_regression_to_recip no longer reached the hold, although it is still needed when the switch stamp is late. REARM_MIN was used without a value.
     - low
     - The example now has the switch arm wait 880 cycles for its edge (S = 96, G = 10, TIMEOUT = 900), so the next boundary stamp closes gate 0 near m + 65 while the regression job can still be in kt_lsq. REARM_MIN is given as 4 cycles.
     - kt_seq unit testbench (the case of R6-3, steered to the late switch stamp, held in every round and required); top test mode_regression_to_recip (gate 0 must close after the old regression job has left)
   * - R8-7
     - A timeout inside a gate flagged the whole gate no-signal, so the gate left its statistics block and closed it early, although it still spans its two boundary stamps and its value is exact in every mode with statistics.
     - low
     - The new result flag missed (bit 10) marks such a gate, which stays clean. no-signal is kept for a gate closed by a timed-out boundary or switch arm, or in gate-by-partner totalize by the partner's tick without a trigger.
     - kt_seq unit testbench (clean missed gates in reciprocal and regression, cases MISSED_CLEAN_RECIP and MISSED_CLEAN_LSQ, counted and required; every job's flags checked); a copy that flags such a gate no-signal fails it (520 errors). The top-level reference model and kt_stats' use of the flag are not covered here.
   * - R8-8
     - Channel 1 counts in gate-by-partner totalize on channel 2 (S = 960, G = 4), and a commit makes it the B of a pair on channel 0. A tick stamp of channel 2 reaches kt_seq after channel 1's switch in kt_timebase and 11 cycles before its switch stamp. The specification asked for a TRIG arm of the old epoch, and the design sent none, because kt_seq_total looked at the stamps of the active partner, which already named channel 0. Had the trigger been sent while channel 1 was busy, A's re-arm caused by channel 1's switch stamp could have found it still waiting in kt_timebase, which must never hold two triggers of one channel.
     - low
     - The specification now sends no trigger and closes no gate for a tick record of P that reaches kt_seq while C's active settings are no longer gated totalize by P, and the reference model follows it. kt_seq_total checks the active settings and the partner each record came from, because the active partner alone still let P's old-epoch stamps trigger C when the commit kept P as the partner (C made the B of P), and let stamps of a new partner that carried C's loaded epoch trigger it.
     - Top test nosignal_modes, seeds 170 and 174 under both simulators. The reference model counts the case (total_partner_after_switch), which seed 170 and the Verilator run of seed 174 reach and the simulator's run of seed 174 does not, so it is not required there. Top test mode_total_to_partner_b makes C the B of its own partner P and sweeps P's edge from 17 cycles before C's switch to 40 after it over eight rounds. In seven of them an old-epoch stamp of P that the active partner alone would let trigger C reaches kt_seq between C's switch and its switch stamp (total_partner_kept_after_switch, required in six). A copy of the reference model that triggers on the active partner alone fails it against the design with 36 errors, a triggered arm of C expected and not seen. kt_seq unit testbench, totalize case: channel 2 counts on channel 1 and is moved into B of a pair on channel 1, or by a commit of channel 2 alone into another mode on channel 1's ticks or into gate-by-partner totalize on channel 0, whose stamps carry channel 2's loaded epoch. In each of the three, a tick stamp of the old or the new partner with that epoch arrives between the switch and the switch stamp (case TOTAL_PARTNER_AFTER_SWITCH, counted for each and required). Copies of the testbench model fail it against the design with the older rule (927 errors) and with a check of the active settings that leaves out the partner (658 errors), and so does the design before the change (1,243 errors).
   * - R9-1
     - Reciprocal at S = 96, G = 10 and TIMEOUT = 2,500 on a 1 MHz input that pauses from cycle 450 to 4,700. The arm of tick 480 times out, so gate k is flagged missed and stays open. A deferred arm that carries the boundaries 960, 1,920 and 2,880 captures the edge at 4,700 and closes gate k, and gate 3 opens flagged gap. A merged arm closes gate 3 after 96 cycles, and the arm of tick 4,800 closes gate 4 after another 96 cycles with no flag. Gate 4 is a tenth of a gate and clean, and gate k spans five gates, is flagged only missed and is clean too, so both enter the statistics block.
     - medium
     - Not fixed. The case needs TIMEOUT longer than about two gates, and a fix would flag every gate whose closing record carries more than one boundary, a change to the sequencer's close path. The specification now states these flags (Measurement sequencing, Block statistics), and its advice for statistics (TIMEOUT at most S, R8-2) prevents the case, because every arm that waits across a boundary then times out. Listed in the README's known issues.
     - No test.
   * - R9-2
     - A commit moves time interval A's partner from channel 1 to channel 2, which was armed from A's ticks in mode 0 and shares A's epoch. A stamp of channel 2 of A's latest tick and the old epoch reaches kt_seq before A's switch stamp. It is of class current, and the specification listed only the new partner's ahead and other records in the R7-3 window, so the general rule (an early current stamp re-arms B) could be read to send a trigger of the old epoch to channel 2.
     - medium
     - The specification now says that the new partner's records of class current or other are ignored in the window, neither pairing, re-arming nor ending the measurement, and that only its ahead records re-arm. The design already behaved so.
     - Top test mode_interval_new_partner (the new partner's ahead and ignored records in the window, each required, interval results checked by the reference model). It does not count the new partner's current records apart from its other ignored records.
   * - R9-3
     - Channel P at S = 960 and G = 1, and a counted channel C in gate-by-partner totalize on P with TIMEOUT = 10,000. P's input pauses from cycle 60 to 2,850 and C's from 60 to 2,845. C's trigger arm from P's tick 0 captures near 2,845, and P's waiting arm, its merged arm and its tick-2,880 arm each trigger C again, so C closes four gates in about 215 cycles, where the specification allowed three in any span of G ticks and sized kt_seq's job store and kt_fin's 24 ordinary entries on three.
     - medium
     - The specification now states the four-close burst of a counted channel. kt_seq's job store of five takes the four closes and a stop's partial job, with no entry to spare. kt_lsq is not involved, because totalize jobs come from kt_seq. The review counts at most about 23 ordinary kt_fin jobs by the block rules against 24, a count that was not derived again.
     - Top tests review_partner_burst (seeds 190, 193) and review_partner_burst_stop (191, 195): three counted channels on one partner, offsets swept over eight rounds, four closes of a channel within one partner tick required (reached in 8 of 8 rounds, tightest 212 cycles; five with the stop's partial gate), every result checked in the result ring. kt_fin held at most 12 ordinary entries (17 with reservations) by its probe, and no assertion fired. kt_seq's job store is seen only by its assertions.
   * - R9-4
     - ROOM's example accepted a commit with 26 ordinary jobs in flight, while the text before it bounds ordinary jobs at 24. If 26 were reachable, the accepted commit would leave no entry for the next ordinary close, which ROOM cannot refuse. If the bound holds, the first clause of ROOM's rule never decides alone.
     - low
     - The example now has 24 ordinary jobs and a commit of three channels (24 + 2 + 6 = 32). The specification says that the first clause never decides alone at the ports and stays as a guard.
     - kt_regs unit testbench (kt_fin's counts driven directly, 29 unreserved entries, a commit of two channels refused with ROOM).
   * - R9-5
     - A pulse width channel switches to regression after a wait, and its pulse width job is complete only some 20 cycles after its closing record. If seq_pending counted that job only once its sums were complete, kt_lsq could take the first regression close meanwhile, and the channel's results would leave out of gate order.
     - low
     - Text only. A pulse width job enters the channel's queue with its closing record and takes its sums at the head, so seq_pending covers it from that record. The specification now says so. The design already behaved so.
     - kt_seq's assertions on every channel's gate order across both sources, in every test. No test is steered to a pulse width switch into regression after a wait.
   * - R9-6
     - Time interval A at S = 96 and G = 10 whose arm waited across boundaries: the three boundary stamps of the burst bring their intervals, five or six samples within about 30 cycles, more than the input bound of Regression sums (4 + floor(W / 80)) allows. With three busy regression channels, the fifth waiting sample could wait some 20 slots, and its job could leave kt_lsq about 408 cycles after its sample, against the stated 332, which also feeds the result latencies.
     - medium
     - Not fixed. The specification now says that the input bound is not derived for this burst and that the queue of eight still holds it.
     - Top test review_interval_burst (seeds 192, 194): three closes of A within one tick in 12 of 12 rounds, beside three regression channels at S = 96. The latest kt_lsq job entered kt_fin 281 cycles after its closing sample (332 allowed), and the latest result 1,038 cycles after its closing record (1,128 allowed with a busy queue). The case of the review was not reached, and kt_lsq's input is not observed, so the number of samples in a burst is not measured.
   * - R9-7
     - Text that the burst of R8-1 contradicts: Job hand-over said that closes come at least 96 cycles apart, Measurement sequencing that over any span a channel closes at most one gate more than its schedule has boundaries, the R6-2 example that its gates are flagged missed (after the first they are flagged gap as well, so that input forms no statistics block), and Block statistics that the switch's result comes up to 1,000 cycles after the marker (Latencies allow 1,128).
     - low
     - Text fixed in each place.
     - None needed.

   * - R10-1
     - Channel 2 runs mode 0 on its own schedule (S = 1,297, G = 5), channel 1 follows it and channel 3 runs on its own (S = 568, G = 21). One commit stops channel 2, puts channel 1 on its own schedule (S = 96, G = 71) and makes channel 3 follow channel 1. Channel 1 switches in w + 2, but kt_timebase did not announce a switch that a partner's stop causes, so channel 3 never saw channel 1's first tick under the new settings, kept arming on its old schedule, and PENDING read 0xE until reset. Every later commit naming channels 1 to 3 was refused with OVERLAP.
     - high
     - Every switch onto a channel's own schedule is announced, also one that a partner's stop causes, so channel 3 switches in w + 2 on channel 1's tick.
     - Top test switch_leader_stop_join (seed 701), four rounds, arms in w + 2 and PENDING checked at the ports. kt_timebase unit testbench, a directed case of the same commit.
   * - R10-2
     - Channel 2 follows channel 0, and one commit starts channel 3, makes channel 0 follow it and puts channel 2 on its own schedule. Channel 0 joins channel 3 in w + 3 and so ends its own schedule. Channel 2 switched only on a boundary of channel 0's own schedule or on its stop, so it never switched (PENDING 0xD for good), and when channel 3 was already running and a boundary of channel 0's schedule came before channel 3's, channel 2 switched there, under its new epoch while channel 0 still ran its old one.
     - high
     - A follower whose partner joins a third channel switches in the cycle of the partner's join, with a boundary arm of its own schedule. kt_timebase decides switches in three steps (channels that depend on none, joins of those, followers leaving on such a join) so that no loop runs through the channels. Two pairs that swap crosswise would wait on each other, so the lower-numbered follower switches at its partner's first boundary in w + 3 or later and the other three in that cycle. A follower that waits for its partner's join takes no calibration arm.
     - Top test switch_leave_partner_join (seed 702): switch cycles, PENDING, gate indices, calibration arms and the crosswise swap checked at the ports. kt_timebase unit testbench cases of the join of a starting and of a running channel, a swap and the crosswise swap.
   * - R10-3
     - Ratio A on channel 2 (S = 200, G = 5) with B on channel 1 on A's schedule. B's input stops, and a commit stops A and puts B on its own schedule 14 to 23 cycles after A's boundary tick. A's partial job waits for B's gate of its index, which B, silent and switched, never closes. FIN_ROOM stays 0x120 and every commit naming either channel is refused with ROOM until reset. The same happens when one commit stops both and B's stop record comes first, when A becomes gated totalize by a silent channel with B stopped, and with both inputs silent.
     - high
     - Every record of B that is not a TRIG record gives B's position (epoch and gate index of its tag, the new epoch for a switch or stop). A waiting job leaves without B, flagged no-signal and no-data, when the oldest kept B gate is newer, when no B gate is kept and B's position is past the job's gate, or when A closes its next gate. The job leaves at most four cycles after the later of its own close and the record of B that passes it (Ratio A/B).
     - Top tests ratio_leave_b_switch (751), ratio_leave_stop_order (752), ratio_leave_a_joins (753) and ratio_leave_both_silent (754): the partial result, FIN_ROOM back to 0x20 and a later commit accepted. kt_seq unit testbench, seven directed cases. Assertion passed_gate_leaves.
   * - R10-4
     - Channel 1 follows channel 2, and a commit makes channel 1 a ratio A with channel 0 as its B. A's list of B gates was filled from the partner of A's loaded settings whatever A's mode and was kept across A's switch, so channel 2's gates of the new epoch were taken as B gates. A's gate 3 left without B, or was paired with channel 2's gate of the same index and reported a ratio of channel 2's counts.
     - high
     - A keeps the gates and position of one channel: the waiting job's partner, otherwise the partner of its loaded ratio settings, otherwise none, and drops them when that channel changes.
     - Top test ratio_partner_change (755), every ratio result compared with its own partner's gate. kt_seq unit testbench.
   * - R10-5
     - Ratio pair at S = 96 with B on A's schedule. A's input stops, B closes gates N and N + 1, and a commit stops both so that both stop records reach kt_seq in one cycle. B's gate N + 2 was pushed onto the full list of two in the cycle in which A's job N entered its holding register and dropped gate N first, so A's partial gate N left without B.
     - medium
     - A third B gate is kept for one cycle, and the oldest is dropped in the next cycle unless the waiting job takes it then. A job whose gate closes a cycle or more later sees only the two that remain (Ratio A/B).
     - Top test ratio_third_gate (756), the stop swept over six ticks of B's gate N + 2. kt_seq unit testbench.
   * - R10-6
     - Time interval A silent, B at a constant 7 to 12 MHz. Each of B's tick stamps starts a chain of re-arms, and a deferred tick arm of B can take the channel in the cycle in which a trigger arrives, which then waits for that arm. The trigger from the arm's predecessor then arrives while the first still waits. kt_timebase held one trigger and dropped the second, so a measurement could end without its interval, and the assertion trigger_not_waiting fired.
     - high
     - kt_timebase holds the waiting triggers of a channel and arms them oldest first, at most two (three when FE_LATENCY is below 2), and a stop drops them. The specification no longer claims that two never meet (Triggered arms).
     - Top test switch_trigger_chains (704), every triggered arm against the model and 502 triggers that met a waiting one. kt_timebase unit testbench. Assertion trigger_room.
   * - R10-7
     - Four raw streaming channels, AWREADY high 30 % of cycles, SLVERR on a stream burst whose response comes one or two cycles after its last beat. The ring's request tested its stop flag, which is set in the cycle after the error response, so a new stream burst won the grant in the response cycle. Its records went past HEAD into the stopped ring and were counted neither lost nor in an overflow record.
     - high
     - The ring's request also tests the error response of its own cycle. An assertion checks that no burst is granted to a stopped ring or in the cycle of its error response.
     - Top test ring_error_burst (801), eight rounds: no burst is issued after the response, STREAM_LOST, read back to back around it, steps by exactly the records of the bursts out at the response two cycles after it and nowhere else, and every other record is found in the old or the new ring. kt_dma unit testbench, 16 held error responses.
   * - R10-8
     - Channel 1 follows channel 2, and a commit written in b - 2 for a boundary tick b of channel 2 stops channel 2. Channel 1 is armed on that tick in w + 2 as a boundary arm, but kt_timebase skipped the gate index step in the stop cycle, so the gate it opened carried the index of the gate it closed, and two results of one epoch had index 1.
     - medium
     - The index steps on a boundary tick in the stop cycle as on any other. The specification states that a channel still following a stopping channel is armed on the stop cycle's tick (Tick fields).
     - Top test switch_stop_tick_gate (703). kt_timebase unit testbench. Assertion gate_idx_on_boundary.
   * - R10-9
     - A channel in pulse width becomes B of a time interval pair. B's switch arm waits behind a pulse width arm, captures the next edge late, and its count is one above B's last stamp, taken under the pulse width epoch. kt_seq_ti remembered B's previous count only from stamps of the channel that A's active partner named, so it compared with a stale count, flagged the interval ambiguous and lost it. The same happened when B's previous stamp was taken as the B of another pair, and when a ratio A became a time interval A.
     - medium
     - kt_seq keeps the latest stamp of every channel in any role, and every time interval sequencer checks its B against it (Skipped edges).
     - Top tests mode_interval_previous_pulse (802), mode_interval_previous_other (803) and mode_interval_previous_ratio (804). kt_seq unit testbench case TI_PREVIOUS_UNNAMED.
   * - R10-10
     - Channel 2 in regression and channel 0 streaming on its ticks, with background recalibration. A commit swaps the roles: channel 0 on its own schedule, channel 2 in gated totalize by channel 0. Channel 0's switch arm, the first tick of its own schedule, carried its count unadvanced (0), so channel 2's switch stamp carried the tick that the answer register holds after reset, and the quiet term read high. Channel 2 took a calibration arm in every slot until channel 0's first trigger arrived during one.
     - medium
     - The switch arm of a channel that leaves its partner's schedule is the first tick of its own schedule and carries the advanced count (Tick fields). A second case (answer register at tick 239, own tick record at 563, FE_LATENCY = 44) was not reproduced by any test, and no cause for it was found in kt_timebase or kt_seq.
     - Top test switch_counted_cal (705), no calibration arm before the first answer in three swaps. switch_counted_cal_join, _own and _third (706 to 708) check the joining variants but pass on the earlier design as well. kt_timebase unit testbench.
   * - R10-11
     - Two assertions fired on legal input. seq_job_in_gate_order assumed that gate indices rise within an epoch, but a follower moved to another leader takes its old leader's new indices from 0 until its own switch. partner_enable_settled checked the partner's enable for every switch, while only a switch that leaves the partner's schedule reads it.
     - low
     - The order checks compare each job with the channel's closes in the order they were decided. partner_enable_settled checks only switches that leave the partner's schedule. Each rewritten assertion fired on a copy of the RTL with a planted fault.
     - Top tests seq_order_follower_move (805) and seq_partner_stop_near_switch (806). kt_seq unit testbench.
   * - R10-12
     - As R10-2: a follower that leaves a partner which joins a third channel closes its old gate between the old schedule's boundaries, like a follower whose partner stops, but without the short flag, so a block of statistics takes it as a full gate. Bit 3 of Result flags asks for the flag on a switch that moves the channel onto another schedule.
     - medium
     - kt_timebase knows whether a switch falls on a boundary tick of the schedule the channel leaves. A follower that leaves its partner's schedule in a cycle that is not such a tick (on the partner's join of a third channel, or on its stop) now sends its switch arm without the boundary flag, also when the arm is deferred, and kt_seq flags the old gate short for a leave without that flag, beside the stop and join rules it had. The lower-numbered follower of a crosswise swap leaves on its partner's boundary tick and stays unflagged, and so does a follower whose partner joins a third channel on a boundary tick of its own. The stream keeps the boundary flag on every switch stamp. The rule is in Result flags (bit 3).
     - Top test switch_leave_partner_join (702), no longer a known failure. kt_timebase unit testbench: the unit model gives every switch arm its boundary flag by the rule, and directed cases check it for a leave on a starting channel's join (cut), on a running channel's join that falls on the partner's own boundary (not cut), both followers of the crosswise swap, and the leaves of a stopping partner, one of them deferred behind a trigger. Assertions leave_cut_kept, cut_with_switch, cut_only_on_leave and leave_on_boundary_kept.
   * - R10-13
     - A background calibration run that times out in cycle x. The specification did not say whether cal_want is still high in x. The design keeps it high, so the channel of that run can take a calibration arm in x + 1 whose response no run counts, while the reference model takes cal_want low in x.
     - low
     - The specification now states what the design does: cal_want is still high in the cycle of the timeout, so one more calibration arm can go out, and its response is discarded. The reference model follows it.
     - Seen in a variant of switch_counted_cal_join with CAL_TIMEOUT = 5,000 (eight such arms in 1.3 million cycles). The top tests use calibration timeouts that their runs never reach.

   * - R10-14
     - Ratio A on channel 0 (S = 96, G = 10) with B on channel 1 on A's schedule, and a commit that puts A on its own schedule in mode 0 and moves B to follow channel 3, whose boundary is far off. A switches first, and until channel 3's boundary B follows A's new schedule under its old epoch with A's new gate indices from 0 (R10-11). B's position goes back within its epoch, B closes a second gate of index 1, and A's last ratio job can take that gate, which covers a span of A's new schedule, as a clean result. With B silent, the job waits until B's switch, which can be far beyond the stated bound.
     - high
     - A's sequencer takes B's first boundary record of an epoch that is not a switch, does not follow a token and whose gate index is not above B's position as B's record of A's switching tick. That record still closes B's gate of A's old schedule, and from it on B's position is past every gate of that epoch and B's later gates of the epoch are not kept. So A's last job of the old epoch takes only the gate that B's record of the switching tick closes and leaves on that record, within the stated bound. B's numbering, which R10-11 relies on, is unchanged. A record of B that merges A's switching tick with later ticks into a gate index above B's position, after B had no record in A's last gate, is not recognized. That residual case is fixed by R11-2, which tells B's gates apart by the tick numbers of A's schedule and keeps this recognition beside it.
     - Top test pairing_renumbered_b (901): B running and B silent across A's switch, every ratio result compared with B's gate of A's opening tick and every job held to its leave bound. kt_seq unit testbench case leader_switch, with B silent over A's last gate and with B running. The silent variant fails on the design before the fix (the job stayed until A's next close). Assertions left_gate_leaves and passed_gate_leaves.
   * - R10-15
     - Ratio pair at S = 96, A's input stops mid-gate, and B closes gates N, N + 1 and N + 2 before A's record that closes gate N arrives, either because a stop token of B pops F + 1 cycles before A's (A's disarmed arm answers first) or because A's wait for an edge ends after B's third close. Gate N is dropped one cycle after the third arrives, and A's job N leaves without B although B's gate closed clean.
     - medium
     - Not fixed in the design. How far B runs ahead of A is bounded only by A's TIMEOUT (or by the two schedules, R10-17), so no list depth covers it. The specification now states the limit and the cases that reach it (Ratio A/B).
     - Top test pairing_b_three_ahead (902) checks the promise of the requirements in four rounds and is listed as a known failure, because the specification states this limit. Top test ratio_third_gate covers the one-cycle case, which passes.
   * - R10-16
     - Ratio A on channel 0 with B on channel 1, and a commit that makes channel 2 the new B (following A) and puts channel 1 on its own schedule, with channel 1 silent. A's old job waits for channel 1, so channel 2's first gate of the new epoch is not kept, and A's first new job leaves without B. The job leaves about 60 cycles past the stated four-cycle bound, and more with a slow channel 2.
     - medium
     - Not fixed in the design. The specification now states the bound of this wait: the job leaves at most four cycles after the later of its own close and the new partner's first record, other than a TRIG record, after the old job has left, which can be one tick of A and that tick's arm wait past the general bound.
     - Top test pairing_new_partner_kept (903), two rounds, A's job of the new partner's gate 0 held to that bound and every other job to the general one.
   * - R10-17
     - Ratio A on channel 0 (S = 960) with B on channel 1, and a commit that puts A on its own schedule in mode 0 and moves B to follow channel 3 (S = 96). B switches at channel 3's boundary first, its switch stamp closes its old gate N flagged short, and channel 3's schedule closes two more gates of B before A switches, so gate N is dropped and A's job N leaves without B.
     - medium
     - Not fixed in the design. The specification now states this case with R10-15's limit (Ratio A/B).
     - Top test pairing_b_moves_first (904) checks the promise of the requirements and is listed as a known failure, because the specification states this limit.
   * - R10-18
     - Ratio pair on channel 0 and B on channel 1, and a commit that stops A and moves B to follow channel 3, whose S times G is at the limit of 1,000 s. B switches only at channel 3's boundary, up to 1,000 s later, and until then has no ticks and no calibration arms, so B is not armed at all and A's partial job waits that long.
     - medium
     - Fixed by R11-1, which reached the same cause with another case.
     - See R11-1. Top test switch_far_leader (953), which held the design to the promise of the requirements, now passes and is no longer a known failure.
   * - R10-19
     - A ratio A whose B gates N + 1 and N + 2 stay kept after a stop of both, software clearing only the enable bits, and EPOCH then advanced by 2^31 or more before the pair is started again. The stale gates compare as newer than the new job, which leaves without B.
     - low
     - The design already drops them: a stopped channel loads as reciprocal whatever its mode setting, so once the job of A's stop has left, A keeps no partner and drops the kept gates and position. The specification now says so (Ratio A/B).
     - kt_seq unit testbench case stale_after_stop, which starts the pair again 2^31 + 1 epochs after a stop that left B's gate 3 unused.
   * - R10-20
     - With the trigger queue of R10-6, a trigger's arm can wait for up to two other arms of B, and three at FE_LATENCY below 2. The TICK_W argument of Time interval still assumes one, so at FE_LATENCY of 0 or 1 with S = 96 and TIMEOUT near its limit, a stamp can arrive more than 2^25 ticks after its tick and is classed ahead, re-arms B with a stale tick and ends measurements as ambiguous.
     - medium
     - TICK_W is 28, and the sign compare covers 2^27 ticks either way. The bound also has to take in A's own lag: L can stay behind A's tick count for about two TIMEOUTs of A, so with 26 bits a stale re-arm could read as ahead even behind a single other arm. With up to three arms ahead of the re-arm, a record of B is at most 6.1 x 10^7 ticks behind L and 2.1 x 10^7 ahead for every setting that RANGE and SPAN accept (TICK_W under Time interval).
     - kt_seq unit testbench, directed edge cases: a re-arm of B answered after A's tick records have moved 2^25 + 1,000 ticks on is classed older, re-arms nothing and ends the measurement as ambiguous. The case fails with TICK_W = 26. No test reaches such tick distances at the top. Top test mode_interval_late_trigger (956, FE_LATENCY = 1) has a re-arm answered some 1,875 ticks after its tick, well inside the bound, with the reference model at TICK_W = 28.
   * - R10-21
     - Gate-by-partner totalize whose partner is silent for more than 2^25 ticks (about 335 s at S = 960). The counted channel's own tick records advance while its latest answer stays, the modulo 2^26 compare of the quiet term flips, and the channel takes calibration arms, so the partner's first trigger after the pause can wait behind one.
     - medium
     - The quiet term keeps a behind bit, which an own tick record or an answer sets or clears by comparing the two ticks as it arrives, while both are recent, and which an own tick record of the same schedule keeps set. A silent partner therefore keeps the counted channel unquiet however long it stays silent (the cal_quiet table under Calibration arms). The assertion behind_near_ticks checks the bit against the stored ticks while they are near.
     - kt_seq unit testbench, directed edge cases: the counted channel's own ticks jump 2^27 + 2^25 + 1,000 past its latest answer, and cal_quiet stays low in every cycle until the partner's next trigger is answered. The case fails on the earlier design.
   * - R10-22
     - kt_dma: AWVALID of burst K + 1 of a ring is up and not yet accepted when burst K's error response comes. AXI4 keeps AWVALID until it is accepted, so K + 1 is written past HEAD into the stopped ring, and the specification does not say whether LOST counts its records. A burst whose AWVALID rises in w + 1 of a ring change and waits longer than the drain can likewise complete after HEAD has moved to the new base.
     - medium
     - A burst is outstanding from the cycle in which its AWVALID rises. kt_dma already counted it so from the grant, so the ring change's drain waited for an address not yet accepted, and only the specification's text was wrong there. It now says so, and that no burst of the old ring is presented, written or answered once OLD_HEAD is loaded. After an error stop every outstanding burst, a waiting address included, is still accepted, written and answered, HEAD does not move over it, and LOST increases by the records from HEAD to the end of the last burst issued two cycles after the error response, with no overflow record. Those records are the only bytes past HEAD that may have been written (Watermark, loss and errors, Ring change, Requests that meet).
     - kt_dma unit testbench: AWREADY held low so that an address waits from before the error response to 60 cycles after it (both rings, with one, two or three bursts accepted ahead of it, twice with the waiting burst failing too), and for 300 cycles of a ring change's drain, waiting from before the change or rising in its first cycle. LOST's step is checked at every error response of the random scenarios as well. The error cases fail on the earlier RTL. The change cases pass there too and fail on a copy whose drain ignores an address not yet accepted. Assertions presented_outstanding, load_under_address, head_held_when_stopped and in_flight_exact. Top test ring_error_waiting_address (951), six rounds in which the address waiting at the SLVERR response is taken 40 cycles after it: STREAM_LOST steps two cycles after the response by the records of all three bursts out at it and nowhere else, and those bursts lie in the records from HEAD to the end of the last one issued. Top test ring_change_waiting_address (952), six ring changes with AWREADY held low for 600 cycles and an address waiting from before the change or rising in w + 1: that burst goes to the old ring and is answered before OLD_HEAD is loaded, OLD_HEAD ends at the old ring's last burst, no byte past it is written, and LOST does not move.
   * - R10-23
     - Time interval B's first stamp after reset is not checked for skipped edges. If the first edge of B falls in a disarm gap and a late arm captures the next one, the interval is wrong by one period of B and not flagged.
     - medium
     - A checked stamp (TRIG, or late) of a channel that has had no stamp since reset makes the measurement ambiguous (Skipped edges). Nothing earlier can be checked against: the macros' event counters are not reset with the block, and the counts of records before the first stamp are {COUNT_TOP_PRESET, 0} or that of a calibration response, which kt_seq cannot tell apart. This costs at most one measurement per channel after a reset. Assertions first_stamp_not_small and first_old_stamp_not_small.
     - Top test mode_interval_first_b (955): B's first edge after reset in a disarm gap, A's gate ambiguous or holding the right interval. kt_seq unit testbench, directed edge cases: B's first stamp after reset, late and past the threshold, ends the measurement as ambiguous, and B's next late stamp one count above it pairs. The case fails on the earlier design.
   * - R10-24
     - Channels 0 and 1 follow channel 2, and a commit written two cycles before a boundary tick t of channel 2 stops channel 2, puts channel 1 on its own schedule and makes channel 0 follow channel 1. Channel 0 switches in w + 2 on channel 1's tick, while the Tick fields sentence of R10-8 reads as if it were also armed on channel 2's stop-cycle tick with the old epoch.
     - low
     - Text fixed (Tick fields). A channel that the commit moves to another partner is armed on the stop cycle's tick only when it has not switched by then, and a channel that switches in that cycle takes only its switch arm. The design already behaved so.
     - Top test switch_stop_partner_arms (954): two followers of a stopped leader switch in w + 2 with one arm each and count new gates from 0. kt_timebase unit testbench, the commit of this row: all three switch in w + 2, channel 0's arm there is its switch arm with the new epoch and channel 1's new tick, and its next arm is channel 1's next tick.
   * - R10-25
     - The Tick fields sentence of R10-10 reads as if a channel that leaves its stopping partner to follow a third channel also carried its own advanced count, where the tick table gives it the third channel's count and tick_channel.
     - low
     - Text fixed (Tick fields). Only a channel that leaves for its own schedule advances and carries its own count. A channel whose new arm source is the partner carries that partner's count and tick_channel from its switch arm on. The design already behaved so.
     - kt_timebase unit testbench: channel 1 leaves its stopping partner 2 to join channel 3, which starts, and its switch arm carries channel 3's count and channel number.
   * - R10-26
     - Two pairs swap crosswise by one commit written two cycles before a boundary of the lower-numbered follower's partner. The paired-switch rule of R10-2 says the four switch at that partner's first boundary in w + 3 or later, while the swap rule and a row of Requests that meet still say w + 2.
     - low
     - Text fixed. Switches of paired channels states the crosswise swap beside the plain swap, with the w + 3 rule, and the row of Requests that meet refers to it. The design switches in w + 3 or later, as the rule of R10-2 says.
     - kt_timebase unit testbench: both swaps with the commit two cycles before a boundary of the leader. The plain swap switches in that boundary, w + 2, and the crosswise swap at the next one. Top test switch_leave_partner_join (the crosswise rounds) has its boundaries later than w + 3.
   * - R10-27
     - A ratio job whose B lags A by more than one gate and less than TIMEOUT: A's next close sends the job away without B, and B's clean gate arrives a few hundred cycles later and is dropped as older.
     - medium
     - Not fixed. This is the rule that A's next close ends the wait, kept from before.
     - Top test pairing_b_lags_gate (905) checks the promise of the requirements and is listed as a known failure, because the specification states this rule.

   * - R11-1
     - Channel 2 on its own schedule (S = 300, G = 4, TIMEOUT 3,000), channel 1 following it, channel 3 on its own schedule (S = 2,000, G = 40), all near 10 MHz. One tick after a boundary tick of channel 3, a commit disables channel 2 and makes channel 1 follow channel 3. Channel 2 stops in w + 2, and channel 1 gets no arm of any kind, tick or calibration, for 77,985 cycles, up to channel 3's next boundary, where it joins. The same happens when channel 2 joins a third channel first, and at FE_LATENCY = 44. The wait can reach S times G of the new partner (1,000 s), against every enabled channel armed on every tick and the 10 s rule of the event count extension.
     - high
     - A channel that the commit moves to another partner follows its old partner until it joins the new one, and when the old partner stops or joins a third channel first, it moves in that cycle onto the schedule that the new partner follows then (the new partner's own, or that of the partner the new partner leaves). It is armed on those ticks under its old epoch and settings, with that schedule's boundaries, gate indices, tick numbers and tick_channel, until its join, which is unchanged. The gate open after the move's arm is closed by the switch stamp, flagged short. Calibration arms follow R11-4 (Switches of paired channels, Tick fields, Calibration arms). The exception under Timestamps and event counts is gone. The cross-channel decision of the move lengthened the arm decision, so kt_timebase now loads the no-signal timeout from flops in the cycle after the arm, which a port miter of the old and new kt_timebase proved to change nothing at the ports.
     - Top tests switch_move_stop (961, 962), switch_move_join (963, 964) and switch_move_cal (965, 966), at the default FE_LATENCY and at 44, fail on the design before the mend (77,997 and 79,051 cycles without an arm): channel 1 must be armed on each of channel 3's ticks, switch on channel 3's boundary and close its old gate short with every stamp of the wait. switch_far_leader (953) passes. kt_timebase unit testbench, directed cases for both causes, for a new partner that still follows its own partner (also as a swap) and for the old partner's tick in the move's cycle, taken and deferred. Assertions move_seen, moved_takes_new_ticks and moved_arm_on_new_schedule. sweep_moves (1001 to 1004) found the fault in nine of ten seeds before the mend.
   * - R11-2
     - Ratio A on channel 0 (S = 96, G = 10) with B on channel 1 following it, and channel 3 on its own schedule (S = 2,000, G = 40). B is silent over A's gate 1, and a commit puts A on its own schedule in mode 0 and moves B to follow channel 3. A switches first, and B's deferred arm merges A's switching tick with A's new ticks into one record of gate index 1, which is above B's position, so R10-14's recognition misses it. B's next gate on A's new schedule is numbered 1 as well, and A's job of ratio gate 1 takes it and reports a ratio of 1.4286 with only the uncal flag, although channel 1 had no edge in A's gate 1.
     - high
     - B's records carry A's tick numbers, and A's sequencer uses them. A's job notes the tick of the record that closed its gate. A kept B gate notes the tick of B's record before the one that closed it, and pairs only when that tick is of A's schedule and before the job's closing tick. B's record at or after the closing tick moves B's position past the job's gate, and a record of another channel's schedule within the epoch means that B has left A's schedule. The R10-14 recognition stays for a late switch stamp of A. A remaining case is not mended: when A's switch arm is itself deferred across ticks of its new schedule and B's record of the switching tick merges above B's position, a gate of A's new schedule with the job's index that began before A's late closing tick still pairs. That gate lies inside A's gate in time (Ratio A/B).
     - Top test pairing_merged_switch_tick (906, 907), the exact input in three rounds at the default FE_LATENCY and at 44, fails on the design before the mend (flags 0x020, value0 1.42858, and the job left late). Every pairing test now checks that a ratio result's B operands come from a B gate inside A's gate. kt_seq unit testbench cases merged_switch_tick, merged_switch_late and b_leaves_schedule, which fail before the mend. sweep_moves found the fault in six of ten seeds before it. Assertion pairs_before_close.
   * - R11-3
     - R11-2 as first built noted where a kept B gate's span began. A legitimate B gate began a whole gate before A's closing tick, and gates can span up to 2^30 ticks, so with a gate of 2^27 ticks or more (S = 96, G = 200,000,000) the sign compare modulo 2^28 took every legitimate B gate for a later one, and every ratio job left without B, flagged no-signal and no-data.
     - high
     - The note is the tick of B's record just before the record that closed the gate. B is armed on every tick and each arm is answered within its TIMEOUT, so two consecutive records of B lie at most about 10^7 ticks apart, and both compares of the rule stay far inside 2^27 ticks for any gate length (Ratio A/B).
     - kt_seq unit testbench case long_gate, with records 2^26 + 12,345 ticks apart so that each gate spans more than 2^27 ticks: every job takes B's gate, where the design before the mend paired two of eight. No top test reaches such gates (over 1,000 s of simulated time). Assertion previous_is_latest.
   * - R11-4
     - A follower that waits to join a new partner but does not move, because its old partner keeps running (or joins a third channel only late), was still kept from calibration arms for the whole wait, up to S times G of the new partner, so every background run started on it timed out.
     - medium
     - A channel whose commit makes it follow a partner, or leave a partner that joins a third channel, takes calibration arms while it waits from w + 3, when the channel whose schedule it will switch on runs its own schedule, and when no tick of that schedule, nor of the one it follows now, falls in the arm's span. Its switch falls on one of those ticks, so the switch arm never waits for a calibration arm (Calibration arms).
     - Top test switch_wait_cal (971, 972): channel 1 follows channel 0 while it waits about 120,000 cycles for channel 3 and must take calibration arms in slots clear of both schedules and join on time. It took none before the mend. kt_timebase unit testbench, the same case scaled, the late join of the old partner and a leave on a far join. Assertions no_join_in_wait_cal_span, no_tick_in_wait_cal_span and no_leader_tick_in_wait_cal_span.
   * - R11-5
     - A follower that moved onto a time interval A's schedule under an older commit carries tick_channel A and an epoch newer than A's loaded epoch. When the commit that switches A makes it A's B, its stamp of a tick after L reaches kt_seq after A's switch and before A's stamp of that tick, is classed ahead ("newer while A's active mode is time interval") and re-arms B with the old epoch's tag after B's switch arm. The stamp of that re-arm is streamed after B's marker of the new epoch with the old epoch.
     - medium
     - A record of a newer epoch is ahead only when that epoch is A's active epoch, the epoch of the commit that last switched A. Every other epoch is class other. kt_seq takes the commit and switch strobes to know it (Time interval A to B, classes).
     - Top test mode_interval_moved_epoch (973, 974) fails on the design before the mend (an epoch-3 record of channel 1 after its epoch-4 marker). kt_seq unit testbench edge case with the class counter CASE_TI_NEWER_NOT_ACTIVE. Assertion rearm_epoch.
   * - R11-6
     - In a move's cycle the old partner's boundary tick and a tick of the new schedule make one arm, and the text gave that arm two gate indices and said that the gate open at the move stays open, while that arm closes a gate.
     - low
     - Text fixed (Tick fields, Switches of paired channels). The arm takes the old partner's fields, opens the next gate with the old partner's next index, and that gate is the one the switch stamp closes. The design already behaved so.
     - kt_timebase unit testbench, the old partner's tick in the move's cycle.
   * - R11-7
     - A commit that stops a ratio A and moves B: B's gate stays open across the move, so A's partial job leaves on B's first record on its new schedule, up to one tick of that schedule and B's TIMEOUT after the stop, which the leave bound did not say. When B's new partner starts with the commit instead, B's switch stamp closes its gate and the partial job pairs with it.
     - low
     - Text fixed (Ratio A/B, leave bound). The design already behaved so.
     - sweep_moves, rounds in which A stops and B moves.
   * - R11-8
     - Channels 0 and 1 stream in pulse width mode on channel 2's schedule (S = 288, G = 4), channel 2 runs mode 0 on its own, and channel 3 streams mode 0 on its own with S = 96, G = 1,000, inputs near 10 MHz, memory at one beat in four with 5 us stalls every 300 to 500 free cycles. Just after a boundary of channel 3, a commit stops channel 2 and makes channels 0 and 1 follow channel 3. They move in w + 2 and stream three records per 96 cycles each under their old settings until their join 96,000 cycles later, and 683 to 945 stream records were lost per 60,000 cycles. STREAM read only the shadow settings.
     - high
     - STREAM also holds a channel that the commit moves to another partner, when it streams in pulse width mode by its active settings, against S_m, the smallest own S, active or shadow, of the channels linked to it by pairings (Commit protocol). That set holds every schedule the channel can be armed on before its join, the old partner's new S included. The commit above is refused, and the move is accepted after a commit that clears the two stream bits.
     - Top test stream_moved_budget (1101 to 1104) fails on the design before the mend (779 to 945 records lost by STREAM_LOST at FE_LATENCY = 4, 301 records per 9,600 cycles) and checks the refusal, no loss, the budget per channel and the join after the two-commit path. commit_moved_rules (1111 to 1113) holds the old partner's new S (round 1: 813 and 853 lost before the mend) and a new partner that leaves its own partner (round 3) to the same rule, and accepts a streaming mode 0 move onto S = 96 and a pulse width move onto S = 288. kt_regs unit testbench, directed cases and a random checker.
   * - R11-9
     - The rows R10-14 and R10-18 still described the rules before R11-1 and R11-2.
     - low
     - Rows updated.
     - None needed.
   * - R11-10
     - SPAN checks a channel's own SAMPLE + TIMEOUT + HOLDOFF, and a follower's own SAMPLE is not used by its schedule. A follower of a partner with S = 1 s can therefore have TIMEOUT near 10 s, so about 11 s can pass between two of its responses, above the 10.74 s in which 2^32 events at 400 MHz fit. The event count extension can then be wrong by 2^32, which only the spacing flag marks.
     - medium
     - Not fixed in the design. This predates R11-1 and affects moved channels the same way.
     - None.
   * - R11-11
     - In a crosswise swap the lower-numbered follower takes calibration arms while it waits for its switch, which the calibration rule for a channel that leaves a partner joining a third channel forbade. Its switch falls on a boundary tick of the schedule it follows, which the span rule keeps clear.
     - low
     - Text fixed (Calibration arms). The design already behaved so.
     - sweep_moves (1019), a crosswise swap with background calibration.
   * - R12-1
     - Time interval A on channel 0 (S = 96, G = 10, TIMEOUT = 192,000, 1 kHz input) with B on channel 2, and channel 1 following channel 0 in mode 0 with its stream bit set, all of one epoch E1. A commit gives A partner 1, clears channel 1's stream bit and stops channel 2. A's switch stamp comes late, and channel 1's record of the tick before A's switching boundary reaches kt_seq after A's switch. It carried A's loaded epoch, so it was ahead and re-armed channel 1 with its own tag: old epoch, stream bit set, after channel 1's E2 marker. Each answer was ahead again, and the chain streamed up to 4 records per 96 cycles until A's stamp of that tick arrived.
     - high
     - A record with A's loaded epoch is ahead only from the partner of A's loaded settings. In the window before A's switch stamp reaches kt_seq, the new partner's record of that epoch is of class other and neither pairs, re-arms nor ends the measurement (Time interval A to B). The newer-epoch path of R11-5 is unchanged.
     - Top test mode_interval_new_b_stream (1121 to 1123), eight rounds of commit phases at 1 MHz and 24 MHz inputs, fails on the design before the mend (10,536 old-epoch records after the marker at the default FE_LATENCY, 4,518 at 44, and 400 records per 9,600 cycles). kt_seq unit testbench, the new partner's case with class counter CASE_TI_WINDOW_LOADED_EPOCH. Assertion rearm_new_partner_loaded_epoch.
   * - R12-2
     - A moved channel's gate runs from the old partner's last boundary before the move to the new partner's next boundary. With both schedules at S = 96,000,000 and G = 1,000 (1,000 s gates), a commit that stops channel 2 900 s into its gate and moves its regression follower to channel 3, 1 s after 3's boundary, leaves a gate of about 1,899 s. From about 1,432 s on, t of the regression sums passes 2^53 units, so the value is wrong and flagged only short.
     - medium
     - Not fixed. Closing the old gate on the move's arm would keep every gate within one schedule's S * G, and changes the move rule of R11-1.
     - None. The case needs over 1,400 s of simulated time.
   * - R12-3
     - The moved-channel rule as first written held a moved gated-totalize-by-partner channel against 960 under PAIRING and against 192 under STREAM. Such a channel is triggered only by its old partner's records of the channel's active epoch, so on the schedule it rides it makes one record per tick and closes no gate, and the rule refused commits that harm nothing.
     - low
     - The rule holds only streaming pulse width (Commit protocol). Every other mode makes one record per tick, which S_m of 96 or more always meets.
     - commit_moved_rules, rounds 2a and 2c: a gated-totalize-by-partner channel moved onto S = 480 and riding its old partner's new S = 480 is accepted, and its results, the result ring and later commits stay sound. kt_regs unit testbench.
   * - R12-4
     - S_m is taken over every own schedule of the linked channels, so it holds schedules that the channel is never armed on under its old settings, for example the new partner's shadow S. A streaming pulse width channel moved onto a partner whose S goes from 288 to 96 by the same commit is refused, although it joins on the new partner's first tick under the new settings.
     - low
     - Stated (Commit protocol). The exact set depends on whether the old partner stops, joins a third channel or switches first, and on whom the new partner follows. Software clears the stream bit with the old partner first.
     - kt_regs unit testbench and the reference model's unit test, which take the stated set.
   * - R12-5
     - STREAM comes before PAIRING, and the text said that every linked channel is named when PAIRING passes, which left open whether S_m takes a linked channel that the mask does not name.
     - low
     - Text fixed: named or not.
     - Reference model unit test, the example with channel 2 not named (STREAM).
   * - R12-6
     - The example's second commit is accepted only if the new settings pass the shadow check, which the text did not say, and the design review still gave R11-8 as not fixed.
     - low
     - The example names the new settings, and R11-8 is updated.
     - None needed.
   * - R12-7
     - Time interval A (channel 0) waits with B = channel 2, and channel 1 follows A with its stream bit set. A commit disables A but leaves it in time interval with partner 1, puts channel 1 on its own schedule and stops channel 2. The text applied the window before A's switch record only to a switch that moves the pair, so read literally, channel 1's record of tick L that reaches kt_seq before A's stop token was current and re-armed channel 1 with its old epoch and stream bit after its marker.
     - medium
     - Text fixed (Time interval A to B). A stop of A whose new settings name another partner counts as a switch for the window, and its stop token ends it. The design already behaved so, because the window is the time in which A's active partner differs from the partner of its loaded settings, up to A's switch record or token.
     - None beyond the kt_seq unit testbench's window cases. No top test stops A with a new partner named.
   * - R12-8
     - The class table gave a new partner's record of A's loaded epoch and tick L both to current and to other, and the reason given for R12-1 (a re-arm after the switch with the old epoch) would also condemn the re-arm of an unchanged B, which the table keeps.
     - low
     - Text fixed. The new partner's records of a tick after L are other, those of tick L stay current and are ignored in the window (R9-2), and the reason names the stream bit, which the partner of A's loaded settings never has set.
     - None needed.
