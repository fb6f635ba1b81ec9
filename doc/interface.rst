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
marked *not built yet*, the unit that carries it is still missing from
``kt_top``; the rule is fixed here so that the rest of the design and the
testbench are built against it. The README lists which units are missing.

Units
=====

========================  ==================================================================
Unit                      Job
========================  ==================================================================
kt_regs                   APB4 slave, shadow and active settings, commit protocol, epochs,
                          status and interrupt, result windows
kt_timebase               48-bit coarse counter, sample and gate scheduler, arms and tags,
                          no-signal timeout, switch at the gate boundary
kt_capture (x4)           tap count, Gray decode, 48-bit count extension, pairing of every
                          response with its arm tag
kt_calib                  fine tables (two banks per channel), nominal fine value;
                          histogram, table builder and recalibration *not built yet*
kt_stamp                  fine lookup and timestamp assembly, markers; four-way merge into the
                          record stream *not built yet*
kt_seq                    per-channel gate sequencer; reciprocal mode built, other modes
                          *not built yet*
kt_lsq                    exact regression sums (*not built yet*)
kt_fin                    exact rational to binary64, fixed-point deviation (RMS residual
                          *not built yet*)
kt_stats                  block statistics (*not built yet*)
kt_dma                    AXI4 ring writer (*not built yet*)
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

The AXI4 port has write channels only. Until kt_dma is built,
``awvalid_o``, ``wvalid_o`` and ``bready_o`` are held low.

``kt_top`` has four parameters. ``FE_LATENCY`` (default 4) is the macros'
response latency. ``COARSE_PRESET`` (default 0) is the coarse count after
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

Calibration responses go to the calibration engine and make no record. An
empty response is marked *by stop* when the entry right behind its arm is a
stop token pushed no later than the response. A token is held behind any
outstanding arm, so it always follows that arm's record; it leaves in the
first cycle after its push in which it is at the head and no response is
being taken. Before the first non-empty response after reset, empty and
token records carry the count {COUNT_TOP_PRESET, 0}. Fields without a meaning
(code, overrange and spacing of empty and token records) are zero.

A long gap that ends in a calibration response must still flag the next
result that spans it. Until the calibration engine is built no calibration
responses occur; when it is, the spacing flag of a calibration response is
carried to the channel's next stamp.

Arming and schedule
===================

A running channel has *ticks* every S cycles, S being its SAMPLE setting.
The first tick after a channel starts is a *gate boundary* and opens gate 0.
Every G-th tick after a boundary is again a boundary (G is the GATE
setting), and the gate index increments at each boundary.

A tick in cycle k arms the channel in cycle k when the channel is *free*: no
arm outstanding, at least four cycles since its last arm, and the response to
its last arm received by cycle k - 2 (a response in cycle r lets the next arm
go out from cycle r + 2). Otherwise the tick is *deferred*: its arm goes out
in the first cycle that allows it, and ticks that fall meanwhile merge into
it. A deferred or merged boundary tick keeps its boundary role and its gate
index.

Every arm carries a tag: kind (measurement, calibration or switch token),
epoch, gate index, boundary, switch and stop flags, and the captured edge.
The gate index of a boundary arm is that of the gate it opens; other arms
carry the index of the gate they fall in. When ticks merge across more than
one boundary, the arm carries the gate index of the latest merged tick.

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

Cross-channel arming (*not built yet*). Arm sources per channel are its own
schedule and, for the paired modes, another channel's capture plus the
holdoff. An arm triggered by a capture takes its epoch, switch flag and
settings from the tag of the capture that triggered it, never from the active
copy. Paired channels run on the primary channel's schedule, so they share
gate boundaries. Every enabled channel is still armed on every tick of its
own schedule.

Calibration arms (*not built yet*). One channel is calibrated at a time.
Calibration arms are issued at cycles fixed by the calibration engine's own
interval counter, never timed from an earlier oscillator hit, and only where
the response returns before the channel's next possible measurement arm.
After a deferred own-schedule tick, one calibration arm may go first, which
delays that already late arm by at most the oscillator period plus
FE_LATENCY plus four cycles. Boundary arms and arms triggered by a capture
never wait. Only hits whose sample cycle is the cycle right after the arm
(s = a + 1) enter the histogram; later hits are discarded. We do this because
an arm on a clock edge waits for the oscillator's next edge, and that wait,
folded into one clock period, is uniform only over whole clock periods: with
an oscillator period of 10.5 T half of the period would collect 11 shares of
hits and the other half 10. Taking only the first period after the arm keeps
the folded phase uniform for any oscillator period of at least T.

Register map
============

APB4 accesses are 32-bit words. As APB requires, the host holds PADDR from
the setup phase through the access phase; the block decodes the address
registered in the setup phase. Every access completes with no wait states,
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
0x028   FIN_ROOM          RO      16            bits 4:0 free entries of kt_fin's queue,
                                                bits 12:8 entries reserved by commits
======  ================  ======  ============  ===============================================

TIME_LO captures the count of the cycle in which its read completes.

Global settings have a shadow copy (RW) and an active copy (RO, at the
shadow's offset plus 0x40). A commit with the global bit copies every global
shadow to its active copy when it is accepted.

===============  ============  ===========  =============================================
Shadow (active)  Name          Reset        Meaning
===============  ============  ===========  =============================================
0x040 (0x080)    FTB           96,000,000   timebase frequency F in Hz
0x044 (0x084)    CAL_CTRL      0x1400       bit 0 background recalibration enable,
                                            bits 12:8 log2 of the hits per run (12 to 20)
0x048 (0x088)    CAL_INTERVAL  96,000,000   cycles between the starts of two runs
0x04C (0x08C)    CAL_TIMEOUT   960,000,000  cycles a run may take before it is abandoned
0x050 (0x090)    CAL_MAXBIN    0x1000       widest bin a table may hold, in hits
0x054 (0x094)    STREAM_BASE   0            stream ring base address, aligned to its size
0x058 (0x098)    STREAM_SIZE   12           log2 of the stream ring size in bytes, 12 to 24
0x05C (0x09C)    STREAM_WM     2048         stream ring watermark in bytes
0x060 (0x0A0)    RESULT_BASE   0            result ring base address, aligned to its size
0x064 (0x0A4)    RESULT_SIZE   12           log2 of the result ring size in bytes, 12 to 24
0x068 (0x0A8)    RESULT_WM     2048         result ring watermark in bytes
0x06C (0x0AC)    DMA_CTRL      0            bit 0 stream ring enable, bit 1 result ring enable
===============  ============  ===========  =============================================

Live ring and calibration registers (the ring registers read 0 until kt_dma
is built, CAL_STATUS until the calibration engine is built):

======  ===============  ======  =====  ====================================================
Offset  Name             Access  Reset  Meaning
======  ===============  ======  =====  ====================================================
0x0C0   STREAM_HEAD      RO      0      byte offset up to which the stream ring is written
0x0C4   STREAM_TAIL      RW      0      byte offset up to which software has read
0x0C8   STREAM_LOST      RO      0      stream records dropped
0x0CC   STREAM_OLD_HEAD  RO      0      final head of the previous stream ring
0x0D0   RESULT_HEAD      RO      0      as above, result ring
0x0D4   RESULT_TAIL      RW      0
0x0D8   RESULT_LOST      RO      0
0x0DC   RESULT_OLD_HEAD  RO      0
0x0E0   CAL_STATUS       RO      0      bits 3:0 calibrated, 7:4 bank, 11:8 last run failed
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
0x0C (0x4C)        HOLDOFF         0                 holdoff in cycles
0x10 (0x50)        TIMEOUT         96,000,000        no-signal timeout in cycles
0x14 (0x54)        NOMINAL_LO      0x96800000        nominal value, bits 31:0 (Hz times 2^16)
0x18 (0x58)        NOMINAL_HI      0x98              nominal value, bits 63:32
0x1C (0x5C)        BLOCK           100               gates per statistics block (17 bits)
0x60               FTB_ACTIVE      96,000,000        the channel's active F, copied at its switch
0x64               STATE           0                 bit 0 running (the active enable), bit 1
                                                     commit pending
0x80 .. 0xBC       RESULT          0                 latest result window, 16 words
0xC0 .. 0xFC       STATS           0                 latest statistics window, 16 words
                                                     (reads 0, *not built yet*)
=================  ==============  ================  =============================================

Modes (CFG bits 3:1): 0 reciprocal, 1 regression, 2 ratio, 3 time interval,
4 pulse width and duty, 5 gated totalize, 6 raw streaming. Only mode 0 is
built; a commit that enables a channel in another mode, or with the partner as
its arm source, is refused.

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
12     CAL_DONE          a calibration run swapped in a new table (*not built yet*)
13     CAL_FAIL          a run failed its checks or timed out (*not built yet*)
16     STREAM_WM         the stream ring's fill reached its watermark (*not built yet*)
17     RESULT_WM         the result ring's fill reached its watermark (*not built yet*)
18     STREAM_OVF        a stream record was dropped (*not built yet*)
19     RESULT_OVF        a result record was dropped (*not built yet*)
20     DMA_ERR           a write response was not OKAY (*not built yet*)
27:24  STATS[c]          channel c's statistics window is written (*not built yet*)
=====  ================  ====================================================================

STATUS bits are sticky and cleared by writing 1. When hardware sets a bit in
the same cycle that software clears it, the bit stays set. ``irq_o`` is the
OR of STATUS AND IRQ_EN, registered: it rises in the cycle after a bit and
its enable are both set and falls in the cycle after no such bit remains.
IRQ_EN and the ring tails are live registers, not committed. IRQ_EN stores
every bit position named in the table (mask 0x0F1F3FF1), and STATUS bits of
units that are not built read 0. NO_SIGNAL[c] is set in every cycle in which
a timeout's empty response reaches the sequencer, and RESULT[c] with the
window write.

Commit protocol
===============

Every setting has a shadow copy and an active copy. Software writes shadows
and then writes COMMIT with a channel mask M and a global bit G. kt_regs
validates the request. A refused commit returns PSLVERR, sets COMMIT_ERR and
changes nothing else; COMMIT_ERR keeps the last refusal code until the next
refusal. COMMIT bits 31:5 are ignored. The checks on the written settings
(EMPTY, MODE, RANGE, SPAN, STREAM) use the shadows as they are when the write
completes, which cannot change during its wait states. OVERLAP, PAIRING, FTB
and ROOM use PENDING, the active settings and the reservations as they stand
at the start of the completing cycle, and kt_fin's free entries in that
cycle. The rules are checked in this order, and the first one that fails
gives the code:

====  ========  ==============================================================================
Code  Name      Refused when
====  ========  ==============================================================================
1     EMPTY     M = 0 and G = 0
2     OVERLAP   M names a channel whose commit is still pending
3     MODE      a named channel is enabled in a mode that is not built, or with
                the partner as its arm source (cross-channel arming is not built)
4     RANGE     a named enabled channel has S outside 96 to 96,000,000, G outside 1 to 2^30,
                S * G outside 960 to 96,000,000,000, TIMEOUT below 16, NOMINAL = 0 or
                BLOCK outside 4 to 65,536; or G is set and FTB = 0, a ring size is outside
                12 to 24, or a ring base is not aligned to its size
5     SPAN      a named enabled channel has S + TIMEOUT + HOLDOFF above 960,000,000 (10 s)
6     STREAM    a named enabled channel streams with S below k * 96, where k is the
                captures per tick of its mode (3 for pulse width, 1 otherwise)
7     PAIRING   the mask is not closed under pairing (below)
8     FTB       G is set, FTB differs from its active copy, and M does not name every
                running channel
9     ROOM      kt_fin's free entries are fewer than the reserved entries plus
                2 * (channels named)
====  ========  ==============================================================================

A channel is *paired* with its partner when its mode is ratio or time
interval or its arm source is the partner, whether or not it is enabled. For every named channel, in both
its active and its shadow settings, a paired channel's partner must be
named, and every channel that is paired with a named channel must be named.
A pair is therefore always named, switched and stopped together.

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
  driven and is ignored by the macro. A tick in cycle w + 2 is dropped.

Every switch reaches the record path either on a boundary arm's record
(stamp or empty) or as a token. The channel's marker is emitted when that
record leaves timestamp assembly, and the channel's part of the commit is
then complete. When every named channel is complete, the commit is complete:
in the cycle after its last marker, PENDING clears for all its channels and
COMMIT_DONE is set. For a commit with only the global bit this is the cycle
after the write. Arms issued after the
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
and ROOM refuses a commit for which free entries minus reservations are too
few. A reservation is returned when a job marked reserved enters the queue,
or when the unit that would have produced it knows it will not (a switch that
closes no gate, a block with nothing to report). Both reservations of a
channel are back within 16 cycles after its commit completes. kt_fin's queue has 16
entries, reservations never exceed 8, and ordinary gate and block jobs at the
budget below never hold more than the other 8.

Edge change. A commit that changes the captured edge cannot reuse the
boundary stamp, because it was taken on the new edge. The old gate closes on
its last stamp flagged *short*, and the new gate opens on the switch stamp
flagged *gap*. This is the one gap between gates that a commit can cause.

Measurement sequencing
======================

Every tick captures in every mode. Each channel's sequencer keeps the
settings and epoch loaded at its last switch, and follows its records in
order.

* A stamp opens a gate when none is open. A boundary stamp closes the open
  gate and opens the next one, so the closing stamp of one gate is the
  opening stamp of the next and gates follow one another with no dead time.
  Any other stamp joins the open gate.
* An empty response that was not caused by a stop is a no-signal event: the
  open gate closes on its last stamp flagged *no-signal*, NO_SIGNAL[c] is
  set, and the next stamp opens a new gate flagged *gap*, whether or not a
  gate was open. That gate closes at the next boundary as usual. This holds
  for a timed-out switch arm as well: the first gate of the new epoch is then
  flagged gap.
* A stop token closes the open gate on its last stamp flagged *partial*, so a
  channel disabled mid-gate returns exactly one partial result, and the
  marker follows it. A partial gate of one stamp is flagged partial and
  no-data, and a stop before any stamp has opened a gate gives no result.
* A switch stamp closes the old gate as a boundary does (or as an edge
  change, above); the switch then loads the new settings.
* A gate closed with fewer than two stamps gives a result flagged *no-data*.
  Its samples (1) and open_ts are those of the gate, and value0, value1,
  deviation, delta_count and delta_time are zero.

The gate index of a result is the gate index of its opening stamp's tag. The
results of a channel leave kt_fin in the order their gates closed.

Result flags
------------

===  ===========  ===========================================================================
Bit  Name         Set when
===  ===========  ===========================================================================
0    partial      the gate was closed by a stop
1    no-signal    the gate was closed by a timeout (also a timed-out switch arm)
2    no-data      the gate holds fewer than two stamps; values are zero
3    short        the gate was closed on its last stamp before its boundary (edge change)
4    gap          the gate opened after a gap (after no-signal, or an edge change)
5    uncal        the opening or closing stamp was uncalibrated
6    clamp        the opening or closing stamp was clamped or overrange
7    spacing      a stamp after the opening one, up to the closing one, carried spacing
8    ambiguous    time interval only: measurements were left out as ambiguous
9    saturated    the fixed-point deviation saturated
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
nominal setting (Hz times 2^16). Every result is computed as exact integer
operations followed by one rounding: binary64 values are rounded to nearest
with ties to even, and the deviation is rounded to the nearest integer with
ties to even and then saturated to the signed 64-bit range (setting
*saturated*).

Reciprocal frequency and period (mode 0, built). With P = dn * F * 2^16:

* value0 = f = P / dt in Hz;
* value1 = dt / P in seconds, +Inf when dn = 0 (value0 is then +0.0);
* deviation = (P * 2^16 - NOM * dt) * 2^48 / (NOM * dt), which is
  (f - f_nom) / f_nom in units of 2^-48 with f_nom = NOM / 2^16.

The remaining modes are *not built yet*; their results are fixed here.

Regression frequency (mode 1). Every stamp of the gate is a sample, with
x = n_i - n_0 and t = ts_i - ts_0 taken from the gate's first stamp. With the
exact sums N, Sx, St, Sxx, Sxt, Stt over the gate, Dxx = N Sxx - Sx^2,
Dxt = N Sxt - Sx St and Dtt = N Stt - St^2:

* value0 = f = F * 2^16 * Dxx / Dxt;
* value1 = Dxt / (F * 2^16 * Dxx);
* deviation = (F * 2^32 * Dxx - NOM * Dxt) * 2^48 / (NOM * Dxt);
* delta_time carries the RMS residual instead, as binary64 in units of
  T/65536: sqrt((Dtt * Dxx - Dxt^2) / (N^2 * Dxx)), rounded once.

Ratio A/B (mode 2, on channel A, partner B). value0 = (dn_A * dt_B) /
(dn_B * dt_A); deviation against NOM / 2^16 as the nominal ratio.

Time interval A to B (mode 3). A and B are both armed on A's tick. The first
B stamp at or after ts_A + holdoff * 2^16 pairs with A, and B is re-armed
after each B capture that lands before that. Where B's event count shows
that B edges were skipped across that window (B faster than one edge per
re-arm time, about 7 cycles), the measurement is ambiguous: it is left out, counted,
and the result is flagged ambiguous. value0 = mean of (ts_B - ts_A) in
seconds, value1 = its standard deviation in seconds, delta_count = number of
measurements used, samples = number left out as ambiguous, delta_time and
open_ts = minimum and maximum interval in T/65536.

Pulse width and duty (mode 4). Each tick arms the rising edge, then the next
falling edge, then the next rising edge. value0 = mean width in seconds,
value1 = mean duty (width over period), with whole input periods between the
captures removed using the event counts.

Gated totalize (mode 5). delta_count = dn and delta_time = dt of the gate;
value0 = dn as binary64 and value1 = dt / (F * 2^16) in seconds. The gate can
come from the channel's schedule or from another channel's edges.

Raw streaming (mode 6) produces no results, only stream records.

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
or a no-signal event closes without an add, and an edge change closes and
opens without one. Every sample must carry at least one action, and a channel
can add or close only after an open. Assertions check both. Time interval
mode uses the same unit with x = 0 and t the measured interval, so its job
carries N, St and Stt.

At the largest gate (1,000 s at 400 MHz events, 2^30 samples, so at most
2^30 + 1 stamps), x is below 4 * 10^11 < 2^39 and t below
1000 * 96 * 10^6 * 2^16 < 2^53. The sums therefore need N: 31 bits,
Sx: 39 + 30 = 69, St: 53 + 30 = 83, Sxx: 78 + 30 = 108, Sxt: 92 + 30 = 122
and Stt: 106 + 30 = 136 bits, and these are the widths of the accumulators.

The job is a ``kt_fin_job_t`` whose meta is the closing sample's
``lsq_meta`` with kind JOB_LSQ, and whose operands hold ``kt_lsq_sums_t`` in
the low bits:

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
of four entries, and a round-robin arbiter starts one sample at a time. Three
16x16 multipliers form x^2, x t and t^2 from 16-bit limbs, one partial
product per cycle, and the accumulators then add 32 bits per cycle with a
registered carry while the multipliers already work on the next sample. A
sample with an add occupies the multipliers for 18 cycles, so the unit takes
5.3 M samples/s against the 4 M samples/s of four channels at S = 96 cycles.

The queue cannot overflow while each channel sends at most 3 + floor(W / 96)
samples in any window of W cycles, which is one sample per 96 cycles with
bursts of three. The arbiter serves a waiting channel at least once every 72
cycles, so at most three samples wait, and an assertion guards the queue.

A job leaves 27 cycles after the valid of its closing sample when the unit
is otherwise idle, or 5 cycles when that sample adds nothing. Under the bound
above it leaves at most 315 cycles after it (sixteen 18-cycle slots of
waiting, then 27 cycles). The unit testbench checks all three figures
(``make test TESTS=kt_lsq``). Jobs of one channel leave in the order of their
closing samples. A reset abandons every open gate and every queued sample.

``kt_lsq`` has one parameter, ``OPEN_SUMS``, which is a test hook. It holds
the sums that an open loads, and a product keeps the default (N = 1, every
other sum 0). The unit testbench sets it close to the top of every width, so
that gates of a few samples at the largest x and t end with every sum at its
all-ones value.

Arithmetic budget
-----------------

kt_fin must keep up with one regression job and one statistics job per
channel per 960 cycles, eight jobs in all, because a commit at every 10 us
boundary closes every block after each gate. A regression job needs about
315 quotient bits and a block job about 385. kt_fin therefore has two
digit-recurrence units, each retiring two quotient bits per cycle, fed from
one queue of 16 jobs. A job arriving at a full queue would be an upstream
design error, and an assertion guards it. Results leave in job order.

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
gap and spacing is set. A clean gate of a mode with statistics enters its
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

Every closed block leaves as one job of kind JOB_STATS. A block of fewer than
two gates is flagged no-data and its operands are zero, so kt_fin does no
arithmetic on it but still writes the statistics result. The job's meta holds
the block's own fields:

=============  ==================================================================
Meta field     Value
=============  ==================================================================
channel, mode  those of the block's gates
epoch          the block's epoch
gate           gate index of the block's first gate
flags          partial when closed early, no-data below two gates, and uncal, clamp
               and saturated when any gate of the block carried them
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

The four channels share one engine behind a queue of eight gate results. A
result that only closes a block takes one cycle of the engine, and one that
enters a block takes 27, because v^2 and the square of the step are formed
from 16-bit limbs on two 16x16 multipliers and added 32 bits per cycle. The
job of a block closed early leaves 3 cycles after the valid of the result
that closes it, and that of a full block 28 cycles after its last gate's
result, when the queue is empty (both checked by ``make test TESTS=kt_stats``).
kt_fin delivers at most one result per cycle, and flagged results are taken
at that rate. Clean gates come from kt_fin's arithmetic, which sustains far
less than one gate job per 27 cycles, so the queue drains between bursts,
and an assertion guards it.

kt_stats returns the statistics reservation of every named channel
(``stats_release[c]``) in the cycle after that channel's marker, and sends
its block jobs unreserved. The block that a commit closes waits for a gate
result that kt_fin writes up to 1,000 cycles after the commit completes, so
it cannot be sent within 16 cycles of completion.

Calibration (not built yet)
---------------------------

kt_calib keeps one code-density histogram in SRAM (256 bins of 21 bits) and
one table per channel with two banks. A run collects H = 2^k hits (k from
CAL_CTRL, 12 to 20) for one channel and builds the table in the idle bank.
The entry for code c is the center of its bin::

    table[c] = (2 * cum(c - 1) + h(c)) * 2^16 / (2 * H)

which is a shift because H is a power of two. Before a swap the new table
must pass these checks: the hit total equals H, the highest code with hits
is below 256, no code between the lowest and highest code with hits is
empty, and no bin holds more than CAL_MAXBIN hits. A failed table is never
swapped in, and CAL_FAIL is set. A swap takes effect for lookups that start
in the cycle after it; a lookup in the swap's own cycle uses the old bank,
and every stamp carries the bank it used. A run that has not collected H
hits within CAL_TIMEOUT cycles is abandoned (CAL_FAIL), and the engine moves
to the next channel. Background recalibration starts a run every
CAL_INTERVAL cycles on the next channel in turn. A calibration arm
outstanding when its channel is stopped is disarmed and its run abandoned
without a swap.

Record stream and ring writer (not built yet)
=============================================

The stream is one sequence of 16-byte records in timestamp order: stamps,
markers, status records (empty arm, no-signal) and overflow records. Each
channel's records enter the merge in order after one fixed latency, and the
merge releases the smallest head once no earlier record can still arrive.
The order is the sort by (timestamp, channel, position in the channel), and a
marker sorts directly after its switch record.

=====  ========  ==========================================================================
Bytes  Field     Meaning
=====  ========  ==========================================================================
0-7    time      timestamp (marker: its switch record's; overflow: the last lost record's)
8-13   count     event count (marker: bits 31:0 epoch; overflow: records lost)
14     header    bits 1:0 type (0 stamp, 1 marker, 2 status, 3 overflow), bits 3:2
                 channel, bits 7:4 flags (stamp: uncal, clamp, boundary, spacing; status:
                 empty, no-signal)
15     epoch     bits 7:0 of the epoch (overflow: of the last lost record)
=====  ========  ==========================================================================

kt_dma writes the stream ring (16-byte records) and the result ring (64-byte
records) with INCR bursts of up to 16 beats that never cross 4 KB or the
ring's end, with at least four bursts outstanding, one AXI ID per ring. A
ring's head advances only after the write response for those bytes returns
OKAY. When a ring is full (head would reach tail), kt_dma stops writing it
and its FIFO fills; records that find the FIFO full are dropped and counted,
and the first record written after a loss is an overflow record. An error
response stops that ring, sets DMA_ERR and interrupts.

A commit that changes a ring's settings takes effect only after that ring is
drained: kt_dma stops issuing bursts to the old ring, waits for every
outstanding response, stores the final head in the ring's OLD_HEAD register,
and then loads the new base and size with head and tail at zero. The FIFO
holds the records that arrive meanwhile. Otherwise the old ring's responses
would advance the new ring's head over bytes never written there, and the
old ring's last records would never be reported.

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
of a named channel                                 in cycle w + 2 or later
Timeout of a boundary arm that carries a switch    the switch acts on the empty response
Stop commit while an arm is outstanding            disarm in w + 2; the stop token follows
                                                   the arm's record
Disarm and capture of one arm                      the capture is returned
Table swap and lookup in one cycle                 the lookup uses the old bank
Commit accepted in the reset window                its arms wait until the window ends
Jobs from several channels in one cycle            queued in kt_seq, one job per cycle into
                                                   kt_fin, each channel's jobs in order
=================================================  ==========================================

Latencies
=========

These latencies are fixed by the design and are not part of any rule above
except where stated there. A record leaves kt_capture 3 cycles after its
response or token pop and leaves timestamp assembly 3 cycles later, where
the marker is emitted. kt_seq hands a gate job to kt_fin 2 to 9 cycles after
the closing record. From the response cycle (or token pop) to the
sequencer, every record takes the same number of cycles. A result reaches its
window at most 1,000 cycles after the record that closed its gate, when
kt_fin's queue holds no other job.
