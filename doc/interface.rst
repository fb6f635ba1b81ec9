============================
Korat-TIC core specification
============================

Korat-TIC is the digital core of a four-channel timer/counter. It arms four
front-end macros, turns their tap snapshots and event counts into 64-bit
timestamps, runs a measurement mode on each channel, and hands results to the
host over APB4 and an AXI4 write master. Everything runs on one clock,
``clk_i``, nominally 96 MHz (T = 10.417 ns), so the block has no clock
crossing.

This page is what the ports and registers show. It is written so that the
block can be verified from it without reading RTL. Where a rule below is
marked *not built yet*, the design refuses the settings that would need it,
and the rule is fixed here so that the design and the testbench are built
against it.

Units
=====

========================  ==================================================================
Unit                      Job
========================  ==================================================================
kt_regs                   APB4 slave, shadow and active settings, commit protocol, epochs,
                          status and interrupt, result and statistics windows, ring and
                          calibration registers
kt_timebase               48-bit coarse counter, sample and gate scheduler, arms and tags,
                          calibration arms, triggered arms and paired schedules, no-signal
                          timeout, switch at the gate boundary
kt_capture (x4)           tap count, Gray decode, 48-bit count extension, pairing of every
                          response with its arm tag, calibration responses
kt_calib                  code-density histogram, table builder with checks, two table banks
                          per channel and their swap, background recalibration
kt_stamp                  fine lookup and timestamp assembly, markers
kt_stamp_merge            four-way time-ordered merge into the record stream
kt_seq                    per-channel gate sequencer for every mode
kt_lsq                    exact regression sums of the four channels
kt_fin                    exact jobs to correctly rounded binary64, fixed-point deviation,
                          RMS residual and the statistics results
kt_stats                  block statistics over successive gates
kt_dma                    stream FIFO, result FIFO and the AXI4 ring writer
========================  ==================================================================

Ports
=====

All ports are synchronous to ``clk_i`` except ``rst_ni``. Widths come from
``kt_pkg``.

=========================  =====  ======  ====================================================
Port                       Dir    Width   Meaning
=========================  =====  ======  ====================================================
clk_i                      in     1       timebase clock, 96 MHz
rst_ni                     in     1       asynchronous reset, active low
psel_i                     in     1       APB4 select
penable_i                  in     1       APB4 enable
pwrite_i                   in     1       APB4 write
paddr_i                    in     12      APB4 byte address (bits 1:0 ignored)
pwdata_i                   in     32      APB4 write data
pstrb_i                    in     4       APB4 write strobes
pprot_i                    in     3       APB4 protection (ignored)
pready_o                   out    1       APB4 ready
prdata_o                   out    32      APB4 read data
pslverr_o                  out    1       APB4 error
irq_o                      out    1       interrupt, level, active high
awvalid_o ... awprot_o     out    AXI     AXI4 write address channel (ID 4, address 32 bits)
wvalid_o ... wlast_o       out    AXI     AXI4 write data channel (64 bits)
bvalid_i ... bresp_i       in     AXI     AXI4 write response channel
awready_i, wready_i        in     1       AXI4 ready inputs
bready_o                   out    1       AXI4 response ready
fe_arm_o[c]                out    1       arm channel c's macro (one-cycle pulse)
fe_fall_o[c]               out    1       with the arm: 1 captures a falling edge
fe_cal_o[c]                out    1       with the arm: 1 takes the calibration oscillator
fe_disarm_o[c]             out    1       cancel channel c's outstanding arm
fe_valid_i[c]              in     1       response of channel c's macro
fe_empty_i[c]              in     1       with the response: 1 means the arm was cancelled
fe_taps_i[c]               in     256     with the response: tap snapshot, tap 0 first
fe_count_i[c]              in     32      with the response: Gray-coded event count
=========================  =====  ======  ====================================================

The AXI4 port has write channels only, driven by kt_dma. AWID is 0 for the
stream ring and 1 for the result ring, and the other burst attributes are
fixed (see Bursts below).

``kt_top`` has four parameters. ``FE_LATENCY`` (default 4) is the macros'
response latency, which must be at most 44 cycles, because the holdoff limit
of SPAN assumes it (see Commit protocol). Only the default has been simulated. ``COARSE_PRESET`` (default 0) is the coarse count after
reset and ``COUNT_TOP_PRESET`` (default 0) the top 16 bits of the first
extended event count, so that tests can start just before each wrap.
``SPACING_CYCLES`` (default 960,000,000) is the response spacing above which a
record is flagged. A product uses the defaults of the last three.

Clock, cycles and reset
=======================

We number cycles by the coarse count. *Cycle k* is the clock period in which
the coarse count reads k, and every rule in this page that names a cycle means
that. The coarse count is 48 bits wide and wraps modulo 2^48 (after 33.9 days
at 96 MHz).

``rst_ni`` asserts asynchronously and is released through a two-stage
synchronizer. The internal reset ends at the second rising edge of ``clk_i``
that samples ``rst_ni`` high, and the cycle that begins at that edge is cycle
``COARSE_PRESET``.

While the block is in reset (``rst_ni`` low, and until the internal reset
ends):

* ``pready_o`` is low, so no APB transfer completes, and ``irq_o`` is low;
* ``awvalid_o``, ``wvalid_o`` and ``bready_o`` are low;
* ``fe_arm_o`` is low and ``fe_disarm_o`` is high on every channel.

``fe_disarm_o`` also stays high in cycle ``COARSE_PRESET``, the first cycle
after the internal reset ends, because it comes from a flop that reset sets.

The macros are not reset with the block and can still hold an arm, so the
disarm is held during reset and the core protects itself after it. In cycles
``COARSE_PRESET`` to ``COARSE_PRESET + FE_LATENCY`` no arm is driven, and
every macro response sampled in those cycles is discarded. A commit accepted
in that window takes effect as usual, but its first arms wait until the
window ends. The first APB access after reset completes normally, even in the
first cycle after the internal reset ends.

A reset of the block abandons everything in flight: pending commits, open
gates, queued jobs and results, and any AXI burst. The memory side of the
AXI port must be reset with the block. SRAM contents are never used before
they are written after a reset.

Front-end macro contract
========================

Each channel's macro holds a comparator, a prescaler, a 32-bit Gray event
counter and a 256-tap delay line of taps of roughly 45 ps, longer than one
clock period. The core uses it as follows.

* ``fe_arm_o`` is a one-cycle pulse. An arm in cycle a is sampled at the
  clock edge that ends cycle a, together with ``fe_fall_o`` (0 rising, 1
  falling) and ``fe_cal_o``. Both selects are low in every cycle without an
  arm, reset included. The macro then captures the first selected input
  edge after that clock edge.
* The snapshot is taken at the first clock edge after the input edge enters
  the line. If that clock edge begins cycle s, cycle s is the *sample cycle*,
  and the elapsed time f from the input edge to that clock edge lies in
  (0, T]. An edge within the metastability window of a clock edge can be
  sampled one edge later, with f just above T.
* The response is ``fe_valid_i`` high for exactly cycle s + FE_LATENCY, with
  ``fe_empty_i`` low, the 256-bit snapshot on ``fe_taps_i`` and the event
  count on ``fe_count_i``. The snapshot has the taps the edge has passed set,
  and can hold bubbles (adjacent taps sampled out of order) around the
  transition.
* The event counter counts rising input edges after the prescaler, at most
  400 MHz. The count returned is the counter's value latched at the captured
  edge. A calibration capture returns the signal counter's value at the
  oscillator edge; the oscillator itself is not counted.
* ``fe_disarm_o`` high in cycle d cancels an outstanding arm whose snapshot
  would come after the clock edge that ends cycle d. The macro then returns
  an empty response: ``fe_valid_i`` and ``fe_empty_i`` high in cycle
  d + 1 + FE_LATENCY, taps and count undefined. A disarm that races with a
  capture (snapshot at or before that edge) returns the capture, and the
  disarm is ignored. A disarm with nothing outstanding is ignored.
* ``fe_cal_o`` with an arm makes that one capture take the next edge of the
  on-die calibration oscillator, which is uncorrelated with ``clk_i``.
* The macro holds at most one outstanding arm. The core arms a channel again
  only after it has received the response to the previous arm, and never
  sooner than four cycles after the previous arm.

Every arm yields exactly one response, and the core pairs responses with the
arms in order.

Timestamps and event counts
===========================

A timestamp is 64 bits: 48 bits of timebase periods and 16 fraction bits, so
one unit is T/65536 (about 0.159 ps). For a capture with sample cycle s and
fine value ``fine`` (0 to 65,536 inclusive) the timestamp is::

    ts = (s * 2^16 - fine) mod 2^64

An edge just before clock edge k (a short delay, a small code, sample cycle
k) and one just after it (a long delay, a code near the top of the table,
sample cycle k + 1) therefore land next to each other. This seam is the
coarse/fine alignment, and the borrow into the coarse part is what makes it
work.

The *code* of a snapshot is the number of set taps, 0 to 256. Counting set
taps absorbs bubbles of any order. A snapshot with all 256 taps set is
*overrange*.

The fine value is looked up in the channel's active table (see Calibration).
Until a table has been accepted for the channel, the nominal linear value is
used and every stamp is flagged uncalibrated::

    fine = min(code * 283, 65536)

A code whose fine value reaches a full period (code * 283 >= 65,536 in the
nominal table, any code above the highest calibrated code in a calibrated
table, and code 256) gives fine = 65,536 and is flagged *clamp*.

Event counts are extended to 48 bits per channel. The Gray count g is
converted to binary b, and the extended count is::

    n = n_prev + ((b - n_prev[31:0]) mod 2^32)

where n_prev is the extended count of the channel's previous non-empty
response, calibration responses included. The first non-empty response
after reset gives n = {COUNT_TOP_PRESET, b}. This is exact while fewer than
2^32 events pass between two responses of a channel. Every enabled channel is
armed on every tick, and the commit rules keep S + timeout + holdoff at or
below 10 s (2^32 events at 400 MHz take 10.74 s). A response that arrives
more than ``SPACING_CYCLES`` cycles (960,000,000) after the channel's
previous non-empty response is flagged *spacing*; its count is still extended
by the same rule, and any result that spans it carries the flag. Empty
responses and tokens carry the previous count unchanged.

Timestamps are taken modulo 2^64 and counts modulo 2^48. Every comparison
and difference of two timestamps or two counts, in the design, in its
assertions and in the reference model, uses the sign of the wrapped
difference, and the invariants hold on unwrapped values:

* each channel's stamp timestamps strictly increase;
* each channel's event counts never decrease;
* every arm yields exactly one record;
* every fine table is monotonic and spans exactly one period.

Records of the capture path
---------------------------

Each response or token becomes one record, in arm order, with the arm's tag:

============  ====================================================  ============================
Record        Source                                                Timestamp
============  ====================================================  ============================
stamp         non-empty response to a measurement arm               (s * 2^16 - fine) mod 2^64
empty         empty response (timeout or stop disarm)               s * 2^16, s = d + 1
token         switch without an arm (start, stop, idle channel)     (pop cycle - FE_LATENCY) * 2^16
============  ====================================================  ============================

Calibration responses make no record. Each one, empty or not, pulses
``cal_valid`` to the calibration engine in the cycle its record would have
left, with ``cal_hit`` and ``cal_code``. ``cal_hit`` is set when the response
is non-empty, its sample cycle is the arm cycle plus 2 and no stop token
follows the arm (the same test as *by stop*). ``cal_code`` is the code of a
hit and zero otherwise. An empty response is marked *by stop* when the entry
right behind its arm is a stop token pushed no later than the response. A
token is held behind any outstanding arm, so it always follows that arm's
record; it leaves in the first cycle after its push in which it is at the
head and no response is being taken. Before the first non-empty response
after reset, empty and token records carry the count {COUNT_TOP_PRESET, 0}.
Fields without a meaning (code, overrange and spacing of empty and token
records) are zero.

A non-empty calibration response extends the count and restarts the spacing
measure like any other response. When it is itself flagged spacing, the flag
is held and set on the channel's next stamp record, so a long gap that ends
in a calibration response still flags the result that spans it. A reset
clears the held flag.

Arming and schedule
===================

A running channel has *ticks* every S cycles, S being its SAMPLE setting.
The first tick after a channel starts is a *gate boundary* and opens gate 0.
Every G-th tick after a boundary is again a boundary (G is the GATE
setting), and the gate index increments at each boundary.

A tick in cycle k arms the channel in cycle k when the channel is *free*: no
arm outstanding, at least four cycles since its last arm, and the response to
its last arm received by cycle k - 2 (a response in cycle r lets the next arm
go out from cycle r + 2). A tick also waits while a pulse width hold covers
cycle k (Pulse width hold, under Cross-channel arming). Otherwise the tick is
*deferred*: its arm goes out
in the first cycle that allows it, and ticks that fall meanwhile merge into
it. A deferred or merged boundary tick keeps its boundary role and its gate
index.

Every arm carries a tag: kind (measurement, calibration or switch token),
epoch, gate index, boundary, switch and stop flags, the captured edge, the
stream bit and the tick fields (below). The stream bit is set when the channel streams (CFG bit 5) or
runs in raw streaming mode, as the settings stand at the arm, and a
switching boundary arm and a token take it from the settings they load.
The gate index of a boundary arm is that of the gate it opens; other arms
carry the index of the gate they fall in. When ticks merge across more than
one boundary, the arm carries the gate index of the latest merged tick.
A switch arm carries the boundary flag, except when the channel leaves its
partner's schedule in a cycle that is not a boundary tick of that schedule.
A deferred switch arm keeps the flag of its switch cycle, and kt_seq reads
it for the short flag (Result flags).

Tick fields. Every channel counts the ticks of its own schedule modulo
2^TICK_W (TICK_W = 28), from zero after reset, so the first tick is number 1.
The count is never cleared, and it stands still while the channel is stopped
or follows its partner. A tick arm carries the count of the schedule it
follows as that count stands in the arm's cycle, which is the number of the
latest tick merged into the arm:

================  =====  =====================================================================
Field             Width  Value
================  =====  =====================================================================
tick              28     the count of the schedule the arm follows (the partner's count with
                         arm source partner), in the arm's cycle
tick_channel      2      the channel whose count that is
late              1      set when the arm goes out after the cycle of the latest tick it
                         carries (a deferred tick arm, also one that waited for a trigger, a
                         pulse width hold or a calibration arm)
================  =====  =====================================================================

A and B of a pair therefore number the ticks of A's schedule alike, and B's
switch arm carries the number of A's switch tick. The switch arm of a
channel that leaves its partner's schedule for its own (at the partner's
switching boundary, in the partner's stop cycle or on the partner's join of
a third channel) is the first tick of the channel's own schedule. It
advances the channel's count by one and carries the new count with its own
channel number. A channel whose new arm source is the partner carries the
count and tick_channel of that partner from its switch arm on, so a channel
that joins such a leaver in that cycle carries the leaver's new count.
A tick of the own schedule that falls in the cycle of the channel's stop is
counted, although it arms nothing. A channel that the commit moves to
another partner and that has not switched by that cycle is armed on that
tick as on any other, with its boundary flag and, on a boundary, the index
of the gate it opens. The same holds for a tick of the old partner's own
schedule in the cycle in which the old partner joins a third channel. A
channel that switches in that cycle (for example one that joins a channel
leaving the stopping one) takes only its switch arm there. From its move on
(Switches of paired channels), a moved channel's tick arms carry the count,
gate index and tick_channel of the schedule it has moved onto, as any
follower's do. In the cycle of the move a tick of that schedule merges into
the arm of the old partner's tick, which gives the arm its fields. When that
tick is a boundary of the old partner's schedule, the arm closes the gate
open before it and opens the next one with the old partner's next index,
which is then the index of that gate's result. An old partner's tick
deferred across the move keeps its fields until a tick of the new schedule
merges into it. A triggered arm
keeps the tick and tick_channel of its trigger's tag, and kt_timebase clears
its late bit.
Calibration arms and tokens carry zero in all three. TICK_W follows from the
comparison that time interval makes (TICK_W under Time interval A to B).

No-signal timeout. An arm driven in cycle a whose response has not arrived
by cycle a + TIMEOUT - 1 is disarmed in cycle a + TIMEOUT. The macro then
returns an empty response, or the capture if it raced with the disarm. An
arm is *outstanding* in cycle d if it was driven before d and its response
comes in cycle d or later, and only an outstanding arm is disarmed, at most
once: a stop while a timed-out arm waits for its empty response drives no
second disarm.

A switching boundary arm already uses the new settings in full (edge and
timeout). If its tick is deferred, the switch still happens in the tick's
cycle and the schedule counts from it; the deferred arm carries the switch
and the new epoch. A stop drops any deferred tick.

Cross-channel arming
--------------------

A channel has up to three arm sources: the ticks of the schedule it follows,
triggered arms from kt_seq, and calibration arms (below).

Schedules. A channel whose arm source is own (CFG bit 6 clear) follows its
own schedule of S and G. A channel whose arm source is the partner follows
its partner's schedule: it ticks in every cycle in which the partner ticks,
with the partner's boundaries and gate indices, and its own SAMPLE and GATE
are not used. The partner must itself follow its own schedule. In ratio and
time interval mode the channel that holds the mode with arm source own is the
primary (A), and its partner (B) is enabled with arm source partner, so A and
B are both armed on A's tick (DR-3) and share A's gate boundaries. Every
enabled channel is still armed on every tick of the schedule it follows
(DR-2).

Triggered arms. kt_seq asks for an arm of channel c with ``trig_valid[c]``
and ``trig_tag[c]`` in cycle t. The arm goes out in the first cycle after t
in which the channel is free, and its tag is ``trig_tag[c]`` as kt_seq sent
it, with late cleared: kind TRIG with the boundary, switch and stop flags clear
(see "Triggered arms" under "Measurement sequencing"). Epoch, gate index,
edge and stream bit all come from the triggering capture (DR-5), and
``fe_fall_o`` follows the tag's edge. kt_capture pairs the response of a
TRIG arm like that of a measurement arm, and its record keeps the kind TRIG.
A channel that takes triggers gets calibration arms only while kt_seq
marks it quiet (below), so a trigger never waits for one. When a trigger and a deferred
tick wait together, the trigger's arm goes first and the tick stays
deferred, merging later ticks as usual. Triggers of a channel that wait
together arm in the order they came (see Triggered arms under Measurement
sequencing). A stop drops every waiting trigger, and a
trigger for a channel that is not running is ignored. The modes use them as
follows:

* Time interval: B is re-armed by a trigger after an early B capture of the
  tick that A measures, or of a later tick of A whose A stamp has not
  arrived yet (see B's ticks under Time interval A to B). A
  measurement pairs only when a B stamp at or after A's stamp plus the
  holdoff reaches kt_seq before A's next record, and a holdoff above
  S + TIMEOUT never does, so commit validation refuses it (SPAN, see Commit
  protocol).
* Pulse width: the tick arms the configured edge E, and triggers arm the
  other edge and then E again, each with the edge of its trigger's tag.
  The channel is held between a response and the trigger it causes (below).
* Gated totalize with arm source partner: the counted channel follows the
  partner's schedule, and triggers from the partner's edges give it the arms
  that carry its gate boundaries.

Pulse width hold. kt_seq drives a pulse width trigger in cycle r + 10 when
the response that causes it came in cycle r, because every record takes the
same path through capture, timestamp assembly and the sequencer. A tick arm
in between would put its stamp ahead of the trigger's answer and abandon the
measurement (design review R4-1). So a non-empty response in cycle r to
either of these arms starts a *hold*, which keeps tick arms and calibration
arms out of cycles r + 2 to r + 10:

* a measurement arm issued while the channel's mode is pulse width (a tick
  arm, whose stamp is r1). A switching arm counts by its new mode;
* a TRIG arm whose edge differs from the edge of the channel's latest
  measurement arm, when that measurement arm was of the first kind (the arm
  of f).

An empty response starts no hold, because it causes no trigger. Ticks that
fall in a hold are deferred and merge as usual, and the trigger that the
response causes arms in cycle r + 11, ahead of a deferred tick. Triggers are
not held: a trigger from another channel that waited through the hold would
still be waiting when the channel's own trigger came. The answer to the E
arm that completes a measurement (r2) starts no hold, and a deferred tick
arms from its response plus two. The arms of one measurement therefore
follow one another as tick, E', E, and the next tick arm comes after them.
Switching ticks are held like any other, so every TRIG arm of an old epoch's
measurement goes out before the switch arm of the new epoch and its record
comes before the marker. For example, with S = 96 on a 100 kHz square wave
and E rising, r1 arms on a tick, f arms in r1's response cycle plus 11 and
captures the falling edge about 480 cycles after r1, r2 captures the next
rising edge, and the ticks in between merge into one deferred arm that goes
out two cycles after r2's response and starts the next measurement.

Switches of paired channels. A pair is always named in one commit. A channel
whose new arm source is the partner switches in the cycle of the partner's
first tick under the new settings, with a boundary arm that carries the
switch and opens gate 0. That cycle is the partner's switching boundary when
the partner keeps running, w + 2 when the partner leaves a partner that
stops (below), and w + 3 when the partner starts. A channel that was
stopped therefore starts with that boundary arm and no token.

A channel that followed its partner and now follows its own schedule switches
at the partner's switching boundary when the partner keeps running. When the
partner joins a third channel, it switches in the cycle of the partner's join
(w + 3 when the third channel starts), which need not be a boundary of the
partner's old schedule. When the partner stops in w + 2, the channel switches
in w + 2. In each case the switch is a boundary arm that carries the switch
(deferred if the channel is not free), and the channel's own schedule counts
from that cycle. A pair broken under load therefore never leaves a channel
that goes onto its own schedule on a stopped schedule (DR-6). A channel that
the commit disables stops in w + 2 as any other.

A channel that the commit moves to another partner follows its old partner
until it joins the new one. When the old partner stops (w + 2) or joins a
third channel first, the channel *moves* in that cycle onto the schedule
that its new partner follows then. That is the new partner's own schedule,
or the schedule of the partner that the new partner leaves by the same
commit. From the move until its join the channel is armed on the ticks of
that schedule under its old epoch and settings, as a follower of it. The
join itself is unchanged, and the gate open after the arm of the move's cycle
stays open until the switch stamp closes it, flagged short (Result flags,
bit 3). For example,
with channel 1 following channel 2 and channel 3 running with S = 2,000 and
G = 40, a commit that stops channel 2 and makes channel 1 follow channel 3
just after a boundary of channel 3 arms channel 1 on each of channel 3's
ticks under its old epoch, and channel 1 joins channel 3 on its next
boundary almost 80,000 cycles later.

When one commit swaps a channel and its follower, both switch at the old
leader's first boundary tick in w + 2 or later. Two pairs can also swap
crosswise, each follower leaving a partner that joins the other follower.
Those four switches would wait on one another, so the lower-numbered
follower switches at its partner's first boundary tick in w + 3 or later,
and the other three channels switch in that cycle.

Every switch stamp closes the channel's old gate, and Result flags (bit 3)
tells which of them flag it short. For example, when channel 2 follows
channel 0 and a commit makes channel 0 join channel 3 and puts channel 2 on
its own schedule, channel 2 switches at channel 3's switching boundary. Its
old gate is flagged short unless that cycle is also a boundary tick of
channel 0's schedule. In a crosswise swap the lower-numbered follower leaves
on its partner's boundary tick, so its old gate is not flagged.

Calibration arms
----------------

One channel is calibrated at a time, the one whose ``cal_want`` bit kt_calib
sets. A calibration arm has ``fe_cal_o`` high and ``fe_fall_o`` low, and its
tag has kind calibration and the channel's epoch, with gate index zero and
every flag and the stream bit clear. An arm in cycle a is disarmed in cycle
a + 1. The macro then returns the capture only when its sample cycle is
a + 2, the first sample cycle that an arm in cycle a can have, and an empty
response otherwise. Either way the response arrives in cycle a + 2 + FE_LATENCY, and
the channel is free again from cycle a + 4 + FE_LATENCY. We call cycles a to
a + 3 + FE_LATENCY the arm's *span*. ``cal_armed[c]`` is high in cycle a.

A *slot* is a cycle whose coarse count has bits 2:0 clear. Channel c takes a
calibration arm in slot a when all of these hold:

* ``cal_want[c]`` is high in cycle a - 1;
* the channel is free in cycle a, with no deferred tick, no token pushed in
  cycle a, no trigger waiting (a trigger in cycle a - 1 counts as waiting)
  and no pulse width hold covering cycle a;
* while a commit that makes the channel follow a partner, or leave a partner
  that joins a third channel, waits for the channel's switch, a is w + 3 of
  that commit or later (an arm can still go out in w + 1, decided before the
  commit reaches the channel), the new partner (on a leave, the third channel)
  follows the own schedule of a channel that runs by the active settings of
  cycle a - 1, and no tick of that schedule falls in the span. The switch
  falls on one of those ticks. The lower-numbered follower of a crosswise
  swap switches on a boundary tick of the schedule it follows, which the
  next rule keeps clear, so it is not held by this one;
* no tick of the schedule the channel follows falls in the span (a stopped
  channel has none);
* when the channel takes triggered arms (its *triggered role*, below),
  ``cal_quiet[c]`` is high in cycle a - 1, the channel's latest response
  other than a calibration response came in cycle a - 11 or earlier, and the
  arm goes out in a slot (never ahead of a deferred tick).

A channel has the triggered role in cycle a when, by the settings as they
stand after cycle a - 1, a switch in that cycle included, it runs and it is in
pulse width mode, or in gated totalize with arm source partner, or a channel
that runs in time interval mode names it as its partner (B of a pair, whatever
its own mode and arm source). Other channels ignore ``cal_quiet``. A switch in
cycle s therefore starts or ends a role from s + 1. For example, a channel that
a commit stops in w + 2 has no triggered role from w + 3, and the B of a time
interval A that switches to another mode in s can take a calibration arm in
s + 1 while A's last measurement still waits and ``cal_quiet`` is low. Neither
does harm. A stopped channel takes no trigger, a channel that switched in s is
busy with its switch arm in s + 1, and a B that is not armed on A's ticks gets
no re-arm from A.

A calibration arm that goes out just before a trigger delays the triggered
arm by up to FE_LATENCY + 4 cycles. In time interval mode that made about
half of the early-B measurements ambiguous (R3-2). So kt_seq drives
``cal_quiet[c]`` high only while no trigger of the channel's role can come
before the next tick of the schedule the channel follows, and the span rule
above keeps the arm clear of that tick. Every trigger is caused by a record
that reaches kt_seq, and a record whose response came in cycle r drives its
trigger in cycle r + 10. The response age rule covers a record that is
still on its way, and a trigger driven in cycle a - 1 already blocks the slot
as a waiting trigger. A calibration response makes no record and does not
count for the age rule.

``cal_quiet[c]`` is formed from registers of kt_seq and is high after reset.
It is the AND of the terms below, each of which is high when its role does
not apply:

=========================  ===========================================================================
Role of channel c          Term is low
=========================  ===========================================================================
B of time interval A       while a measurement waits in the sequencer of a channel A (other than c)
                           whose active partner setting of the previous cycle is c, from A's tick
                           stamp that starts it until it pairs or ends
pulse width                while c's loaded mode is pulse width and a measurement is in progress,
                           from its r1 until its r2 completes it or it is abandoned
gate-by-partner counted    while c's loaded mode is gated totalize with arm source partner and a
channel                    trigger of c is unanswered, or c is behind (below), or c's latest answer
                           and c's latest own tick record carry different tick_channel values
=========================  ===========================================================================

Here an own tick record is a record of c (stamp or empty) whose tag kind is
not TRIG, and an answer is a TRIG record of c's loaded epoch, as under
Gated totalize. The counted channel is *behind* when its latest own tick
record is later than its latest answer. The two ticks are compared only
when one of them arrives, by the sign of their difference modulo
2^TICK_W:

* an own tick record makes c behind when the tick of c's latest answer is
  before its own tick, and keeps c behind when c already was and the record
  carries the same tick_channel as c's previous own tick record;
* an answer makes c behind exactly when its tick is before the tick of c's
  latest own tick record.

The latest answer, the latest own tick record and behind are zero after
reset. A partner that stays silent therefore keeps c behind however far its
own ticks run ahead of the latest answer, which a compare of the two stored
ticks would get wrong once they are 2^(TICK_W - 1) apart. Every record that
changes a term does so in cycle r + 10, r being its response cycle, which is
the cycle in which a trigger caused by that record is driven. The tick rule
is needed because the partner's record of a tick can reach kt_seq after the
counted channel's own record of it, and a partner whose tick records keep
sending no trigger leaves the counted channel without calibration arms.
Triggered-role channels take no calibration arm ahead of a deferred tick,
because the deferred tick may be the capture that a measurement waits for.

For example, when B's tick stamp of a time interval pair pairs with A's
measurement and its response came in cycle r, ``cal_quiet[B]`` rises in
cycle r + 10. B then takes a calibration arm in every slot from r + 11 in
which it is free, up to the last slot whose span ends before A's next tick.
A's next tick stamp starts the next measurement and lowers the bit again.

So every tick of a running channel still arms on time, and at S = 96 all
four channels keep zero dead time with calibration running. A channel that
is never idle would never offer a slot (DR-9). In the first cycle f in which
a deferred tick could arm, a calibration arm therefore goes first when the
conditions above hold for cycle f (the deferred tick aside, and f need not
be a slot), the channel does not have the triggered role, the deferred tick
is neither a boundary nor a switch, and the channel's previous arm was not a
calibration arm. The deferred arm then goes
out in f + 4 + FE_LATENCY, exactly FE_LATENCY + 4 cycles late, and no other
tick has merged into it.
Boundary arms and triggered arms never wait for a calibration arm, with one
exception. A commit can reach a channel after a calibration arm has gone out,
and then the first tick after a start, a join, a move or the switch of a
channel whose partner stops or joins a third channel can fall in that arm's
span.
Such a tick is deferred like any tick of a channel that is not free.

A stop token pushed while a calibration arm is outstanding (the stop of a
running channel, or a commit that leaves a stopped channel off) pulses
``cal_abort[c]`` in that cycle, w + 2, and kt_calib abandons the run without
a swap (DR-7). The arm has already been disarmed in a + 1, or is disarmed in
w + 2 when that is the same cycle, so the stop drives no second disarm. Its
stop token follows the calibration response, which comes with ``cal_hit``
low, and the stop completes as usual.

We count only hits sampled in cycle a + 2 because an arm on a clock edge
waits for the oscillator's next edge, and that wait, folded into one clock
period, is uniform only over whole clock periods. With an oscillator period
of 10.5 T half of the period would collect 11 shares of hits and the other
half 10. Taking only the first sample cycle keeps the folded phase uniform
for any oscillator period of at least T. Arms are timed by the coarse count
or by a measurement response, never by an oscillator hit, and the fixed
disarm keeps the response cycle independent of the hit.

Register map
============

APB4 accesses are 32-bit words. As APB requires, the host holds PADDR from
the setup phase through the access phase; the block decodes the address
registered in the setup phase. PREADY, PSLVERR and PRDATA are driven from
flops and the block's own state, so no input port reaches them in the same
cycle. Every access completes with no wait states,
except a write to COMMIT, which completes after exactly four wait states
while the settings are validated (a COMMIT write held through a reset counts
its four wait states again from the end of reset). PSLVERR is driven only in
the completing cycle, and PRDATA is 0 for errors and writes. Unmapped addresses, writes to read-only
registers and reads of write-only registers return PSLVERR with read data 0
and change nothing. Bits above a register's width read as 0 and ignore
writes, and so do the unused bits inside a register (CFG bit 7, CAL_CTRL
bits 7:1, IRQ_EN bits that are not STATUS bits). PSTRB selects the bytes
written in RW and W1C registers and is ignored on COMMIT.

Global registers
----------------

======  ================  ======  ============  ===============================================
Offset  Name              Access  Reset         Meaning
======  ================  ======  ============  ===============================================
0x000   ID                RO      0x4B544943    block identifier ("KTIC")
0x004   VERSION           RO      0x00010000    version
0x008   TIME_LO           RO      \-            reading captures the coarse count, bits 31:0
0x00C   TIME_HI           RO      0             bits 47:32 of the last capture
0x010   COMMIT            WO      \-            bits 3:0 channel mask, bit 4 global settings
0x014   PENDING           RO      0             bits 3:0 channels with a pending commit
0x018   EPOCH             RO      0             epoch of the last accepted commit
0x01C   COMMIT_ERR        RO      0             refusal code of the last refused commit
0x020   STATUS            W1C     0             sticky status bits, see below
0x024   IRQ_EN            RW      0             interrupt enables, same bit positions
0x028   FIN_ROOM          RO      32            bits 5:0 free entries of kt_fin's queue,
                                                bits 12:8 entries reserved by commits
======  ================  ======  ============  ===============================================

TIME_LO captures the count of the cycle in which its read completes.

Global settings have a shadow copy (RW) and an active copy (RO, at the
shadow's offset plus 0x40). A commit with the global bit copies every global
shadow to its active copy when it is accepted.

===============  ============  ===========  =============================================
Shadow (active)  Name          Reset        Meaning
===============  ============  ===========  =============================================
0x040 (0x080)    FTB           96,000,000   timebase frequency F in Hz (32 bits)
0x044 (0x084)    CAL_CTRL      0x1400       bit 0 background recalibration enable,
                                            bits 12:8 log2 of the hits per run (12 to 20)
0x048 (0x088)    CAL_INTERVAL  96,000,000   cycles between the starts of two runs
                                            (32 bits)
0x04C (0x08C)    CAL_TIMEOUT   960,000,000  cycles a run may take before it is abandoned
                                            (32 bits)
0x050 (0x090)    CAL_MAXBIN    0x1000       widest bin a table may hold, in T/65536
                                            (32 bits)
0x054 (0x094)    STREAM_BASE   0            stream ring base address, aligned to its size
                                            (32 bits)
0x058 (0x098)    STREAM_SIZE   12           log2 of the stream ring size in bytes, 12 to 24
                                            (5 bits)
0x05C (0x09C)    STREAM_WM     2048         stream ring watermark in bytes (32 bits)
0x060 (0x0A0)    RESULT_BASE   0            result ring base address, aligned to its size
                                            (32 bits)
0x064 (0x0A4)    RESULT_SIZE   12           log2 of the result ring size in bytes, 12 to 24
                                            (5 bits)
0x068 (0x0A8)    RESULT_WM     2048         result ring watermark in bytes (32 bits)
0x06C (0x0AC)    DMA_CTRL      0            bit 0 stream ring enable, bit 1 result ring enable
===============  ============  ===========  =============================================

Live ring and calibration registers:

======  ===============  ======  =====  ====================================================
Offset  Name             Access  Reset  Meaning
======  ===============  ======  =====  ====================================================
0x0C0   STREAM_HEAD      RO      0      byte offset up to which the stream ring is written
0x0C4   STREAM_TAIL      RW      0      byte offset up to which software has read
0x0C8   STREAM_LOST      RO      0      stream records lost at the FIFO input or by an error stop
0x0CC   STREAM_OLD_HEAD  RO      0      final head of the previous stream ring
0x0D0   RESULT_HEAD      RO      0      as above, result ring
0x0D4   RESULT_TAIL      RW      0
0x0D8   RESULT_LOST      RO      0
0x0DC   RESULT_OLD_HEAD  RO      0
0x0E0   CAL_STATUS       RO      0      calibration state, fields under Calibration
======  ===============  ======  =====  ====================================================

Channel registers
-----------------

Channel c's block starts at 0x100 + c * 0x100. The shadow settings are RW
and their active copies RO at the shadow's offset plus 0x40.

=================  ==============  ================  =============================================
Offset (active)    Name            Reset             Meaning
=================  ==============  ================  =============================================
0x00 (0x40)        CFG             partner = c       bit 0 enable, bits 3:1 mode, bit 4 falling
                                                     edge, bit 5 stream, bit 6 arm source (0 own
                                                     schedule, 1 partner), bits 9:8 partner
0x04 (0x44)        SAMPLE          96,000            sample interval S in cycles (27 bits)
0x08 (0x48)        GATE            1,000             samples per gate G (31 bits)
0x0C (0x4C)        HOLDOFF         0                 holdoff in cycles (32 bits)
0x10 (0x50)        TIMEOUT         96,000,000        no-signal timeout in cycles (32 bits)
0x14 (0x54)        NOMINAL_LO      0x96800000        nominal value, bits 31:0 (Hz times 2^16)
0x18 (0x58)        NOMINAL_HI      0x98              nominal value, bits 63:32
0x1C (0x5C)        BLOCK           100               gates per statistics block (17 bits)
0x60               FTB_ACTIVE      96,000,000        the channel's active F, copied at its switch
0x64               STATE           0                 bit 0 running (the active enable), bit 1
                                                     commit pending
0x80 .. 0xBC       RESULT          0                 latest result window, 16 words
0xC0 .. 0xFC       STATS           0                 latest statistics window, 16 words
=================  ==============  ================  =============================================

Modes (CFG bits 3:1): 0 reciprocal, 1 regression, 2 ratio, 3 time interval,
4 pulse width and duty, 5 gated totalize, 6 raw streaming. A commit accepts
modes 0 to 6 with either arm source and refuses mode 7.

A result record whose header type is 1 (gate) is written to its channel's
RESULT window and sets RESULT[c]. One of type 2 (statistics) is written to
the STATS window and sets STATS[c].

Reading word 0 of a window (offset 0x80 or 0xC0) copies all 16 words into
that window's read buffer and returns word 0; reads of words 1 to 15 return
the buffer, which holds zeros until the first read of word 0. A
result that is written in the same cycle as that read of word 0 is not in the
buffer; the next read of word 0 gets it. Word i holds bits 32i+31:32i of the
result record.

Status and interrupt
--------------------

=====  ================  ====================================================================
Bit    Name              Set when
=====  ================  ====================================================================
0      COMMIT_DONE       a commit completes
7:4    RESULT[c]         channel c's result window is written
11:8   NO_SIGNAL[c]      channel c's arm timed out (an empty response not caused by a stop)
12     CAL_DONE          a calibration run swapped in a new table
13     CAL_FAIL          a calibration run failed its checks or timed out
16     STREAM_WM         the stream ring's fill reached its watermark
17     RESULT_WM         the result ring's fill reached its watermark
18     STREAM_OVF        a stream record was dropped
19     RESULT_OVF        a result record was dropped
20     DMA_ERR           a write response was not OKAY
27:24  STATS[c]          channel c's statistics window is written
=====  ================  ====================================================================

STATUS bits are sticky and cleared by writing 1. When hardware sets a bit in
the same cycle that software clears it, the bit stays set. ``irq_o`` is the
OR of STATUS AND IRQ_EN, registered: it rises in the cycle after a bit and
its enable are both set and falls in the cycle after no such bit remains.
IRQ_EN and the ring tails are live registers, not committed. IRQ_EN stores
every bit position named in the table (mask 0x0F1F3FF1). NO_SIGNAL[c] is set in cycle r + 10,
in which kt_seq acts on a timeout's empty response of cycle r, so with its
enable set ``irq_o`` rises in r + 12. RESULT[c] is set with the window write.

Commit protocol
===============

Every setting has a shadow copy and an active copy. Software writes shadows
and then writes COMMIT with a channel mask M and a global bit G. kt_regs
validates the request. A refused commit returns PSLVERR, sets COMMIT_ERR and
changes nothing else; COMMIT_ERR keeps the last refusal code until the next
refusal. COMMIT bits 31:5 are ignored. The checks on the written settings
(EMPTY, MODE, RANGE, SPAN, STREAM) use the shadows as they are when the write
completes, which cannot change during its wait states. OVERLAP, PAIRING, FTB
and ROOM, and STREAM's rule for a moved channel, use PENDING, the active
settings and the reservations as they stand at the start of the completing
cycle, and kt_fin's count of entries held by
unreserved jobs in that cycle. The rules are checked in this order, and the first one that fails
gives the code:

====  ========  ==============================================================================
Code  Name      Refused when
====  ========  ==============================================================================
1     EMPTY     M = 0 and G = 0
2     OVERLAP   M names a channel whose commit is still pending
3     MODE      a named channel is enabled in mode 7
4     RANGE     a named enabled channel has S outside 96 to 96,000,000, G outside 1 to 2^30,
                S * G outside 960 to 96,000,000,000, TIMEOUT below 16, NOMINAL = 0 or
                BLOCK outside 4 to 65,536; or G is set and FTB = 0, a ring size is outside
                12 to 24, or a ring base is not aligned to its size
5     SPAN      a named enabled channel has its own SAMPLE + TIMEOUT + HOLDOFF above
                960,000,000, or is in time interval mode with HOLDOFF above S_f + TIMEOUT
                (below)
6     STREAM    a named enabled channel streams and S_f is below k * 96, or it streams
                and an enabled time interval channel names it as partner, by the shadow
                settings of every channel, named or not and itself included; or a named
                channel that the commit moves to another partner is enabled in pulse
                width mode and streams by its active settings, and S_m is below 288
                (below)
7     PAIRING   the mask is not closed under pairing, or a named channel is enabled
                with the partner as its arm source and its partner is not enabled
                with arm source own, or a named enabled time interval or ratio
                channel is its own partner, or has an enabled partner that is not
                armed from it or is in pulse width or gate-by-partner totalize, or a
                named enabled ratio channel has a disabled partner, or a named
                channel is enabled in gate-by-partner totalize and its partner's S is
                below 960 (below)
8     FTB       G is set, FTB differs from its active copy, and M does not name every
                running channel
9     ROOM      the entries of kt_fin's queue held by unreserved jobs plus the
                reservations plus 2 * (channels named) exceed 32, the reservations plus
                2 * (channels named) exceed 8, or a named channel still holds the gate
                reservation of its previous commit
====  ========  ==============================================================================

A channel is *paired* with its partner when its mode is ratio or time
interval or its arm source is the partner, whether or not it is enabled. For every named channel, in both
its active and its shadow settings, a paired channel's partner must be
named, and every channel that is paired with a named channel must be named.
A pair is therefore always named, switched and stopped together.

A channel armed from its partner only ticks when the partner ticks, so its
commit could never complete if the partner did not run on its own schedule.
For that reason the partner's shadow settings must have the enable bit set
and arm source own. For example, with channel 1 enabled in mode 0, arm
source partner and partner 2, a commit of M = 0110b is refused with PAIRING
unless channel 2 is enabled with arm source own in the same shadows.

A time interval or ratio channel A measures against the captures of its
partner B on A's own ticks, so an enabled B must be armed from A (arm
source partner, partner A), and A must not name itself. A time interval
channel accepts a disabled B, and its gates then hold no B stamps. A ratio
channel does not, because each of its jobs waits for B's gate of the same
index, which a disabled B never closes, so every result would be held back
a whole gate. A time interval or ratio channel with arm source partner is
always refused, because its partner would have to be enabled on its own
schedule. For example, with channel 0 enabled in time interval mode and
partner 1, a commit of M = 0011b is refused with PAIRING when channel 1 is
enabled with arm source own, or with arm source partner and partner 2, and
accepted when channel 1 is disabled. With channel 0 in ratio mode instead,
the last commit is refused as well.

The holdoff limit of SPAN and the STREAM rule take S_f, the S of the
schedule the channel follows: its own SAMPLE with arm source own, and its
partner's SAMPLE with arm source partner, both from the shadow settings.
The 10 s limit of SPAN takes the channel's own SAMPLE whatever its arm
source, even though a channel armed from its partner does not tick on it.
For example, a channel in mode 0 with arm source partner, SAMPLE =
96,000,000, G = 1, TIMEOUT = 800,000,000 and HOLDOFF = 64,000,001 is refused
with SPAN even when its partner's SAMPLE is 960, and it is accepted with
HOLDOFF = 64,000,000. A channel streams when CFG bit 5 is set or it is in raw streaming
mode.

The holdoff limit of SPAN is the point above which a time interval
measurement can never pair. A's next arm goes out at most S_f - 1 cycles
after the sample cycle of A's stamp, because the next tick falls within S_f
cycles of A's arm and a deferred arm waits at most FE_LATENCY + 6 cycles
after the response. The record of that arm has a sample cycle (d + 1 for an
empty response) at most TIMEOUT + 1 cycles after the arm, and it ends or
replaces the waiting measurement. A B stamp that reaches kt_seq before it
therefore has a sample cycle at most S_f + TIMEOUT - 1 after A's, so ts_B -
ts_A stays at or below (S_f + TIMEOUT) * 2^16. The argument needs
2 * FE_LATENCY + 7 to be at most S_f, which holds for every S_f of 96 or
more because FE_LATENCY is at most 44 (see Ports). At or below the limit,
whether a measurement pairs depends on where the edges of A and B fall,
which the settings do not tell. For example, with S = 96,000 (1 ms),
TIMEOUT = 192,000,000 (2 s, so a late pulse does not time out) and 1 PPS on
A, A's arms wait for A's edges and its ticks merge, so a holdoff of 0.5 s
(48,000,000) is accepted, and a B edge 0.6 s after each A edge pairs.

STREAM keeps each channel's stream to one record per 96 cycles (1 MS/s),
which is the stream budget. k is the number of records the channel can make
per tick of the schedule it follows:

=============================================  ===  ==================================
Mode                                           k    Records per tick
=============================================  ===  ==================================
pulse width (4)                                3    r1, f and r2
gated totalize with arm source partner (5)     2    the tick capture and the capture
                                                    triggered by the partner's tick
every other mode                               1    the tick capture
=============================================  ===  ==================================

The triggered record of gated totalize carries the partner's stream bit, so
it streams when the partner streams. PAIRING asks for a partner S of at least
960 in that mode, which keeps the partner within the budget with up to three
such channels counting on it. B of a time interval pair makes one record
more for every early capture, and its re-arms can go on as long as A's arm
waits for its edge (up to TIMEOUT). One chain of re-arms gives a record every
17 cycles, and a chain of the current tick and one of the next tick together
about one every 9 cycles. No S keeps
that within the budget, so B of a time interval pair never streams. For
example, with channel 0 in time interval mode and partner 1, a commit of
M = 0011b in which channel 1 has CFG bit 5 set is refused with STREAM.

STREAM also reads the active settings of a channel that can be armed under
them on a schedule that the shadow check did not see. A channel that the
commit *moves to another partner* is one that its active and its shadow
settings both enable with arm source partner, naming different partners.
Until its join it is armed under its active settings: on the ticks of its
old partner's schedule, also after the old partner's own switch, and from a
move on those of the schedule its new partner follows (Switches of paired
channels). S_m is the smallest S of the schedules it can be armed on before
its join, taken over the channels linked to it by pairings, directly or
through other channels, in active or shadow settings, named or not: the
smallest active SAMPLE of those that their active settings enable with arm
source own, and the smallest shadow SAMPLE of those that their shadow
settings enable with arm source own (no limit when there is none, and
PAIRING then refuses the commit). Only pulse width makes more than one
record per tick on such a schedule, because the triggered capture of gated
totalize comes only from the old partner's records of the channel's active
epoch. The set can hold a schedule that the channel is never armed on (the
new partner's shadow S, for example), so such a commit can be refused
although the channel would stay within the budget. Software then first
commits the channel's stream bit off with its old partner and moves it in
a second commit. For example, with channels 0 and 1 streaming in pulse width
mode on the schedule of channel 2 (S = 288) and channel 3 running on its own
with S = 96, a commit of M = 1111b that stops channel 2 and makes channels 0
and 1 follow channel 3 in pulse width mode without streaming is refused with
STREAM. The same commit is accepted after a commit of M = 0111b has cleared
their stream bits.

An accepted commit increments EPOCH (a 32-bit counter, 0 after reset) and
owns that epoch. It marks its channels pending, reserves two kt_fin queue
entries per named channel, copies the global shadows to their active copies
if G is set, and is handed to kt_timebase in the cycle after the write
completes. Commits on disjoint channels can be pending at once, each with
its own epoch. A commit with M = 0 and G = 1 completes at once. While a
commit is pending, writes to the shadow registers of its channels return
PSLVERR and change nothing, even with every strobe low. The active copies of
a 64-bit setting (NOMINAL) are not captured as a pair, so software reads them
while PENDING is clear. Global shadows are never locked.

If the COMMIT write completes in cycle w, each named channel switches as
follows. In every case the switch copies the channel's shadow settings to
its active copy, and the channel's FTB_ACTIVE to the active global FTB.

* A running channel that stays enabled switches at its first boundary tick
  in a cycle of w + 2 or later. That boundary arm carries the switch and the
  new epoch, and the schedule restarts on it with the new S and G. It is the
  boundary that closes the old gate under the old epoch and opens gate 0 of
  the new epoch.
* A stopped channel switches in cycle w + 2 with a token. If the commit
  enables it, its first tick is in cycle w + 3 and opens gate 0; if it
  leaves the channel off, the token is a stop token.
* A running channel that the commit disables stops in cycle w + 2. Its
  outstanding arm, if any, is disarmed in that cycle, and a stop token
  follows that arm. The disarm is certain when the arm's response has not
  arrived by cycle w + 1; when it arrives in w + 1 the disarm may still be
  driven and is ignored by the macro. kt_timebase decides the stop in
  w + 1, so no arm of any kind goes out in w + 2. A tick in cycle w + 2 is
  dropped, and so is a trigger (``trig_valid[c]``) that kt_seq drives in
  cycle w + 1 or later, or one driven earlier that still waits for the
  channel to be free in w + 1. Such a trigger arms nothing and gives no
  record. A trigger driven in w or earlier on a free channel arms by w + 1,
  and that arm is disarmed in w + 2 like any outstanding arm, so the stop
  token is the channel's last record of the epoch either way. For example, a
  pulse width trigger, driven 10 cycles after the response that caused it,
  is dropped when that response arrives in w - 9 or later.

Every switch reaches the record path either on a boundary arm's record
(stamp or empty) or as a token. The channel's marker is emitted when that
record leaves timestamp assembly, and the channel's part of the commit is
then complete. When every named channel is complete, the commit is complete:
from the cycle after its last marker (m + 1), PENDING and STATE bit 1 read 0
for all its channels and STATUS.COMMIT_DONE reads 1. For a commit with only
the global bit, COMMIT_DONE reads 1 from w + 1. Arms issued after the
switch carry the new epoch. Units that act later in the pipeline take what
they need from tags and jobs, never from the active copy.

Active copies change at the end of the switch cycle and read the new value
from the next cycle. Each channel has its own active F (FTB_ACTIVE), loaded
at its switch from the active global FTB of that cycle, and
every gate result uses the F of its own epoch. A commit that changes FTB must
name every running channel, so no gate mixes two values of F.

A commit whose switch arm times out still completes. The empty response
carries the switch: the old gate closes on its last stamp flagged no-signal,
the marker follows, the new settings are loaded, and the first stamp of the
new epoch opens its gate 0.

kt_fin reservations. A gate that a commit closes and a statistics block that
a commit closes each produce a job for kt_fin, and nothing upstream of kt_fin
can wait. So an accepted commit reserves two queue entries per named channel,
and ROOM refuses a commit that would leave too little of the queue for the
jobs already promised (see the refusal table). A reservation is held until
the reserved job's result leaves kt_fin, or until the unit that would have
produced the job knows it will not. The two reservations of a channel come
back at different times, counted from the cycle of its marker (the switch
stamp reaches kt_seq in the same cycle):

=========================  ==========================================  ==============
Reservation                Returned by                                 Cycle
=========================  ==========================================  ==============
statistics block           ``stats_release[c]``, always                m + 1
gate, no gate closed       ``seq_release[c]``                          m + 4
gate, kt_seq job           the reserved job's result leaving kt_fin    m + 32 or later
gate, regression job       the reserved job's result leaving kt_fin    m + 45 or later
=========================  ==========================================  ==============

ROOM reads registered counts, so every change reaches it one cycle late.
An event in cycle x is seen by a COMMIT write that completes in cycle x + 1
or later, and a write that completes in cycle x still sees the state before
it:

* the reservations of a commit accepted in cycle w count from w + 1, and
  each named channel's gate reservation is out from w + 1;
* a reservation returned in cycle x (the cycle of the table above) counts
  up to x and is back from x + 1, and so is the channel's gate reservation
  when x is its return;
* a job that is not reserved and enters kt_fin in cycle a counts as an
  entry in use from a + 1, up to and including the cycle r in which kt_fin
  presents its result. The arrival a is the first cycle in which the job's
  valid (``job_valid``, ``lsq_job_valid`` or ``stats_job_valid``) is high;
* a reserved job's result presented in cycle r is the return of its
  reservation, so it counts up to r and is back from r + 1. A reserved job
  counts as a reservation only, from the commit to r, whether or not it has
  entered kt_fin.

kt_fin presents a result in cycle r on ``result_valid``, writes the result
or statistics window in that cycle, so RESULT[c] or STATS[c] reads as set
from r + 1, and the result enters kt_dma's FIFO in r + 1. For example, a
commit that stops channel 2 in reciprocal mode, with no arm outstanding,
completes in w = 1,000. The stop token is pushed in 1,002, leaves kt_capture
in 1,006 and gives the marker in m = 1,009. Say the partial job enters kt_fin
in 1,016. With an empty queue its result is presented after the reciprocal
job time J of Arithmetic budget, in r = 1,016 + J. A COMMIT write naming
channel 2 that completes in cycle r is refused with ROOM, because the gate
reservation is still out, and the same write completing in r + 1 passes
ROOM. An unreserved job that enters kt_fin in cycle 1,100 counts for a
write completing in 1,101 but not for one completing in 1,100.

A job enters kt_fin at m + 5 to 12 from kt_seq (26 to 29 cycles after the
closing record for pulse width, see Pulse width and duty), up to 10 cycles
later for every job of kt_seq ahead of it at the staging register (Job
hand-over and store), later still while it is held behind a kt_lsq job of
its channel (see Measurement sequencing), and at m + 8 to 335 from
kt_lsq (the sample's 4 cycles plus the 4 to 331 cycles of Regression sums).
A kt_lsq job of a channel that met a hold of its own in the 4,800 cycles
before its close enters at up to m + 763 instead. Its result leaves after
the job time of Arithmetic budget, or later when the queue holds earlier
jobs. A ratio job
also waits for B's stamp. kt_stats sends the job of the block that a commit
closes unreserved (see Block statistics), so only the gate reservation rides
on a job. kt_fin marks each queue entry whose job came reserved, and in the
cycle that such a job's result leaves it reports the return together with the
result, whose header names the channel.

ROOM counts every queue entry once. An entry that holds an unreserved job
counts as in use, and an entry that holds or awaits a reserved job counts as
a reservation. The reservations stay within 8 of the 32 entries, because
ordinary gate and block jobs hold at most the other 24, even when every
channel closes three gates at once (Arithmetic budget). For example, with 24
ordinary jobs in flight and no reservation out, a commit that names all four
channels is accepted (24 + 0 + 8 = 32). With 24 ordinary jobs in flight and
two reserved jobs queued, a commit naming three channels is accepted as well
(24 + 2 + 6 = 32), although only 6 entries are free. Because ordinary jobs
stay within 24 and reservations within 8, the first clause of ROOM's rule
(in use plus reservations plus the new ones above 32) never decides alone at
the ports. It stays as a guard, and only the register bank's unit testbench
reaches it, with the counts driven directly.

A channel's commit completes, and software can write the next one, while its
gate reservation is still out. ROOM refuses a commit that names such a
channel until the reservation comes back. We do this because a stop and start
storm on one channel would otherwise add a partial gate job every few dozen
cycles, each running up to 327 cycles, so the units fall behind and the
ordinary jobs of the other channels grow past their 24 entries. Software
retries a commit refused with ROOM.

Edge change. A commit that changes the captured edge cannot reuse the
boundary stamp, because it was taken on the new edge. The old gate closes on
its last stamp flagged *short*, and the new gate opens on the switch stamp
flagged *gap*. This is the one gap between gates that a commit can cause.

Measurement sequencing
======================

Every tick captures in every mode. Each channel's sequencer keeps the
settings and epoch loaded at its last switch, and follows its records in
order. The gate rules below are the same in every mode. Records of triggered
arms (below) take no part in them, except that their empty records are
no-signal events like any other. Gated totalize with the partner as arm
source is the one exception: there the triggered stamps are the gate's
stamps and the tick stamps take no part (see Gated totalize).

* A stamp opens a gate when none is open. A boundary stamp closes the open
  gate and opens the next one, so the closing stamp of one gate is the
  opening stamp of the next and gates follow one another with no dead time.
  Any other stamp joins the open gate.
* An empty response that was not caused by a stop is a no-signal event, and
  NO_SIGNAL[c] is set. An open gate stays open and is flagged *missed*: the
  missing stamp is only a missing sample, and the gate closes at its boundary
  as usual. When the empty response is itself a boundary (a timed-out
  boundary or switch arm), the open gate closes on its last stamp flagged
  *no-signal*. After a gate closed so, after a no-signal event while no gate
  is open, and after a gate flagged missed, the next gate is flagged *gap*:
  the one the next stamp opens in the first two cases, and the one that the
  missed gate's closing stamp opens in the third, because the boundary that
  closed a gate with a timeout in it may have waited for its edge. The new
  gate closes at the next boundary. For a timed-out switch arm the first
  gate of the new epoch is therefore flagged gap.
* An empty TRIG record of an epoch other than the loaded one (an old-epoch
  re-arm that times out after the channel's switch) sets NO_SIGNAL[c] and
  does nothing else: it flags no gate and abandons no measurement, so no
  flag of one epoch reaches a result of another.
* A stop token closes the open gate on its last stamp flagged *partial*, so a
  channel disabled mid-gate returns exactly one partial result, and the
  marker follows it. A partial gate is flagged no-data by the same rules as
  any other gate, so a partial gate of one stamp is flagged no-data except
  in time interval mode when it used an interval and in pulse width mode
  when it holds a completed measurement (n > 0). A stop before any stamp has
  opened a gate gives no result.
* A switch stamp closes the old gate as a boundary does (or as an edge
  change, above); the switch then loads the new settings, mode included.
  The old gate is closed by the rules of the old mode, so no result mixes two
  epochs or two modes.
* A gate closed with fewer than two stamps gives a result flagged *no-data*.
  Its samples (1) and open_ts are those of the gate, and value0, value1,
  deviation, delta_count and delta_time are zero. In time interval mode the
  flag marks a gate that used no interval instead, and such a gate keeps the
  fields of that mode: samples is the ambiguous count, and delta_count,
  delta_time and open_ts are zero.

A channel therefore closes a gate only on a boundary record (stamp or
empty), at a switch, at a stop, and in the gate-by-partner totalize and
edge-change cases below, which come at most once per tick of a partner whose
S is at least 960 or with a commit. Outside commits that is at most one
close per boundary tick, so over a long span a channel closes no more gates
than its schedule has boundaries, plus one, however its input behaves,
although the closes can bunch (below). For
example, four regression channels at S = 96, G = 10 and TIMEOUT = 16 on a
1 MHz input that misses every third pulse each close one gate per 960
cycles, flagged missed and, after the first, gap, with the samples of the
stamps that came (design review R6-2). Such an input therefore forms no
statistics block. A single missed gate stays clean and enters its block, and
the gap on the gate after it ends the block.

The closes can bunch, though, because a boundary record reaches kt_seq up
to S + TIMEOUT + FE_LATENCY + 8 cycles after its tick. When an arm waits
for an edge across one or more boundaries, the capture that ends the wait,
the merged boundary arm that follows it and the arm of the next boundary
tick can close three gates within a few dozen cycles. The next close then
comes at the boundary tick after those. So a channel closes at most three
gates in any span of G ticks, and on average one per G ticks. The counted
channel of gate-by-partner totalize closes on its partner's records, and
when both inputs pause together its own waiting trigger arm adds one close
to the partner's burst, so it can close four gates within one tick of the
partner (design review R9-3). kt_fin's queue and kt_seq's job store are
sized for three closes of each of the four channels at once (Arithmetic
budget, Job hand-over and store). When the wait held a timeout, the gate
that waited is flagged missed and the first short gate after it gap, as
above. A later short gate of the same burst is clean, and so is the missed
gate, although it can span several boundaries when TIMEOUT is longer than a
gate (design review R9-1).

A wait that ends before TIMEOUT leaves no flag, so the long gate before such
a burst and the short ones in it are clean, and a statistics block can take
gates of unequal length. The design cannot tell such a wait from an input
slower than the sample interval, which defers every tick a little. Software
that takes statistics should therefore set TIMEOUT to at most S on an input
faster than 1/S, so that any pause longer than a tick times out and flags
the gates around it (design review R8-2).

The gate index of a result is the gate index of its opening stamp's tag. The
results of a channel leave kt_fin in the order their gates closed. Every
switch produces exactly one job marked reserved (the job of the gate it
closes) or, when it closes no gate, one pulse on ``seq_release[c]``.

Gate order across the two job sources. A channel's gate jobs come from kt_seq
or, in regression and time interval mode, from kt_lsq, and kt_fin takes jobs
in arrival order. A commit that changes the mode can therefore put a gate of
one source behind a gate of the other. kt_seq keeps the order as follows:

* For each channel it counts the samples with a close that it has sent to
  kt_lsq and whose job has not yet arrived at kt_fin, and keeps the epoch of
  the last such close. A kt_lsq job arrives in the first cycle of
  ``lsq_job_valid``, and the channel in its header says whose it is.
* A job at the head of a channel's queue is not passed to the staging
  register while that count is not zero and the epoch of the last close is
  older than the job's epoch.
* The job can be passed from the cycle after the arrival that ends the
  wait, so it arrives at kt_fin two cycles after that kt_lsq job at the
  earliest.

The last close decides alone because a channel's closes go to kt_lsq in
epoch order, and because ROOM refuses the channel's next commit until the
reserved job of a switch has left kt_fin. When the last close is newer than
the job, every older close has therefore arrived already.

For example, a commit switches a regression channel to reciprocal mode at
S = 96, G = 10 and TIMEOUT = 900 while the channel's previous arm waits
880 cycles for an edge, so the switch stamp reaches kt_seq in m, late, and
the next boundary stamp closes gate 0 of the new mode near m + 65. The
switch stamp's close goes to kt_lsq in m + 4, and its job (the reserved one)
arrives between m + 31 and m + 335. Gate 0's job is held until that job has
arrived, so it enters kt_fin two cycles after it at the earliest instead of
near m + 73. No stop token comes during the hold, because ROOM refuses the
channel's next commit, and the channel's job store holds the jobs of the
closes that can come meanwhile (at most three, see above).

The opposite switch is covered by a hold in kt_lsq. When a reciprocal,
ratio, pulse width or totalize channel switches to regression or time
interval, the old gate's job comes from kt_seq and every close of the new
mode from kt_lsq. The old job has nearly always arrived before the first
close of the new mode, but a ratio job whose B is late can still be waiting,
and it leaves at A's next close, the very record whose kt_lsq job would
then overtake it (design review R6-3). So:

* kt_seq drives, for each channel, ``seq_pending[c]`` and
  ``seq_pending_epoch[c]``: whether kt_seq holds a job of channel c that has
  not yet arrived at kt_fin, and the epoch of the oldest such job. Both come
  from flops. They are set in cycle x + 1 when, in cycle x, a job of channel
  c was in its ratio holding register (waiting for B, or behind a ratio
  gate), left that register, or was in the channel's queue. A pulse width
  job enters the queue with its closing record and takes its sums at the
  head, so it counts from that record on, before its sums are complete. The
  oldest job is the head of the queue when there is one. A job loaded into the staging
  register in cycle x arrives in x + 1, so the bits show it up to and
  including its arrival cycle and no longer.
* kt_lsq's arbiter does not take a sample with close of channel c while
  ``seq_pending[c]`` is set with an epoch older than the epoch of that
  sample's job. It serves the other channels meanwhile, and c's later
  samples wait in c's queue behind the held one, so only channel c is
  delayed.

The two holds never wait for each other, because each waits only for a job
of an older epoch than its own. The kt_lsq hold ends once the held kt_seq
job has arrived, which is at most one pass of kt_seq's staging register over
the jobs of all four channels after A's close. Channel c's queue in kt_lsq
holds the samples that come meanwhile, and Regression sums states the bound.
Assertions in kt_seq check every channel's gate order over both sources'
hand-overs.

A held job is an ordinary queue entry of kt_seq and not yet an entry of
kt_fin, so ROOM counts it as in use only from its arrival, and a held job
that is reserved counts as a reservation from the commit to its result, as
every reserved job does.

Triggered arms
--------------

Time interval, pulse width and gate-by-partner totalize arm a channel
again on behalf of a capture. kt_seq then drives ``trig_valid[c]`` for one
cycle with ``trig_tag[c]``, and kt_timebase arms channel c as soon as it is
free. The tag is the triggering capture's tag with kind TRIG (3), boundary,
switch and stop cleared, and the edge set to the edge that is to be
captured. Epoch, gate index, stream bit, tick and tick_channel
stay those of the triggering capture, so an arm triggered after a switch by
a capture of the old epoch still belongs to the old epoch. We clear the
switch flag because a second record carrying it would emit a second marker.
A record whose tag kind is TRIG is never a boundary or a switch, and only the
mode that asked for it uses it.

=========================  ==============================  ===================================
Mode                       Triggering record               Channel armed, edge
=========================  ==============================  ===================================
time interval (A)          early B stamp                   B, the B stamp's edge
pulse width                tick stamp, then f              the channel itself, E' then E
gated totalize, partner    tick stamp of the partner P     the channel itself, its own edge
=========================  ==============================  ===================================

In time interval and pulse width a channel sends at most one trigger per
record of the channel it arms, in cycle r + 10 for a record whose response
came in cycle r. A deferred tick arm cannot see a trigger coming and may
take the channel in the trigger's own cycle, and the record of the arm
before it can then send the next trigger while the first still waits. For
example, B of a time interval pair with a silent A re-arms after every
stamp, so each of B's ticks starts a chain of re-arms, and B's deferred tick
arms go out between the links. kt_timebase therefore holds the waiting
triggers of a channel and arms them oldest first. A tick arm goes out only
while no trigger waits, so at most two triggers of a channel wait at once,
or three when FE_LATENCY is below 2 and responses can come 4 cycles apart.
Gate-by-partner totalize waits for each trigger's answer instead, and sends
none once the counted channel has switched in kt_timebase (see Gated
totalize).

Paired channels
---------------

In ratio and time interval, the channel in that mode is A and its partner is
B. B is armed on A's ticks (B's arm source is the partner), so B's tick
records carry A's gate indices, boundaries and switches. A's sequencer runs
the gate rules on A's records for the result and follows B's records as
well. B's own sequencer treats B's records in B's own mode, as for any
channel.

Reciprocal frequency (mode 0)
-----------------------------

A gate of two or more stamps gives a job of kind RECIP to kt_fin with
delta_count = n_close - n_open, delta_time = ts_close - ts_open and open_ts =
ts_open. A gate of one stamp gives a PASS job flagged no-data.

Regression frequency (mode 1)
-----------------------------

Every stamp of the gate is a sample. The gate rules decide when gates open
and close, and each record that moves a gate gives one sample to kt_lsq on
``lsq_valid[c]`` (x = n_i - n_0 and t = ts_i - ts_0 against the gate's
opening stamp, modulo 2^LSQ_X_W and 2^LSQ_T_W):

=======================================  =====  =====  =====  =================
Record                                   add    close  open   x, t
=======================================  =====  =====  =====  =================
stamp that opens a gate (none open)      0      0      1      0, 0
stamp that joins the open gate           1      0      0      from the opening
boundary stamp, switch stamp (same       1      1      1      from the opening
edge)
switch stamp with an edge change         0      1      1      0, 0
empty boundary or switch record, or      0      1      0      0, 0
stop token, gate open
=======================================  =====  =====  =====  =================

Any other empty record sends no sample, and the gate it flags missed keeps
its sums.

``lsq_meta[c]`` is meaningful with close. It holds the closing gate's job
fields exactly as reciprocal mode would give them (flags, samples,
delta_count, delta_time, open_ts, epoch, gate, F, NOM, reserved), with kind
LSQ for a gate of two or more stamps and PASS for a no-data gate. Regression
gates send nothing on ``job_valid``. A channel's samples are at least
REARM_MIN = 4 cycles apart (the macro's re-arm spacing), except that the close of a stop token can follow the
previous sample in the next cycle.

Ratio A/B (mode 2)
------------------

B's own sequencer closes B's gates by the gate rules, whatever B's mode, and
offers each closed gate (epoch, gate index, dn, dt, stamps and flags) to A's
sequencer. Every record of B that is not a TRIG record also gives B's
*position*, the epoch and gate index of the record's tag. A switch or stop
record carries B's new epoch and every other one B's loaded epoch. A gate of
B closes on the record that moves the position past it, so once B's position
is past a gate (a newer epoch, or the same epoch and a higher gate index),
that gate has been offered or never closes.

B's records carry the tick numbers of A's schedule (Tick fields), and A's
sequencer uses them to tell B's gate of A's gate from a later gate with the
same epoch and index. Such a gate comes when A switches and the commit moves
B to another channel's schedule, because B then follows A's new schedule
under its old epoch, with A's new gate indices from 0, until its own switch
(Switches of paired channels). A's job notes its *closing tick*, that of the
record that closed A's gate, when that record is a stamp or empty record of
A's own schedule. With every B gate it keeps, A's sequencer notes the tick
of B's record just before the record that closed the gate, which is B's
latest record of any kind before it that is not a TRIG record. The kept gate
pairs with the job only when that tick is of A's schedule and before the
closing tick, and otherwise it is newer than the job. A job without a
closing tick pairs by epoch and index alone, and so does a gate whose noted
record was a token or came before A's sequencer kept B's gates. B's position
is also past the job's gate once B's latest record of the job's epoch that
is not a switch carries a tick of A's schedule at or after the closing tick.
Ticks are compared by the sign of their difference modulo 2^TICK_W. This
holds for any gate length, because the two ticks compared always lie near
each other, far less than 2^(TICK_W-1) apart.

B has left A's schedule, within an epoch in which its records carried A's
ticks, after a record of that epoch with a tick of another channel's
schedule, or after a boundary record that is not a switch and whose gate
index is not above B's position (unless B's latest position came from a
token). A token is a switch without a boundary, as at a start. From such a
record on, B's position is past every gate of the epoch and no later B gate
of the epoch is kept, so that the gates of A's new schedule do not push B's
gate of A's last gate out of the two kept gates (below) while A's switch
stamp is late.

For example, A's ratio gate 1 spans ticks 11 to 21 and closes on A's switch
stamp of tick 21. B is silent over that gate, and B's deferred arm merges
ticks 4 to 32 into one record of A's new gate 1, whose index is above B's
position. That record carries tick 32, so A's job 1 leaves on it without B,
flagged no-signal and no-data, and the gate that the record opens, which
spans ticks 32 to 41, is never taken although it is numbered 1 as well.

A's sequencer keeps the closed gates and the latest position of one channel:
the partner of the job that waits for B (below) while there is one, otherwise
the partner that A's loaded settings name while A's loaded mode is ratio, and
otherwise none. It is the channel as it stands after A's record of the cycle
(Requests that meet). Whenever that channel changes or there is none, the
gates and the position kept so far are dropped. So A takes no gate of the
channel it followed before. A stopped channel loads as reciprocal whatever
its mode setting, so once the job of A's stop has left, nothing is kept, and
A starts again with no B gate or position of an earlier epoch, however far
EPOCH has moved in between. A new partner's gates are kept only from A's
switch record on and once A's last job of the old partner has left, and A's
gate whose B gate closed earlier leaves without B.

A's sequencer keeps the two most recent B gates that no A gate has used. A
third B gate is kept one cycle more: the oldest is dropped in the cycle after
the third arrived, unless the waiting job takes it in that cycle, so a job
whose gate closes in the cycle in which the third B gate arrives is compared
with the oldest first. A job whose gate closes one cycle later or after is
compared only with the two that remain.

So when B closes two more gates before A's record that closes gate N
arrives, B's gate N is dropped, and A's job N leaves without B although B's
gate closed clean. This happens when A's arm waits for an edge across B's
boundaries, when B's stop token pops before A's, and when B switches first
onto a faster schedule. A deeper list would not remove the limit, because how
far B runs ahead of A is bounded only by A's TIMEOUT, or by the ratio of the
two schedules once B has switched.

When A's gate closes, its job waits for the B gate of the same epoch and gate
index, and then carries B's dn and dt as ``kt_ratio_ops_t``, the flags of
both gates ORed, and A's samples. Epochs and gate indices are compared by the
sign of their wrapped difference. While A's job waits, kept B gates of an
older epoch, or of the same epoch and a lower gate index, are dropped, one
per cycle. The waiting job leaves without B, flagged no-signal and no-data
with B's operands zero, when the oldest kept B gate is newer than the job's,
when no B gate is kept and B's position is past the job's gate, or when A
closes its next gate (in any mode) first. A ratio job has kind RECIP when
both gates hold two or more stamps, and kind PASS flagged no-data otherwise.
A PASS job carries delta_count and delta_time zero.

Every ratio job therefore leaves once B's gate of its epoch and index can no
longer come. The job leaves at most four cycles after the later of its own
closing record and the record of B that moves the position past it. B is
armed on A's ticks and a commit names the pair together, so that record of B
is B's record of the tick that ends A's gate, or B's switch or stop record
of the commit that switches or stops A. When that commit moves B to another
channel's schedule, it can also be B's first record at or after the job's
closing tick, or the record with which B leaves A's schedule (above). It
comes once B's arm of that tick or B's switch arm has been answered, or as
B's stop token right behind B's outstanding arm. Such an arm can wait behind
one outstanding arm, which B's TIMEOUT ends, and one calibration arm, and
B's TIMEOUT ends its own wait too. When the commit stops A and moves B
(Switches of paired channels), B's gate stays open across the move, so A's
partial job takes no B gate and leaves on B's first record on its new
schedule, up to one tick of that schedule and B's TIMEOUT after the stop.
When B's new partner starts with the commit instead, B joins it in w + 3,
and its switch stamp closes B's gate, flagged short, for A's partial job to
take. For example, with A and B stopped by one
commit, A's partial job leaves when B's stop token has arrived, whichever of
the two stop tokens comes first and whether or not B's last gate matched,
and its reservation comes back when the result leaves kt_fin.

A new partner's gate that closes while A's last job of the old partner still
waits is not kept (above). A's job of that gate leaves at most four cycles
after the later of its own closing record and the new partner's first record
other than a TRIG record after the old job has left. That record belongs to a
later tick of A's schedule, so this job can leave up to one tick of A, plus
the wait of that tick's arm, later than the bound above allows. The old job
leaves at the latest when A closes the new job's gate. For example, when the
old partner is silent, its switch record comes only when its switch arm times
out, and the new partner's gate 0 has often closed by then.

For example, when B's input stops, B's first timed-out arm flags B's gate
missed, and B's boundary arm times out and closes it flagged no-signal. The ratio result of that gate is flagged no-signal
and carries B's dn and dt up to B's last stamp, and the next A gate, which B
opens late with a gap, gets the gap flag.

Time interval A to B (mode 3)
-----------------------------

A and B are both armed on A's tick, B being the channel named by A's active
partner setting. When that setting names A itself, A has no B. Each stamp of A from a tick arm starts a measurement with
the threshold ts_A + H * 2^16, where H is the HOLDOFF setting loaded with A's
stamp, and a new one replaces a measurement that is still waiting. Any other
record of A (empty or token) ends the waiting measurement, except an empty
TRIG record of another epoch (Measurement sequencing), and so does a switch
out of time interval. The measurement pairs with the first B stamp of
its own tick and epoch that is at or past the threshold (by the sign of the
wrapped difference), and the interval is ts_B - ts_A. Earlier B stamps of
that tick re-arm B through ``trig_valid[B]`` with the B stamp's tag, so B
keeps capturing until it passes the threshold or A's next record ends the
measurement.

B's ticks. A's sequencer keeps L, the tick number of A's latest tick record
(a stamp or empty record of A whose tag kind is not TRIG, taken in every
mode), with that record's tick_channel. A token of A leaves L unchanged.
Every record of B, tick or TRIG alike, is classed against L as it stands
after A's record of the same cycle, by the sign of tick - L modulo
2^TICK_W. While L's tick_channel is not A (A followed another channel's
schedule before its switch, or has had no tick record since reset), every
tick of A's schedule counts as after L:

=========  ===================================================================================
Class      Record of B
=========  ===================================================================================
current    epoch equal to A's loaded epoch, tick_channel A and tick equal to L
ahead      tick_channel A and tick after L, with an epoch equal to A's loaded epoch while A's
           loaded mode is time interval and B is the partner of A's loaded settings, or equal
           to A's active epoch, when that is newer, while A's active mode is time interval (B
           switched first)
other      every other record: an older tick, another tick_channel, an epoch that is neither
           A's loaded nor A's active epoch, A's loaded epoch while A's loaded mode is not time
           interval, A's loaded epoch with a tick after L from a B that is not the partner of
           A's loaded settings, or A's active epoch while A's active mode is not time interval
=========  ===================================================================================

A's active epoch is the epoch of the commit that last switched A in kt_timebase. For
example, a follower that moved onto A's schedule under an older commit (Switches of paired
channels) can carry an epoch newer than A's loaded one that is still not A's active epoch,
and its records are of class other.

A's active mode is A's active copy in the cycle A's sequencer takes the
record, a disabled A counting as not time interval. It changes at A's switch
in kt_timebase, before A's switch stamp reaches kt_seq, so it is the mode of
A's new epoch, while A's loaded mode is still the old one. A stamp of B then
acts as follows. A measurement can only wait while A's loaded mode, after
A's record of the cycle, is time interval:

=======================  ======================================  ============================
Stamp of B               A measurement waits                     No measurement waits
=======================  ======================================  ============================
current, at or past the  pairs                                   nothing
threshold
current, before it       re-arms B                               nothing
ahead                    re-arms B, and at or past the           re-arms B
                         threshold also ends the measurement
                         as ambiguous
other                    at or past the threshold, ends the      nothing
                         measurement as ambiguous
=======================  ======================================  ============================

An ahead stamp is B's capture of a tick of A whose A stamp has not reached
kt_seq yet, so it lies before that stamp. Its re-arm carries the ahead tick,
and the answer is ahead again until A's stamp of that tick arrives and makes
it current. A stamp that is not current never pairs. When it is at or past
the threshold it may be B's first edge after the threshold, and the next B
capture would then pair with a later edge, so the measurement ends as
ambiguous.

Skipped edges. A pairing stamp of a TRIG record, or of a tick arm with late
set, went out after B's previous capture rather than on its tick, so edges
can lie between the threshold and it. Such a stamp makes the measurement
ambiguous when its event count is more than one above that of B's previous
stamp (of any class and epoch), or when that previous stamp captured the
other edge (after a commit that changed B's edge), because counts of the two
edges do not tell a skipped edge apart. B's previous stamp is the latest
stamp of that channel, whatever its role was then, so it can also be one
taken before the pairing, on its own schedule, in another mode or as the B
of another time interval channel. A channel without a stamp since reset has
no previous stamp, and such a first stamp makes the measurement ambiguous
when it is checked. Nothing earlier tells how many edges came before it,
because the macros' event counters are not reset with the block, and the
records before the first stamp carry either {COUNT_TOP_PRESET, 0} or the
count of a calibration response, which the sequencer cannot tell apart. A
tick stamp with late clear went out in its tick's cycle, before A's stamp of
that tick, and is not checked.

An empty record of B of class current ends the waiting measurement without
counting it, and other empty records of B change nothing. An ambiguous
measurement is counted and left out of the gate's intervals. Records of B
never change L, and a re-arm is known only by the tick in its tag, so A's
sequencer keeps no list of outstanding re-arms.

B is the channel named by A's active settings, which change in A's switch
cycle. When a switch of A moves the pair to another partner, the old
partner's records are no longer B's from that cycle on, with one exception
for the measurement still waiting. A stop of A whose new settings name
another partner counts as such a switch, and its stop token as A's switch
record. Until A's switch stamp reaches kt_seq, a
record of the old partner (the partner of A's loaded settings) of class
current is still a record of B for that measurement (design review R7-3). A
stamp at or past the threshold pairs as usual. A stamp before the threshold
ends the measurement as ambiguous, because the old partner is no longer
re-armed from A, and an empty record ends it uncounted as under the rule
above. The skipped-edge check of such a stamp compares it with the old
partner's own previous stamp. Every other record of the old partner is not seen, and no record of
it sends a trigger, so kt_timebase never holds a trigger of A for a channel
that is no longer A's partner. In the same window the new partner's records
leave the waiting measurement alone, because its edges say nothing about
the old partner's: an ahead record of the new partner re-arms it but ends
nothing, and its records of class current or other are ignored (they
neither pair, re-arm nor end it, design review R9-2). A record of the new
partner with A's loaded epoch and a tick after L is of class other. The
new partner made it under its own old settings, which may stream, where the
partner of A's loaded settings never does, and a re-arm with its tag would
go out after the new partner's switch (design review R12-1). When a record of each
comes in the same cycle, the old partner's is taken first. The window ends
with A's switch record, stamp or empty.

Epochs. A stamp of B pairs only with a measurement of its own epoch, so no
interval mixes two epochs. When a commit keeps the pair while B's re-arm is
outstanding, B's switch arm waits behind the re-arm, goes out late and
carries A's switch tick. The re-arm's stamp keeps the old epoch and is of
class other. When it comes after A's switch stamp and is at or past the
threshold, the switch stamp's measurement ends as ambiguous, because B's
switch stamp can no longer be the first B edge after the threshold.
Otherwise it is ignored, and B's switch stamp is checked by its event count
like any late stamp.

TICK_W. The sign of tick - L is exact while the two are less than 2^27
apart, and it is only taken while L's tick_channel is A. A tick arm's record
reaches kt_seq at most TIMEOUT + FE_LATENCY + 11 cycles after the arm, and
A's next arm goes out at most TIMEOUT + FE_LATENCY + 3 cycles after the one
before it or on the next tick, so L can stay behind A's tick count for about
2 * (TIMEOUT + FE_LATENCY) + S cycles. A tick record of B carries the count
of its arm's cycle and is at most that far ahead of L. A trigger is sent
only for a current or ahead tick, so its tick is at least L when it is sent.
Its arm then waits for up to two other arms of B, or three when FE_LATENCY
is below 2 (Triggered arms), each of which frees B within TIMEOUT +
FE_LATENCY + 3 cycles, and its own record comes within TIMEOUT +
FE_LATENCY + 11 cycles of its arm. By then L can have passed the re-arm's
tick by the ticks of six TIMEOUTs (two of A and four of B). RANGE keeps S
at or above 96 and SPAN keeps TIMEOUT below 960,000,000, so a record of B is
at most 2.1 * 10^7 ticks ahead of L and at most 6.1 * 10^7 ticks behind it,
both below 2^27 (1.34 * 10^8).

The first example has B pausing over three ticks of A (S = 960 and B at
100 kHz, so B has one edge per tick while it runs). Records are listed in
the order they reach kt_seq:

===  ==========================================  ===  =========  =====================================
#    Record                                      L    Class      Result
===  ==========================================  ===  =========  =====================================
1    A stamp, tick 41                            41              measurement 41 waits
2    B stamp, tick 41, past the threshold        41   current    pairs, late clear so not checked
3    A stamp, tick 42                            42              measurement 42 waits, B's arm of
                                                                 tick 42 waits for an edge
4    A stamp, tick 43                            43              replaces measurement 42
5    A stamp, tick 44                            44              replaces measurement 43
6    B stamp, tick 42, before the threshold      44   other      ignored
7    B stamp, tick 44, late, count one above #6  44   current    pairs, count checked, used
===  ==========================================  ===  =========  =====================================

B's ticks 43 and 44 merge into one deferred arm, which goes out after the
response of #6 and carries tick 44 with late set. Had #6 been at or past the
threshold of measurement 44, that measurement would have ended at #6 as
ambiguous.

The second example has a commit that moves A (channel 0) from partner 1 to
partner 2 at A's tick 80, with epoch 5 before it and epoch 6 after it,
while channel 1 has a re-arm of tick 79 outstanding. Records 1 and 2 reach
kt_seq before A's switch cycle, the others after it:

===  ==========================================  ===  =========  =====================================
#    Record                                      L    Class      Result
===  ==========================================  ===  =========  =====================================
1    A stamp, tick 79, epoch 5                   79              measurement 79 waits
2    channel 1 TRIG stamp, tick 79, epoch 5,     79   current    re-arms channel 1 (tick 79)
     before the threshold
3    channel 2 switch stamp, tick 80, epoch 6    79   ahead      re-arms channel 2 (tick 80)
4    A switch stamp, tick 80, epoch 6            80              measurement 80 waits
5    channel 2 TRIG stamp, tick 80, epoch 6,     80   current    pairs, count checked
     past the threshold
6    channel 1 TRIG stamp, tick 79, epoch 5                      not a record of B, not seen by A
===  ==========================================  ===  =========  =====================================

Record 3 is ahead because channel 2 switched first and A's active mode is
already time interval, and it leaves measurement 79 waiting, because
channel 2 is not the partner of A's loaded settings. Record 6 comes after
A's switch stamp, so nothing in A's sequencer waits for it. Had it come
between records 3 and 4, past the threshold, it would have been of class
current against A's loaded partner and paired with measurement 79. Before the threshold it would have ended
that measurement as ambiguous, with no re-arm of channel 1.

The measurement belongs to the gate of its A stamp. A's boundary stamp
closes the gate at once, because the last measurement of a gate has either
paired or been replaced by then. Used intervals go to kt_lsq as samples with
x = 0 and t = the interval. The opening stamp of every gate is sent with
open, so kt_lsq's sample 0 is a zero placeholder and its N is one more than
the intervals used. Opens and closes follow the regression table above, with
add = 0 at every A record. An interval reaches kt_lsq five cycles after its
B record, in one sample with any open or close of A in that cycle, and the
add comes first, so it joins the gate that was open when it paired. kt_seq
keeps the count of used intervals (delta_count), the count of ambiguous ones
(samples), and the minimum and maximum interval (delta_time and open_ts) in
``lsq_meta``. A gate that used no interval is flagged no-data and has kind
PASS, and a gate that left one or more out is flagged ambiguous. The uncal
and clamp flags of a time interval result also cover the A and B stamps of
every interval the gate used (design review R4-5).

Pulse width and duty (mode 4)
-----------------------------

Let E be the channel's configured edge and E' the other one. Each tick
stamp (a stamp whose tag kind is not TRIG, the switch stamp included) starts
a measurement with r1 = that stamp and triggers an arm of E'. The trigger's
tag is the stamp's tag with kind TRIG, the boundary, switch and stop flags
cleared, and the edge set to E'. The stamp that answers this trigger (f)
triggers an arm of E with f's tag and the edge set back to E, and the stamp
that answers that second trigger (r2) completes the measurement. With rising
edges counted, the whole periods between the captures are::

    p  = n_r2 - n_r1
    pw = n_f - n_r1       (E rising)
    pw = n_f - n_r1 - 1   (E falling)

and the measurement adds, in units of T/65536::

    sum_width  += p * (ts_f - ts_r1) - pw * (ts_r2 - ts_r1)
    sum_period += ts_r2 - ts_r1
    n          += p

so that sum_width / n is the mean width and sum_width / sum_period the mean
duty, with the skipped periods removed. For example, a 25 % duty input whose
f capture missed one falling edge gives pw = 1 and p = 2, and the products
take the extra period out of the width again. p and pw enter the products
as their low 32 bits and the time differences as 64-bit unsigned values,
and the sums are kept modulo 2^88.

At the largest gate a measurement spans fewer than 2^32 periods and the gate
lasts less than 2^53 units, so every sum stays below 2^85. The sums of
``kt_pulse_ops_t`` are therefore 88 bits wide, sum_width in two's complement
because it can go below zero on a jittered input, and n is 48 bits.

Records are matched to triggers by counting. Every trigger the channel sends
is answered by exactly one record of kind TRIG (a stamp, or an empty record
if the arm times out or a stop disarms it), in the order the triggers were
sent, except that a stop drops a trigger whose arm has not gone out. The
sequencer counts the triggers sent and not yet answered, and a TRIG record
moves the measurement only when it answers the latest trigger. Records that
answer an earlier trigger are ignored. A token or a switch record (stamp or
empty) sets the count to zero.

Only TRIG records of the channel's loaded epoch answer its triggers. A TRIG
record of any other epoch does not change the count, and as a stamp it
neither starts, continues nor completes a measurement. Such a record comes
from B's re-arm of a time interval pair when a commit turns the pair into
mode 0 and pulse width while the re-arm is outstanding (design review R4-4):
the re-arm's stamp would otherwise be taken as the f of the switch stamp's
measurement.

A measurement is abandoned, and adds nothing, when a new tick stamp arrives
before its r2, when an empty record (a tick record, or a TRIG record of the
loaded epoch) or a token
arrives, or when a switch loads a mode other than pulse width. The answer
to its last trigger is then ignored when it comes. Records of other
channels take no part. kt_timebase holds the channel's ticks between a
response and the trigger it causes (Pulse width hold under Cross-channel
arming), so no tick stamp comes between a measurement's r1 and its r2,
and ticks that fall during a measurement merge into one deferred arm. S can
therefore be shorter than the measurement: the next measurement then starts
on the first tick stamp after r2.

A measurement belongs to the gate of r1. The gate rules apply to the tick
stamps as in reciprocal mode, so a boundary stamp closes the gate and starts
the first measurement of the next one, and the gate's last measurement has
either completed or been abandoned by then. The job of a closed gate has
mode 4 and carries ``kt_pulse_ops_t``. It has kind RECIP when n > 0, and
kind PASS flagged no-data with zero operands when n = 0. In this mode the
no-data flag depends only on n, so a gate of one tick stamp that holds a
completed measurement (a stop right after r2) still gives a value.
delta_count, delta_time, samples and open_ts are those of the tick stamps,
as in reciprocal mode.

Every other rule of the gate rules holds as in reciprocal mode: an empty
record not caused by a stop, a TRIG record of the loaded epoch included,
flags the gate missed (and abandons the measurement, above), an empty
boundary record
closes it flagged no-signal, a stop token closes it flagged partial, and a
switch closes it by the rules of the old mode. A switch that changes the edge
closes the old gate on its last tick stamp flagged short and opens the new
one on the switch stamp flagged gap, and the switch stamp starts the first
measurement on the new edge.

The products are formed from 16x16 partial products over eight cycles, each
from eight 8x4 terms whose low and high halves are added in the next two
cycles, and the sums take 88-bit additions in eight 11-bit chunks, so the
last write of a measurement comes 21 cycles after its r2 reaches the
sequencer. A stop token can close the gate in the next cycle, so a closed
gate takes its sums 21 cycles after its closing record, and the sequencer
relies on this rule: an r2 reaches it more than 14 cycles after the record
that closed the previous gate. The trigger loop gives it,
because a triggered record reaches kt_seq at least 12 cycles after the
record that asked for it, a measurement in flight is abandoned by every
record that closes a gate, and an r2 is two triggered records after its
r1. kt_seq asserts the rule.

Gated totalize (mode 5)
-----------------------

With its own schedule as arm source the channel follows reciprocal mode
exactly, and the job of a gate of two or more stamps has kind RECIP and
mode 5.

With the partner P as arm source, the channel C counts its events between
P's tick captures. C still follows P's schedule and takes its ticks, but its
tick stamps take no part in the gates. Each tick stamp of P (a stamp of P
whose tag kind is not TRIG) triggers an arm of C's configured edge, with
P's tag, kind TRIG, the boundary, switch and stop flags cleared and C's
edge. The trigger is sent when C's loaded settings, after C's own record of
the same cycle, are gated totalize with the partner as arm source and P's
stamp carries C's loaded epoch. So when P's switch stamp reaches kt_seq
before C's, no trigger is sent for that tick, and C's gate 0 opens on the
TRIG stamp of P's next tick. C's active settings must also be gated
totalize by P in the cycle that P's stamp reaches kt_seq, so a stamp of P
that comes after C's switch in kt_timebase and before C's switch stamp sends
no trigger (design review R8-8). Its trigger would be of the old epoch, and
when the commit makes C the B of a time interval pair, A's re-arm of C could
then find it still waiting in kt_timebase. A trigger also waits for its
answer: while one is unanswered, P's tick stamps send none, so that
kt_timebase never holds two. This happens only when C's arm waits for its edge longer than S. The
answer is a record of C of kind TRIG (stamp or empty) that carries C's
loaded epoch. Every switch record of C (switch stamp, timed-out switch arm
or token) clears the unanswered trigger, whatever it was, because a trigger
of the old epoch that is still out is no longer waited for. Every TRIG stamp
of C that carries C's loaded epoch is a boundary: it closes the open gate
on itself and opens the next one, or opens a gate when none is open. A TRIG
stamp of any other epoch is ignored and answers nothing. So C gets one gate
per tick of P, and the gate index of a result is P's gate index at the
opening tick. A gate of two or more stamps gives a RECIP job of mode 5 with
dn and dt between its TRIG stamps.

A TRIG record of an older epoch reaches C after its switch when a commit
turns a time interval pair (A = P, B = C) into mode 0 on P and
gate-by-partner totalize on C while A's re-arm of B is still to come: the
re-arm goes out after C's switch arm and answers after C's switch stamp
(design review R5-3). That record is neither a boundary nor the answer to
C's first trigger of the new epoch. Its empty record is still a no-signal
event, as below.

A tick of P that sends no trigger would leave C's gate open across two or
more intervals of P. So a tick record of P of C's loaded epoch that sends
no trigger, while C's loaded and active settings are gated totalize by P,
closes C's open gate on its last stamp flagged no-signal, and the next TRIG
stamp opens a gate flagged gap (design review R4-7). Such a tick record is a
stamp of P while C's trigger is unanswered, or an empty record of P that a
stop did not cause. It is taken after C's own record of the same cycle, and
it does not set NO_SIGNAL[c], which only C's own timeouts set. When no gate
is open it changes nothing. For example, when P's tick arm times out, C's
gate that opened on the previous tick closes flagged no-signal and no-data,
and C's next gate opens on the TRIG stamp of P's next tick, flagged gap.

Empty records of C, tick or TRIG, are no-signal events as in every mode.
An empty TRIG record of C's loaded epoch stands for a boundary and closes
C's open gate on its last stamp flagged no-signal, so that no gate spans two
intervals of P, and an empty tick record of C only flags the open gate
missed. A
stop token closes the gate flagged partial. A switch stamp of C
closes the open gate on its last TRIG stamp flagged short, because the TRIG
stamp that would have closed it belongs to the new epoch. A switch that
loads gate-by-partner totalize opens no gate on the switch stamp: it closes
the old gate by the old mode's rules, and gate 0 of the new epoch opens on
the first TRIG stamp of the new epoch. In both cases that first gate is
flagged gap when a gate was open at the switch, because the events between
the old gate's last stamp and the new gate's first are in neither. A
channel that starts from stopped opens gate 0 without the flag.

A channel in pulse width mode or in gate-by-partner totalize triggers its
own arms, so it must not also be the partner B of a time interval channel,
whose sequencer re-arms B, nor of a ratio channel, which takes one B gate
per gate index. Commit validation refuses both with PAIRING. It also refuses
gate-by-partner totalize when the partner's S is below 960, because the
counted channel closes a gate on every tick of the partner and shorter gates
would send kt_fin more jobs than its budget holds.

Raw streaming (mode 6)
----------------------

Gates are kept by the gate rules, so that a ratio partner can use them, but
no job and no sample is made. Every switch gives a release, and an empty
record not caused by a stop still sets NO_SIGNAL[c].

Result flags
------------

===  ===========  ===========================================================================
Bit  Name         Set when
===  ===========  ===========================================================================
0    partial      the gate was closed by a stop
1    no-signal    the gate was closed by a timed-out boundary or switch arm, or in
                  gate-by-partner totalize by a tick of the partner that sent no trigger
2    no-data      the gate holds fewer than two stamps (in time interval, it used no
                  interval, and in pulse width, n = 0); values are zero
3    short        the gate was closed on its last stamp before its boundary (edge change,
                  or a switch of gate-by-partner totalize), or on the switch stamp of a
                  switch onto the schedule of a partner that the channel did not follow
                  before, of a switch off the partner's schedule in the partner's stop
                  cycle, or of a switch off the partner's schedule in a cycle that is not a
                  boundary tick of that schedule (when the partner joins a third channel).
                  A switch off the partner's schedule on one of its boundary ticks, other
                  than in the partner's stop cycle, leaves the flag clear
4    gap          the gate opened after a gap (after a gate closed by no-signal or flagged
                  missed, a no-signal event with no gate open, an edge change, or a switch
                  into or out of gate-by-partner totalize)
5    uncal        the opening or closing stamp was uncalibrated, or in time interval a
                  stamp of a used interval
6    clamp        the opening or closing stamp was clamped or overrange, or in time
                  interval a stamp of a used interval
7    spacing      a stamp after the opening one, up to the closing one, carried spacing
8    ambiguous    time interval only: measurements were left out as ambiguous
9    saturated    the fixed-point deviation saturated
10   missed       a no-signal event of the channel came while the gate was open, and the
                  gate stayed open (a missing sample, not a shorter gate)
===  ===========  ===========================================================================

Result record
-------------

A gate result is 64 bytes, 16 little-endian 32-bit words, the same in the
result window and (once kt_dma is built) in the result ring.

=====  ================  ======================================================================
Word   Field             Meaning
=====  ================  ======================================================================
0      header            bits 3:0 type (1 gate result, 2 statistics), bits 5:4 channel,
                         bits 10:8 mode, bits 31:16 flags; other bits 0
1      epoch             epoch of the gate
2      gate              gate index
3      samples           stamps in the gate, opening and closing stamps included
4, 5   value0            binary64, low word first (mode table below)
6, 7   value1            binary64
8, 9   deviation         signed 64-bit, 48 fraction bits
10,11  delta_count       n_close - n_open mod 2^48, zero-extended
12,13  delta_time        ts_close - ts_open mod 2^64, in T/65536
14,15  open_ts           timestamp of the opening stamp
=====  ================  ======================================================================

Mode results
------------

Let dn be delta_count, dt delta_time, F the gate's FTB_ACTIVE and NOM the
nominal setting (Hz times 2^16), all taken from the job. Every value is an
exact rational, or the square root of one, rounded once: binary64 values are
rounded to nearest with ties to even, and the deviation is rounded to the
nearest integer with ties to even and then saturated to the signed 64-bit
range (setting *saturated*). Powers of two in a formula are part of the exact
value, so a factor such as 2^-16 never adds a rounding.

kt_fin picks the formula from the job's kind and mode:

====  =============  ======================  ==============================================
Kind  Source         Modes                   Operands (low bits of the job's operands)
====  =============  ======================  ==============================================
0     kt_seq         any                     none, pass-through
1     kt_seq         0, 2, 4, 5              none (modes 0, 5), kt_ratio_ops_t (mode 2),
                                             kt_pulse_ops_t (mode 4)
2     kt_lsq         1, 3                    kt_lsq_sums_t
3     kt_stats       any                     kt_stats_ops_t
====  =============  ======================  ==============================================

A pass-through job, and a job of any kind flagged *no-data*, gives zero for
value0, value1 and deviation. Every other field of a gate result is copied
from the job unless a mode below says otherwise: header (type 1, channel,
mode, flags), epoch, gate, samples, delta_count, delta_time and open_ts.

Frequency-like modes
~~~~~~~~~~~~~~~~~~~~

Modes 0, 1 and 2 give a measured value f = X / Y with integers X, Y >= 0 and
report

* value0 = X / Y;
* value1 = Y / X;
* deviation = X * 2^64 / (NOM * Y) - 2^48, which is (f - f_nom) / f_nom in
  units of 2^-48 with f_nom = NOM / 2^16.

==================  =======================  ===================  ==========================
Mode                X                        Y                    Unit of value0, value1
==================  =======================  ===================  ==========================
0 reciprocal        dn * F * 2^16            dt                   Hz, s
1 regression        F * 2^16 * Dxx           Dxt                  Hz, s
2 ratio A/B         dn_A * dt_B              dn_B * dt_A          ratio, inverse ratio
==================  =======================  ===================  ==========================

For the ratio, dn_A and dt_A are the job's delta_count and delta_time, and
dn_B and dt_B come from kt_ratio_ops_t (delta_count_b, delta_time_b). NOM /
2^16 is then the nominal ratio.

For regression (mode 1), every stamp of the gate is a sample, with
x = n_i - n_0 and t = ts_i - ts_0 taken from the gate's first stamp. From the
exact sums N, Sx, St, Sxx, Sxt, Stt of kt_lsq_sums_t, Dxx = N Sxx - Sx^2,
Dxt = N Sxt - Sx St and Dtt = N Stt - St^2. Written out, value0 =
F * 2^16 * Dxx / Dxt, value1 = Dxt / (F * 2^16 * Dxx), and the deviation is
(F * 2^32 * Dxx - NOM * Dxt) * 2^48 / (NOM * Dxt). The delta_time field
carries the RMS residual in units of T/65536 as binary64 bits instead of a
time difference:

    residual = sqrt((Dtt * Dxx - Dxt^2) / (N^2 * Dxx))

delta_count stays the job's dn. For an exact line the residual is +0.0.

Other gate modes
~~~~~~~~~~~~~~~~

These modes report a deviation of 0.

Time interval A to B (mode 3). kt_lsq sums the intervals d = ts_B - ts_A
(in T/65536) that were used as samples with x = 0 and t = d, after the zero
placeholder sample of the gate's opening stamp. So M = N - 1 intervals were
used, St is their sum and Stt the sum of their squares, and Sx, Sxx and Sxt
are zero. Then

* value0 = St / (M * F * 2^16), the mean interval in seconds;
* value1 = sqrt((M Stt - St^2) / (M (M - 1) F^2 2^32)), the sample standard
  deviation (divisor M - 1) in seconds, which is +0.0 for M = 1;
* delta_count, samples, delta_time and open_ts are copied from the job (used
  and ambiguous interval counts, minimum and maximum interval).

Pulse width and duty (mode 4). The job carries kt_pulse_ops_t: n whole input
periods, and sum_width (signed) and sum_period in T/65536, as kt_seq forms
them. Then value0 = sum_width / (n * F * 2^16), the mean width in seconds,
and value1 = sum_width / sum_period, the mean duty. Both take the sign of
sum_width.

Gated totalize (mode 5). value0 = dn as binary64 (always exact) and value1 =
dt / (F * 2^16) in seconds.

Raw streaming (mode 6) produces no results, only stream records.

Zero operands
~~~~~~~~~~~~~

A binary64 quotient n / d, or a root sqrt(n / d), is +0.0 when n = 0, and
an infinity with the sign of n when n is not 0 and d = 0. The deviation is
-2^48 (f = 0, that is -100 %) when X = 0, and saturates high (2^63 - 1,
flagged saturated) when X > 0 and Y = 0. In reciprocal mode dn = 0 therefore gives value0 = +0.0, value1 =
+Inf and deviation -2^48. kt_seq never sends a reciprocal job with dt = 0,
and NOM is never 0.

Statistics results
~~~~~~~~~~~~~~~~~~

A statistics job (kind 3) carries kt_stats_ops_t: the number of gates k in
the block, Sv = the sum of v (signed, two's complement in 80 bits), Svv = the
sum of v^2, Sdd = the sum of (v_i+1 - v_i)^2 over the k - 1 adjacent pairs,
and the minimum and maximum v (signed 64-bit). A block of fewer than two
gates comes flagged no-data with zero operands, and its record carries zero
values, minimum and maximum. The record has the same 16 words as a gate
result:

=====  ================  ======================================================================
Word   Field             Meaning
=====  ================  ======================================================================
0      header            type 2, channel, mode and flags from the job
1      epoch             from the job
2      gate              from the job
3      samples           from the job (k, the gates in the block)
4, 5   value0            mean, Sv / k, binary64 with its sign
6, 7   value1            standard deviation, sqrt((k Svv - Sv^2) / (k (k - 1))), binary64
8, 9   deviation         Allan deviation, sqrt(Sdd / (2 (k - 1))), binary64 bits
10,11  delta_count       minimum v, signed 64-bit
12,13  delta_time        maximum v, signed 64-bit
14,15  open_ts           from the job
=====  ================  ======================================================================

Mean, standard deviation and Allan deviation are in the units of v, so for a
frequency block they are fractions in units of 2^-48. The standard deviation
uses the divisor k - 1, and the Allan deviation is the non-overlapping one at
the gate time. Each result comes with result_block, the job's block field,
for kt_stats.

Regression sums
---------------

kt_lsq keeps the exact sums N, Sx, St, Sxx, Sxt and Stt of the open regression
gate of every channel. kt_seq hands it one sample per stamp on
``lsq_valid[c]``, with x and t offset from the gate's first stamp. A sample
carries up to three actions, which are carried out in this order:

=======  =====================================================================
Action   Effect on the channel's sums
=======  =====================================================================
add      N += 1, Sx += x, St += t, Sxx += x^2, Sxt += x t, Stt += t^2
close    the sums, after the add, leave as one job for kt_fin
open     the sums restart with this stamp as sample 0: N = 1, every other sum 0
=======  =====================================================================

A boundary stamp carries all three, so it is the last sample of one gate and
the first of the next, and gates follow one another without dead time. A stop
or an empty boundary record closes without an add, and an edge change closes
and opens without one. Every sample must carry at least one action, and a channel
can add or close only after an open. Assertions check both. Time interval
mode uses the same unit with x = 0 and t the measured interval, so its job
carries N, St and Stt.

At the largest gate (1,000 s at 400 MHz events, 2^30 samples, so at most
2^30 + 1 stamps), x is below 4 * 10^11 < 2^39 and t below
1000 * 96 * 10^6 * 2^16 < 2^53. The sums therefore need N: 31 bits,
Sx: 39 + 30 = 69, St: 53 + 30 = 83, Sxx: 78 + 30 = 108, Sxt: 92 + 30 = 122
and Stt: 106 + 30 = 136 bits, and these are the widths of the accumulators.

The job is a ``kt_fin_job_t`` whose meta is the closing sample's
``lsq_meta`` as kt_seq gave it (kind LSQ, or PASS for a no-data gate, and its
reserved mark), and whose operands hold ``kt_lsq_sums_t`` in the low bits:

==========  ========  =====
Field       Bits      Width
==========  ========  =====
n           30:0      31
sx          99:31     69
st          182:100   83
sxx         290:183   108
sxt         412:291   122
stt         548:413   136
(zero)      575:549   27
==========  ========  =====

The four channels share one engine. Each sample waits in its channel's queue
of eight entries, and a round-robin arbiter starts one sample at a time. Three
16x16 multipliers form x^2, x t and t^2 from 16-bit limbs, one partial
product per cycle, and the accumulators then add 32 bits per cycle with a
registered carry while the multipliers already work on the next sample. Each
partial product is formed as four 8x8 quarters, which are registered and
added in the next cycle to meet the clock. A sample with an add occupies the
multipliers for 19 cycles, so the unit takes 5.05 M samples/s against the
4 M samples/s of four channels at S = 96 cycles.

A queue entry holds only the sample (add, close, open, x and t). The
``lsq_meta`` of a closing sample is written once, into one of four slots of
its channel, and read when the job is staged. Four are enough because a
channel has at most four closes in kt_lsq at once. Apart from a stop, a
regression or time interval channel closes at most three gates in any 960
cycles (the four-close burst of Measurement sequencing is that of gated
totalize, whose jobs come from kt_seq), even when its closes
bunch after an arm waited for its edge (Measurement sequencing), and a close
leaves kt_lsq within 759 cycles (below), so the closes still in kt_lsq and
those of a bunch are three at most. The fourth is a stop token's close,
which can follow the last of them in the next cycle. ROOM refuses the
channel's next commit until the stop's reserved job has left kt_fin, so no
fifth close comes while they wait. For example, boundary samples with add,
close and open in cycles t, t + 4 and t + 8 and a stop token's close in
t + 9 leave four jobs in that order, the last flagged partial and no-data
with the sums of the one-stamp gate. An assertion checks that every close
finds a free slot.

Gate order across the two job sources (Measurement sequencing) holds a close
back while kt_seq owes an older job of its channel. When the sample at the
head of channel c's queue has a close, ``seq_pending[c]`` is set and
``seq_pending_epoch[c]`` is older than the epoch in that close's
``lsq_meta`` (by the sign of the wrapped difference), the arbiter passes
over channel c and serves the others. A close of the same or an older epoch
than the pending one is not held. The samples of c behind the held close
wait in c's queue, and those ahead of it are served as usual, so only
channel c is delayed. Let h be the first cycle in which the inputs no longer
hold the close. The arbiter can take it in h, so an otherwise idle unit
raises the job's valid in h + 27, or h + 4 when the close has no add. kt_seq
ends the hold within 200 cycles of the held sample's valid (one pass of its
staging register over the 20 jobs that its queues can hold, 10 cycles each),
and an assertion checks that no close waits at the head of its queue for
more than 200 cycles.

The queue cannot overflow while each channel sends at most 4 + floor(W / 80)
samples in any window of W cycles. That covers one stamp per 96 cycles with
late arms and a stop token, and in time interval mode the boundary samples
on top of one interval per tick. The arbiter serves a waiting channel that
is not held at least once every 76 cycles, whatever the other channels do,
so without a hold at most four samples of a channel wait. A hold of 200
cycles leaves at most seven samples of the held channel waiting, because
4 + floor(W / 80) - floor((W - 200) / 76) peaks at 7 (for W = 883). Note
that the bound is not derived for a time interval channel whose arm waited
across boundaries: its three boundary stamps of the burst bring their
intervals with them, which can make five or six samples within about 30
cycles, more than four in any window under 80 cycles (design review R9-6).
The queue of eight still holds them, and top test review_interval_burst
measures such bursts beside three busy regression channels. At the
full input bound the engine has only 5 % to spare for one channel, so the
backlog drains slowly, and it is back within four samples 3,924 cycles after
the hold began. Holds of 200 cycles at most once in any 4,800 cycles keep
the queue within seven entries at the full input bound. A channel that
switches out of ratio mode and back every second gate can meet a hold every
1,920 cycles, and that keeps it within six entries at one sample per 96
cycles with a boundary sample per 960 on top. Holds that often at the full
input bound are not covered. An assertion guards every queue.

A job leaves 27 cycles after the valid of its closing sample when the unit
is otherwise idle, or 4 cycles when that sample adds nothing. It leaves at
most 331 cycles after it (sixteen 19-cycle slots of waiting, then 27 cycles)
unless its channel met a hold of its own in the 4,800 cycles before, and a
hold of one channel never delays another. A job of a channel that met a hold
leaves at most 759 cycles after its closing sample (200 cycles of hold, then
up to seven samples of its own ahead at 76 cycles each, then 27 cycles). The
unit testbench checks the idle figures with and without holds, the bound of
331 cycles for every channel that met no hold, also while another channel is
held, and the bound of 759 cycles (``make test TESTS=kt_lsq``). Jobs of one
channel leave in the order of their closing samples. A reset abandons every
open gate and every queued sample. Note that a job that carries a
reservation therefore enters kt_fin 4 to 759 cycles after its closing
sample, and the reservation comes back when its result leaves kt_fin (see
kt_fin reservations).

``kt_lsq`` has one parameter, ``OPEN_SUMS``, which is a test hook. It holds
the sums that an open loads, and a product keeps the default (N = 1, every
other sum 0). The unit testbench sets it close to the top of every width, so
that gates of a few samples at the largest x and t end with every sum at its
all-ones value.

Job hand-over and store
-----------------------

kt_seq, kt_lsq and kt_stats each hand their jobs to kt_fin through one
register of their own, the source's staging register. A source asserts its
valid with a job in that register and holds both until kt_fin asserts the
source's taken signal for one cycle. It can load its next job in that same
cycle, so the next valid can follow in the cycle after. kt_fin copies the
job into the source's bank 64 bits per cycle, starting in the first cycle of
the valid, which is the job's arrival. The copy of a job of W words takes W
cycles, and taken is asserted with the last word, W - 1 cycles after the
arrival. A source therefore hands over at most one job per W cycles, and the
three sources can each hand one over in the same cycle.

=========  ===================================================  =====  ==
Source     Job image                                            Bits   W
=========  ===================================================  =====  ==
kt_seq     ``kt_job_t`` and 224 operand bits (ratio or pulse    633    10
           width operands)
kt_lsq     ``kt_job_t`` and ``kt_lsq_sums_t``                   958    15
kt_stats   the fields a block result copies (kind, channel,     700    11
           mode, epoch, gate, flags, samples in 17 bits,
           open_ts, block) and ``kt_stats_ops_t``
=========  ===================================================  =====  ==

The job image is packed from bit 0 and word k holds bits 64 k + 63 to
64 k. Each bank is a two-port SRAM of 512 words of 64 bits, two of the PDK's
512x32 two-port macros, so the job store takes six macros. Entry s of the
queue (32 entries) keeps word k of its job at address 16 s + k of the bank
of its source. One port writes the copies and the other reads jobs for the units,
and they never meet on one word, because an entry is read only after its
last word is written.

Entries are taken in arrival order, and the arrivals of one cycle in the
order kt_seq, kt_lsq, kt_stats. An entry is allocated, and counted by the
free and unreserved counts, at arrival, so the copy never needs room of its
own. The reader starts on the oldest unread entry in the cycle in which its
last word is written and reads its W words in W cycles, the first in the
next cycle. Each word is registered as it leaves the SRAM, because the
512-word macros leave too little of the cycle for any logic after them, and
goes into the units' load register one cycle later. The job goes to the
lowest-numbered idle unit in the cycle after its last word is there. The
reader fetches the next entry while every unit is busy, so a unit that
finishes starts its next job without waiting for the read.

The sources never wait for room in the queue, only for their staging
register, and this is enough because of the spacing of gates. A channel
closes on average one gate per G ticks outside commits, with at most three
in any span of G ticks after a wait for an edge and four for the counted
channel of gate-by-partner totalize (Measurement sequencing), apart from the
partial and switch jobs of commits, and ROOM refuses a channel's next commit until the reserved job of
its previous commit has left kt_fin. So:

* kt_seq keeps a job in its channel's queue of five while the staging
  register is busy. A channel pushes at most five jobs within about one
  tick: when three closes bunch (Measurement sequencing), a ratio channel
  forces the gate waiting in its holding register out at each of them, and
  a stop token right behind them pushes the held gate and its own partial
  one. ROOM refuses the channel's next commit until the reserved job of the
  stop has left kt_fin, which is after every job of the channel. The twenty
  jobs of all four channels pass the staging register in 200 cycles, so no
  channel ever has more than five jobs in kt_seq. Because the jobs come a
  few cycles apart and one queue entry (the job fields and the 112 bits of
  ``kt_ratio_ops_t``, 521 bits) would take nine cycles to pass a 64-bit SRAM
  port, a store in SRAM would need as many registers per channel in front
  of it, and the queue is kept in flops.
* A pulse width gate's sums are complete 21 cycles after its closing record
  and wait in a queue of four per channel until its job is loaded into the
  staging register. The four are the gates of three bunched closes and of a
  stop right behind them.
* kt_lsq holds the last step of a closing sample while its previous job is
  still being copied, at most 14 cycles. Only a sample that closes without an
  add can meet that hold, because an adding sample occupies the multipliers
  for 19 cycles, longer than a copy. Every sample therefore still takes at
  most one 19-cycle slot. A close of channel c that must wait for an older
  kt_seq job of its channel (Measurement sequencing) waits at the head of
  c's queue instead, before the multipliers, so only channel c's later
  samples wait behind it and the other channels' samples and jobs keep the
  bounds of Regression sums. The held channel's bounds are given there too.
  An assertion checks that no job is staged while kt_seq owes an older job
  of its channel, and one that no close is held for more than 200 cycles.
* kt_stats holds a block job, closed early or full, while its previous job
  is still being copied, at most 10 cycles, and its engine waits with it.

An assertion in kt_fin checks that no source changes its job or drops its
valid before taken, and every source checks that it loads its staging
register only when it is empty or taken.

Arithmetic budget
-----------------

kt_fin must keep up with one regression job and one statistics job per
channel per 960 cycles, eight jobs in all, because a commit at every 10 us
boundary closes every block after each gate. A no-signal event does not
close a gate before its boundary (Measurement sequencing), so an input that
misses edges brings no more gates than one that does not, although closes
can bunch up to three per channel within a few dozen cycles after a wait
for an edge. The jobs of kt_seq, kt_lsq and kt_stats enter one queue of 32
entries in arrival order and go in that order to three recurrence units. Results leave in job order, so each
channel's results leave in the order its gates and blocks closed.

A unit runs one whole job. Its program forms the exact operands with a
multiplier that takes one row of twelve 16x16 products per cycle and an
adder of one 64-bit piece per cycle. Each quotient then goes to the unit's
quotient engine, which divides with two quotient bits per cycle and takes a
square root with two root bits per cycle while the program goes on with the
next operands. A binary64 quotient needs 56 quotient bits, the deviation 66,
and a root 112 quotient bits and 56 root bits, after which the root's
remainder is resolved in three more cycles. A regression job therefore
takes 176 recurrence cycles and a statistics job 202, and each quotient adds
about 16 cycles of normalization, remainder resolution and rounding. These
are the longest job times of each kind, from a job's arrival to its result
with an empty queue, measured by ``make test TESTS=kt_fin``. They include
the copy and the read, which add 2 W cycles:

==========================  ======
Job                         Cycles
==========================  ======
reciprocal (mode 0)         172
regression (mode 1)         357
ratio (mode 2)              185
time interval (mode 3)      235
pulse width (mode 4)        120
totalize (mode 5)           113
statistics block            294
pass-through (kt_seq)       27
no-data block (kt_stats)    29
==========================  ======

Jobs of a kind can take less. A time interval job of a gate that used one
interval takes about 142 cycles, and a regression job whose residual is zero
about 259.

A pass-through or no-data job of kt_lsq has 5 words more than one of kt_seq,
so its copy and its read take 10 cycles more, 37 in all.

At full load a 960-cycle window brings four regression and four statistics
jobs. The units are busy for about 2,396 of the 2,880 cycles that three
units offer (83 %), because the read of the next job overlaps the running
one. The jobs of a window arrive as fast as the hand-over allows, kt_lsq's
four 15 cycles apart and kt_stats' four 11 cycles apart, so five of them
wait for a unit and the queue holds at most 8 ordinary jobs. The kt_fin
unit testbench runs 24 windows at full load in that way. It measures a
worst occupancy of 8 and 22,987 cycles for the 24 windows (957.8 per
window), so each window finishes close to the start of the next.

A burst of three closes on every channel at once brings 12 gate jobs and up
to 12 block jobs, which is why the queue has 32 entries. The ordinary jobs
stay within 24, and the other 8 entries are left for reservations. The
burst comes after two boundaries whose closes it carries, so the queue has
drained of the window before them. The windows after the burst find the
units still busy with it, but each window brings fewer jobs than the units
finish in it. The unit testbench runs 16 such episodes on four channels,
each with one or two full-load windows, a pause of two boundaries and a
burst of three closes per channel within 48 cycles, with a block job for
every gate and 8 reserved pass-through jobs in the same span. Regression
jobs come from kt_lsq and reciprocal jobs from kt_seq, each source at its
hand-over spacing. It measures a worst ordinary occupancy of 24 and a worst
occupancy of 32, and no job finds the queue full (``make test
TESTS=kt_fin``). A job arriving at a full queue would be an upstream design
error, and an assertion in kt_fin guards it.

kt_fin gives kt_regs two registered counts, the free entries (for FIN_ROOM)
and the entries held by unreserved jobs (for ROOM). Each counts an entry from
the cycle after its job arrives until the cycle its result leaves. The unit
testbench also runs a stop and start storm on one regression channel for 40
windows, with the other three channels closing a regression gate and a block
every 960 cycles and the room rule of kt_regs deciding every stop and start,
each source at its hand-over spacing. It measures a worst occupancy of 9
entries, and no job finds the queue full (``make test TESTS=kt_fin``).

Block statistics
----------------

kt_stats takes one value v from every gate result of kt_fin and keeps, per
channel, the exact sums of v, v^2 and (v_k+1 - v_k)^2 with the minimum and
maximum over a block of BLOCK gates. kt_fin finishes the mean, the standard
deviation and the non-overlapping Allan deviation from them.

==========================================  =================================================
Mode of the gate                            v
==========================================  =================================================
0 reciprocal, 1 regression, 2 ratio         deviation, signed 64-bit with 48 fraction bits
5 gated totalize                            delta_count, a positive integer below 2^48
3 time interval, 4 pulse width, 6 raw       none, so these modes give no statistics
==========================================  =================================================

Time interval and pulse width carry their means only as binary64 in the
result record, so no exact sum can be formed from them.

A gate is *clean* when none of the flags partial, no-signal, no-data, short,
gap and spacing is set. The missed flag leaves a gate clean, because such a
gate still spans its whole interval between two boundary stamps, and its
value is exact in every mode with statistics. With TIMEOUT longer than a
gate, those stamps can be several boundaries apart (design review R9-1). The gate after it carries gap,
which keeps a gate that a late boundary shortened out of the block. A clean gate of a mode with statistics enters its
channel's block, and the first one starts the block and fixes its epoch,
mode, first gate index, open_ts and length (the gate's ``result_block``). A
block closes when it holds BLOCK gates. It closes early, flagged partial,
when a gate result of the channel does not enter it (it is not clean, or its
mode has no statistics) or comes from another epoch, and the next clean gate
starts a new block. We do this because one short gate's deviation is orders
of magnitude larger than that of a full gate, and it would dominate the
block's Allan deviation without a flag. Note that kt_stats sees an epoch
change only in the results, so a block that a switch of a running channel
interrupts closes when the first result of the new epoch arrives. A stop or
an edge change closes it with the old epoch's last gate, which is flagged.

Every closed block leaves as one job of kind JOB_STATS. A block of one gate
has no spread to report, so its job is flagged no-data and carries zero
operands, and kt_fin writes a statistics record with zero values for it. A
block always holds at least one gate, because only a clean gate opens one.
The job's meta holds the block's own fields:

=============  ==================================================================
Meta field     Value
=============  ==================================================================
channel, mode  those of the block's gates
epoch          the block's epoch
gate           gate index of the block's first gate
flags          partial when closed early, no-data for a block of one gate, and uncal,
               clamp and saturated when any gate of the block carried them
samples        k, the number of gates in the block
open_ts        open_ts of the block's first gate
block          the block length setting of its gates
others         zero (reserved, delta_count, delta_time, ftb, nominal)
=============  ==================================================================

The operands hold ``kt_stats_ops_t`` in the low bits. With v_1 to v_k the
values of the block's gates in order:

======  =========  =====  ===============================================================
Field   Bits       Width  Meaning
======  =========  =====  ===============================================================
k       16:0       17     gates in the block, 2 to 65,536
sv      96:17      80     sum of v_i, two's complement
svv     240:97     144    sum of v_i^2
sdd     386:241    146    sum of (v_i+1 - v_i)^2 over i = 1 to k - 1
min     450:387    64     smallest v_i, two's complement
max     514:451    64     largest v_i, two's complement
(zero)  575:515    61
======  =========  =====  ===============================================================

For example, the mean is sv / k and the Allan variance sdd / (2 (k - 1)).

The four channels share one engine behind a queue of eight gate results. An
entry keeps only what the engine reads: the channel, mode, epoch, gate index,
open_ts, the block setting and v, and of the flags only whether the gate
enters a block (decided from its mode and flags as it is queued) and its
uncal, clamp and saturated flags. That is 218 bits an entry. A
result that only closes a block takes one cycle of the engine, and one that
enters a block takes 31. The engine forms -v, v - v_prev and v_prev - v one
16-bit limb per cycle over four cycles, then v^2 and the square of the step
from 16-bit limbs on two 16x16 multipliers, and adds them 32 bits per cycle.
The job of a block closed early leaves 3 cycles after the valid of the result
that closes it, and that of a full block 32 cycles after its last gate's
result, when the queue is empty (both checked by ``make test TESTS=kt_stats``).
kt_fin retires at most one result per cycle. Its reader passes at most one
job per 12 cycles to the units, and each unit holds at most two jobs, so at
most six results leave in consecutive cycles, and in any span of n cycles at
most 8 + n / 12 results leave (the jobs in the units and the load register,
then those read in the span). Flagged results are taken at one per cycle,
apart from the cycles a block job waits for the staging register. Clean gates come from kt_fin's arithmetic, which sustains far
less than one gate job per 31 cycles, so the queue drains between bursts,
and an assertion guards it.

kt_stats returns the statistics reservation of every named channel
(``stats_release[c]``) in the cycle after that channel's marker, and sends
every block job unreserved. We do this because the block that a commit closes
waits for the gate result of the switch, which kt_fin writes up to 1,128
cycles after the marker (Latencies). Its job is then an ordinary job of the budget below.
The unit testbench checks the release cycle (``make test TESTS=kt_stats``).

Calibration
-----------

kt_calib builds each channel's fine table from a code-density histogram of
calibration hits. One run calibrates one channel. It clears the histogram,
asks kt_timebase for calibration arms until H = 2^k hits are counted, sweeps
the histogram once to write the new table into the channel's idle bank and
to check it, and swaps the bank if every check passes. The histogram is one
single-port SRAM of 256 bins of 21 bits, shared by the channels, and each
channel's two banks share one two-port SRAM that lookups read on one port
and the builder writes on the other.

Run schedule
~~~~~~~~~~~~

Runs are started while the active CAL_CTRL bit 0 is set. A run is *due* in
the first cycle in which the active bit reads 1 after having read 0 (the
cycle after a global commit that sets it is accepted), and again from
CAL_INTERVAL cycles after the start of the previous run. A due run starts in
the first cycle s in which the bit is still set, no run is in progress and at
least one channel is eligible. So a run whose interval has passed while the
previous run was still busy starts in the cycle after that run ends. Clearing
bit 0 starts no further runs and lets a run in progress finish.

A channel is *eligible* in a cycle when, by the active settings of that
cycle, it runs (its enable is set). The channel of a run is the first
eligible channel in cyclic order after the channel of the previous run
(after reset, channel 0 comes first). For example, with channel 0 in time
interval mode with partner 1, channel 2 in pulse width and channel 3
stopped, the runs go to channels 0, 1, 2, 0 and so on. A channel in the
triggered role collects its hits in the slots in which kt_seq marks it quiet
(see Calibration arms).

We skip stopped channels because recalibration is there to follow the drift
of the lines whose stamps are in use, and every run spent on a stopped
channel would delay the next run of a running one. A stopped channel keeps
the table it has, and it takes its turn again once a commit starts it.

CAL_CTRL bits 12:8 (k) and CAL_MAXBIN are taken from the active copy in cycle
s and hold for the whole run. A k below 12 is taken as 12 and a k above 20 as
20. CAL_INTERVAL and CAL_TIMEOUT are compared as they stand in each cycle.

Collecting hits
~~~~~~~~~~~~~~~

A run that starts in cycle s clears the 256 bins in cycles s + 1 to s + 256
and raises ``cal_want`` for its channel from cycle s + 257. Only a response
that kt_capture marks ``cal_hit`` counts (see Records of the capture path).
kt_calib sees a response 3 cycles after its response cycle. Every counted hit with code c below 256
adds one to bin c, and a hit with code 256 is counted towards H but sets the
run's overrange check instead of a bin. Responses of other channels, empty
responses, late hits and every response outside the collecting phase are
discarded. The H-th hit ends the collecting phase: ``cal_want`` is low from
the next cycle, and later hits are discarded. Because a channel is armed at
most once every four cycles and a response comes only after its arm, hits
reach kt_calib at least four cycles apart, and the histogram takes one read
and one write per hit.

Table and checks
~~~~~~~~~~~~~~~~

With h(c) the hits of bin c and cum(c) = h(0) + ... + h(c), the entry for
code c is the center of its bin::

    table[c] = floor((2 * cum(c - 1) + h(c)) * 2^16 / (2 * H))

which is a shift. Every table is monotonic, and the last code with hits ends
exactly one period (2^16) above code 0. The sweep writes all 256 entries into
the idle bank and then checks, in this order, the first failing check giving
the outcome:

=========  ===========================================================================
Outcome    Fails when
=========  ===========================================================================
RANGE      a counted hit had code 256, so the highest code is not inside the line
TOTAL      the 256 bins do not add up to H
GAP        a code between the lowest and highest code with hits has no hit
WIDE       a bin is wider than CAL_MAXBIN, that is h(c) * 2^16 > CAL_MAXBIN * H
=========  ===========================================================================

CAL_MAXBIN is a width in the units of the table, so one setting serves every
H. The reset value 0x1000 (T/16, about 650 ps) passes lines of 27 to 63 ps
taps with a wide margin. Every
counted hit below code 256 lands in a bin, so TOTAL fails only when the
histogram memory loses or corrupts an update.

A table that passes is swapped in. Its highest code with hits becomes the
channel's top code, and lookups of codes above it return fine = 65,536
flagged clamp. A table that fails is never swapped in, and the channel keeps
the table it had (or the nominal values, if it has none). Entries above the
top code are written but never read.

Swap timing
~~~~~~~~~~~

Let r be the response cycle of the hit that completes H. The run ends in
cycle r + 266, for a swap as for a failed check. When the table passes, every
stamp of that channel whose response cycle is r + 264 or later uses the new
bank, and every earlier stamp the old one. The lookup of a stamp starts 3
cycles after its response, so the swap falls between two lookups, and the
stamp's record carries the bank it used. A lookup in the swap's own cycle
(response cycle r + 263) uses the old bank. The last entry is written in the
cycle before the run ends.

Ending a run
~~~~~~~~~~~~

A run ends in one of three ways besides its checks.

* Timeout: a run that starts in cycle s and has not counted its H-th hit by
  cycle s + CAL_TIMEOUT - 1 fails in the first cycle x > s with
  x - s >= CAL_TIMEOUT. A hit that reaches kt_calib in cycle x is not counted.
  ``cal_want`` is still high in cycle x, so the channel can take one more
  calibration arm in x + 1, whose response no run counts.
  A CAL_TIMEOUT of 257 or less therefore always times out.
* Abandonment: a run is abandoned in the first cycle in which ``cal_abort``
  is set for its channel (a stop disarmed its calibration arm) or its
  channel's active enable reads 0. A channel that takes on or leaves the
  triggered role during a run keeps its run, and its hits count whichever
  role it had when they were armed. An abandoned run
  neither swaps nor sets CAL_DONE or CAL_FAIL, and it leaves the channel's
  failed bit as it was.
* Reset ends any run. The histogram is cleared at the start of every run, so
  its contents are never used before they are written after a reset.

An abandonment in the same cycle as a timeout, or as the run's last cycle,
wins. In each case the engine is idle from the cycle after the run ends, and
the next run goes to the next eligible channel in turn.

Results
~~~~~~~

``cal_done`` and ``cal_fail`` are one-cycle pulses in the cycle after the run
ends, and CAL_STATUS changes in that same cycle. The STATUS bit reads 1 one
cycle after its pulse, so for a swap CAL_DONE reads 1 from cycle r + 268.

=======  ==========  =========================================================================
Bits     Field       Meaning
=======  ==========  =========================================================================
3:0      calibrated  bit c is set once a table has been swapped in on channel c since reset
7:4      bank        bit c is channel c's active bank, toggled by every swap
11:8     failed      bit c is set when a run on channel c fails (timeout or check) and cleared
                     when one passes
14:12    outcome     how the last run ended: 0 no run since reset, 1 swapped, 2 timeout,
                     3 abandoned, 4 RANGE, 5 TOTAL, 6 GAP, 7 WIDE
17:16    channel     channel of the run in progress, or of the last run while idle
20       busy        a run is in progress (cycles s + 1 up to the cycle it ends)
=======  ==========  =========================================================================

CAL_DONE is set for outcome 1, and CAL_FAIL for outcomes 2 and 4 to 7.

Example. With k = 12, bins 10 to 41 each holding 128 hits and all other bins
empty, table[10] = (0 + 128) * 2^16 / 8192 = 1024, every later code adds
2048, table[41] = 64,512, and table[41] plus half its bin (1024) is 65,536.
The top code is 41, so codes 42 to 256 clamp.

Record stream and ring writer
=============================

The record stream carries the stamps of streaming channels and the markers
of every commit to the host, in time order, through the stream ring. The
result ring carries every result record. Both rings are written by kt_dma
over the AXI4 port.

Stream records
--------------

Every record of a channel that leaves timestamp assembly is looked at once,
in the channel's order. The tag it carries decides what the stream gets:

===================================  ==============================================
Record of channel c                  Stream records
===================================  ==============================================
stamp with tag.stream set            one stamp record
empty with tag.stream set            one status record
token                                none
any record with tag.epoch_switch     its own record as above, then one marker
===================================  ==============================================

A record's tag.stream is the stream bit that its arm or token carries. A
marker is written for every channel switch of every commit, whether or not
the channel streams, and it shares the timestamp of the record that carried
the switch (a stamp, an empty record or a token). Calibration responses make
no record at all. Raw streaming (mode 6) differs from the other modes only in
producing no results.

Each record is 16 bytes, little-endian, and is the packed ``kt_srec_t`` with
its bit 0 at byte 0:

=====  ========  ==============================================================
Bytes  Field     Meaning
=====  ========  ==============================================================
0-7    time      timestamp, T/65536 units, modulo 2^64
8-13   count     48-bit event count
14     header    bits 1:0 type, bits 3:2 channel, bits 7:4 flags
15     epoch     bits 7:0 of an epoch
=====  ========  ==============================================================

=======  ========  ==============================  ===================  ==========================
Type     Name      time                            count                flags (bits 4 to 7)
=======  ========  ==============================  ===================  ==========================
0        stamp     the stamp's timestamp           the stamp's count    uncal, clamp or overrange,
                                                                        boundary, spacing
1        marker    that of its switch record       bits 31:0 the new    bit 4: the commit stops
                                                   epoch, 47:32 zero    the channel
2        status    the empty record's timestamp    the carried count    bit 4: 1, bit 5: no-signal
                                                                        (the empty response was
                                                                        not caused by a stop)
3        overflow  the last lost record's time     records lost         0
=======  ========  ==============================  ===================  ==========================

The channel field is the record's channel (for an overflow record, that of
the last lost record), and flag bits not named above are 0. A stamp
record's boundary flag is set when its tag carries the boundary flag or the
switch, so every switch stamp has it. The epoch byte is bits 7:0 of the
tag's epoch, so the switch record and its marker both carry the new epoch.
For an overflow record it is that of the last lost record.

Merge order
-----------

kt_stamp merges the four channels into one stream, one record per cycle at
most. The stream is the sort of all stream records by the key (time,
channel, position in the channel). Times are compared by the sign of their
difference modulo 2^64 (design review DR-1), so the order holds across the
64-bit wrap. A marker takes the position right after its switch record, and
since it shares that record's time and channel it comes directly after it
in the stream, with nothing in between.

The records of all channels reach the merge with one fixed latency from
their sample cycle: a record with sample cycle s leaves timestamp assembly
in cycle s + FE_LATENCY + 6, and its time is at least (s - 1) * 2^16. So in
cycle k every record still to come has a time of at least
(k - FE_LATENCY - 7) * 2^16, and this bound is the merge's *horizon*. A
channel's oldest record is eligible once its time is below the horizon, and
the merge releases the eligible record whose key is below the oldest record
of every other channel. For example, with FE_LATENCY = 4 a stamp sampled in
cycle 1000 is eligible from cycle 1012 at the latest. The release cycle does
not change the order, so a model needs only the sort.

Nothing in front of kt_dma waits. The merge holds up to four records per
channel, which its input rate never exceeds, and an assertion guards the
bound.

Ring layout
-----------

Each ring is a power-of-two region of host memory:

=========  ====================  ========  =================  ===============
Ring       Base, size            Record    AXI ID (AWID)      Enable
=========  ====================  ========  =================  ===============
stream     STREAM_BASE, 2^SIZE   16 bytes  0                  DMA_CTRL bit 0
result     RESULT_BASE, 2^SIZE   64 bytes  1                  DMA_CTRL bit 1
=========  ====================  ========  =================  ===============

The size is 4 KB to 16 MB and the base is aligned to it (commit validation
refuses anything else). HEAD and TAIL are byte offsets into the ring. kt_dma
writes record n after reset or after a ring change at offset n * record size
modulo the ring size, so the ring's content is the record sequence itself.
A result record is the 64-byte record of the result window; an overflow
record of the result ring has type 3 in word 0 (bits 5:4 the channel of the
last lost result), the last lost result's epoch in word 1, the number lost
in words 10 and 11, and zero in every other word.

HEAD is the offset up to which the ring holds records whose writes have all
returned OKAY, and only kt_dma moves it. TAIL is written by software as the
offset up to which it has read, and only bits below the ring size count.
The ring is full when writing one more record would bring HEAD to TAIL, so
it holds at most size / record - 1 records. For example, in a 4 KB stream
ring with TAIL = 0 at most 255 records are written, up to HEAD = 0xFF0. The
*fill* is (HEAD - TAIL) modulo the ring size.

Bursts
------

Every beat is 64 bits with all strobes set, AWSIZE 3 (8 bytes), AWBURST
INCR, AWLOCK 0, AWCACHE 0b0010 and AWPROT 0. A burst carries whole records
of one ring and never crosses a 128-byte boundary of the ring, so it never
crosses 4 KB or the ring's end, and it has at most 16 beats (8 stream or 2
result records). A stream record is two beats, time first, and a result
record eight beats, word 0 first.

A ring gets a burst as soon as its FIFO holds a record, the ring has room
for it and fewer than four of the ring's bursts are outstanding. The burst
takes as many records as the FIFO holds, up to the next 128-byte boundary
and up to the room in the ring. kt_dma does not wait to fill a burst; under
backpressure records pile up and the bursts grow by themselves. When both
rings have a burst ready, they take turns. Write data follows the address
order, and a burst's data can be offered before its address has been
accepted (AXI4 allows this).

A burst is *outstanding* from the cycle in which its AWVALID rises to its
response, so an address that still waits for AWREADY counts toward the four
and is waited for wherever a ring waits for its outstanding bursts. Each
ring has its own ID, so its responses return in order, and HEAD advances by
a burst's bytes in the cycle after that burst's OKAY response.

Watermark, loss and errors
--------------------------

STREAM_WM (RESULT_WM) is set in every cycle in which that ring's HEAD
advances to a fill of at least its watermark (STREAM_WM or RESULT_WM, in
bytes).

Each ring has a FIFO in SRAM in front of it. The stream FIFO holds 256
records. The result FIFO holds 64 results, and because a result arrives
whole in one cycle but enters the SRAM a quarter per cycle, up to eight
results wait in an input stage in front of it. A burst of up to ten results
in consecutive cycles therefore fits when the FIFO has room. For the result ring, *full*
means that this input stage is full.

Records are lost at the FIFO input and by an error stop (below). A record
that finds its ring's FIFO full is dropped and counted: LOST increases by
one (saturating at 2^32 - 1), and STREAM_OVF (RESULT_OVF) is set. After a
loss, an overflow record is written into the FIFO in the first cycle in
which the FIFO has room and no record arrives. It counts the records lost
since the previous overflow record (saturating at 2^48 - 1). A record that
arrives before the overflow record is written is lost and counted as well,
so the overflow record always comes before the first record kept after a
loss. A model therefore checks a ring as the expected sequence in which each
run of records lost at the FIFO input is replaced by one overflow record
holding the run's length.

An error response (SLVERR or DECERR, or EXOKAY, which a plain write must not
get) stops that ring. DMA_ERR is set, HEAD stays at the end of the last
burst whose response and every earlier one were OKAY, and no further burst
is issued to the ring. The bursts outstanding at the error response, the
failed one included, hold the records from HEAD up to the end of the last
burst issued, at most four bursts in four 128-byte blocks. Each of them is
still completed as AXI4 requires. An address that waits for AWREADY stays
presented until it is accepted, all data are sent, and every response is
taken and ignored, except that each error among them also sets DMA_ERR.
Two cycles after the error response, one cycle after DMA_ERR is set, LOST
increases by the number of records in these bursts, and no overflow record
stands for them. They are not written again to any ring.

These bursts are the only writes to the ring past HEAD. With n the records
that LOST took at the stop, the n records from HEAD may or may not have been
written, and no other byte of the ring changes. For example, when the
stream ring's burst at offset 0x100 of 3 records gets SLVERR while a burst
of 2 records has been accepted and one of 3 records waits for AWREADY,
HEAD stays at 0x100, the waiting burst is still accepted and written at
0x150, LOST increases by 8, and bytes 0x100 to 0x17F may hold any of the
three bursts' data.

The stopped ring's other records keep entering the FIFO and are lost once
it is full. The other ring goes on. A commit that changes the stopped ring's
settings restarts it as below.

While a ring is disabled in DMA_CTRL, its records are discarded at the FIFO
input without being counted.

Ring change
-----------

A commit with the global bit changes a ring when the ring's base, size or
enable bit differs from what kt_dma has loaded; the watermarks apply at once
and change nothing else. A ring change goes through these steps (second
design review, R2-3):

1. kt_dma issues no further burst to the old ring from w + 2 (AWVALID of one
   can still rise in w + 1). Every burst already issued is completed. Its
   address stays presented until AWREADY, and all its data are sent.
2. It waits until every outstanding burst of the ring has its response,
   also one whose address still waits for AWREADY. OKAY responses still
   move HEAD.
3. It copies HEAD to OLD_HEAD, loads the new base, size and enable, and sets
   HEAD to 0. kt_regs sets the ring's TAIL to 0 when it accepts the commit.
4. The records that were in the FIFO, or that arrived meanwhile, are written
   to the new ring from offset 0. If the new setting disables the ring, they
   are discarded, and so is an overflow count not yet written into the FIFO
   (LOST still counts the records it stood for).

No burst of the old ring is presented, written or answered after step 3,
so the old ring's memory is free from the cycle in which OLD_HEAD is loaded.
A ring stopped by an error goes through the same steps. Otherwise the old
ring's late responses would move the new ring's HEAD over bytes never
written there, and the old ring's last records would never be reported.

A global commit that sets a ring back to what kt_dma has loaded, accepted
before the ring's change has finished, cancels that change. The ring goes on
at its HEAD, OLD_HEAD keeps its value, and TAIL keeps the 0 that the first
commit wrote.

Reset
-----

A reset drops everything kt_dma holds: both FIFOs, outstanding bursts and any
pending overflow count. HEAD, LOST and OLD_HEAD read 0. The AXI valid
outputs and BREADY are low while the block is in reset, so no transfer is
accepted or started then, and a burst cut short by the reset is never
finished. The first address or data handshake can come in the first cycle
after the internal reset ends.

Requests that meet
==================

=================================================  ==========================================
Requests in the same cycle or window               Outcome
=================================================  ==========================================
STATUS write of 1 and hardware set of that bit     the bit stays set
Result written and read of its window's word 0     the read buffer holds the previous result
Write of a shadow register of a pending channel    PSLVERR, no change
COMMIT write and a marker that completes an        the order is free: the commit may be
overlapping commit in the 5 cycles before the      accepted or refused with OVERLAP
write completes
COMMIT completes in cycle w and a boundary tick    the switch is at the first boundary tick
of a named channel                                 in cycle w + 2 or later (w + 3 for a
                                                   crosswise swap, see Switches of paired
                                                   channels)
Timeout of a boundary arm that carries a switch    the switch acts on the empty response
Stop commit while an arm is outstanding            disarm in w + 2; the stop token follows
                                                   the arm's record
Disarm and capture of one arm                      the capture is returned
Table swap and lookup in one cycle                 the lookup uses the old bank
Commit accepted in the reset window                its arms wait until the window ends
Jobs from several channels in one cycle            queued in kt_seq, one job per 10 cycles
                                                   into kt_fin, each channel's jobs in order
Jobs of kt_seq, kt_lsq and kt_stats in one cycle   all three arrive, in the queue in that
                                                   order
Records of A and B of a pair in one cycle          A's record is taken first
Boundary stamp of A and a pairing B stamp in one   the interval belongs to the new gate
cycle (time interval)
r2 of a pulse width measurement and the record     the measurement is in the sums of the
that closes its gate, one cycle or more apart      gate of its r1
Tick stamp of P and a TRIG stamp of C in one       each is taken by its own rule; the
cycle (gate-by-partner totalize)                   trigger leaves 4 cycles later
TAIL write and HEAD advance in one cycle           the room seen in that cycle uses the old
                                                   TAIL
Record arrives as a FIFO entry is read             the entry read does not make room in that
                                                   cycle
Ring change while an error stops the same ring     one change: every burst issued before
                                                   the stop, a waiting address included, is
                                                   completed and answered, then OLD_HEAD is
                                                   loaded with the HEAD of the stop
Error response while the same ring's next address  the address stays until accepted, the
waits for AWREADY                                  burst is written and answered, and LOST
                                                   counts its records with the failed
                                                   burst's
Ring change while the ring's address waits for     the change waits for that burst's
AWREADY, from before w + 2                         response, and the burst goes to the old
                                                   ring
Error response and ring change of the other ring   independent, each ring follows its own
                                                   rules
Error response and a burst ready for the same      the burst is not issued, the ring stops in
ring in one cycle                                  the response cycle
=================================================  ==========================================

Latencies
=========

These latencies are fixed by the design and are not part of any rule above
except where stated there. A record leaves kt_capture 3 cycles after its
response or token pop and leaves timestamp assembly 3 cycles later, where
the marker is emitted. kt_seq hands a gate job to kt_fin 5 to 12 cycles after
the closing record (a ratio job waits for B on top of that, a pulse width
job leaves 26 to 29 cycles after it, once the sums of the gate's last
measurement are complete, a job behind it in its channel's order leaves
after it, a job held behind a kt_lsq job of an older epoch arrives at least
two cycles after that job, and each job waits while kt_seq's staging
register is busy), sends a sample
to kt_lsq 4 cycles after its record (an interval 5 cycles after its B
record), and drives a triggered arm 4 cycles after the triggering record.
kt_seq needs the stamps of a channel at least three cycles apart, which the
re-arm time of the macros gives. From the response cycle (or token pop) to
the sequencer, every record takes the same number of cycles. A result
reaches its window at most 1,000 cycles after the record that closed its
gate, when kt_fin's queue holds no other job, or at most 1,128 cycles for a
regression or time interval gate whose kt_lsq job met a hold of its own
channel (Regression sums). kt_fin's part of that is the
job time in the table of the arithmetic budget, from the job's arrival to its
result.

A stream record enters kt_dma's FIFO in the cycle after the merge releases
it, and a result in the cycle after kt_fin presents it. A ring's HEAD, LOST
and OLD_HEAD change in the cycle after the response, loss or drain that
moves them, except that LOST takes the records of an error stop one cycle
later (Watermark, loss and errors). The pulses to STREAM_WM, RESULT_WM, the
OVF bits and DMA_ERR come in that same cycle, and the watermark pulse uses
the TAIL of that cycle.
