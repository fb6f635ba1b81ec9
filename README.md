# Korat-TIC

Korat-TIC is the digital core of a four-channel timer/counter for IHP SG13G2 at 96 MHz. It arms
four front-end macros (comparator, prescaler, Gray event counter and a 256-tap delay line),
turns their tap snapshots and event counts into 64-bit timestamps with calibrated fine time,
runs a measurement on every gate of every channel without dead time, merges the stamps into one
time-ordered record stream, and reports to a host over APB4 and an AXI4 write master. Settings
change only through atomic, epoch-numbered commits at gate boundaries.

The specification is [doc/interface.rst](doc/interface.rst); the design review with its
failing cases is [doc/design_review.rst](doc/design_review.rst), and the test plan is
[doc/test_plan.rst](doc/test_plan.rst). The tools and the step each one runs are in
[tools/README.rst](tools/README.rst).

```
            +-----------+  commit, epoch           +--------------------+
 APB4 ----->|  kt_regs  |------------------------->|    kt_timebase     |----> fe_arm/disarm/cal[4]
 irq  <-----|  shadow,  |<---- switch -------------| ticks, cal arms,   |<---- triggered arms (kt_seq)
            |  active   |                          | paired schedules   |
            +-----------+                          +--------------------+
              ^   ^   ^                                     | tags
              |   |   |     fe_valid/taps/count[c] ---> kt_capture x4 ---- cal hits ---> kt_calib
              |   |   |                                     |                 histogram, tables,
              |   |   |                                     v                 swap, recalibration
              |   |   +----- markers -------------- kt_stamp: fine lookup <---------+
              |   |                                         | stamps
              |   |                       +-----------------+------------------+
              |   |                       v                                    v
              |   |                    kt_seq ---- samples ---> kt_lsq    kt_stamp_merge
              |   |                       | jobs                  | sums        | records
              |   |                       v                       v             v
              |   +------ results ---- kt_fin <---- block jobs -- kt_stats    kt_dma ----> AXI4
              |                           +------ results -------------------->  rings
              +-- ring heads, lost, status ---------------------------------------+
```

## What works

- Four channels armed on every tick of their own schedule (S from 1 us to 1 s, G up to 2^30
  samples, gates from 10 us to 1,000 s), deferral and merging of late ticks, the no-signal
  timeout, and the reset rules towards the macros.
- Capture: a pipelined 256-tap count that absorbs bubbles, Gray decode, 48-bit event-count
  extension with the spacing flag (carried across calibration responses), and in-order pairing
  of every response with its arm's tag.
- Calibration: calibration arms in free slots (and one after a deferred tick, so a never-idle
  channel still calibrates), a code-density histogram of 2^12 to 2^20 hits in SRAM, the
  bin-center table built into the idle bank, the checks (range, total, empty code, bin width),
  the bank swap between two stamps, background recalibration round robin over the running
  channels (a channel that takes triggered arms is calibrated in the slots where its sequencer
  marks it quiet), run timeout and abandonment, CAL_STATUS and its interrupts.
- Timestamps of 48 coarse and 16 fraction bits with the coarse/fine seam.
- Modes: reciprocal frequency and period (0), regression (1) with exact sums in kt_lsq and the
  RMS residual, ratio (2), time interval with holdoff and ambiguity (3), pulse width and duty
  with whole skipped periods removed by the event counts (4), gated totalize on the channel's
  own schedule or on its partner's ticks (5) and raw streaming (6), with triggered arms and
  paired schedules. A pulse width channel's ticks wait while a trigger is on its way. Every arm
  carries the tick number of the schedule that caused it, and time interval classes each record
  of B by it (of the tick A measures, older, or ahead), checks every late or triggered pairing
  stamp for skipped edges and never pairs a stamp of another epoch. kt_fin returns correctly
  rounded binary64 values and the fixed-point deviation.
- Statistics: mean, standard deviation, minimum, maximum and non-overlapping Allan deviation
  over blocks of 4 to 65,536 clean gates, closed early by a flagged gate or an epoch change.
- The record stream: a four-way time-ordered merge with epoch markers, status and overflow
  records, correct across the 64-bit timestamp wrap.
- kt_dma: 256-record stream FIFO in SRAM, the stream ring and the result ring over AXI4 with
  INCR bursts, at most four outstanding (counted from AWVALID), heads after OKAY, watermarks,
  loss counts, an error stop per ring that completes the bursts still out and counts their
  records in LOST, and ring changes that drain first and keep OLD_HEAD.
- The register bank: shadow and active copies, commits checked against every rule of the
  specification, disjoint commits pending together, epochs, shadow locks, kt_fin reservations,
  sticky W1C status, the interrupt line and tear-free result and statistics windows, with the
  APB response taken from flops. A commit reserves kt_fin queue entries for the jobs it causes,
  and each reservation comes back when its job's result leaves kt_fin, in a cycle the
  specification states. The C register header is [sw/kt_regs.h](sw/kt_regs.h).
- Gates close only on a boundary record, a switch or a stop. A timeout inside a gate flags it
  missed and leaves it open (it stays clean for the statistics), a timed-out boundary closes it
  flagged no-signal, and the gate after either is flagged gap. So an input that drops edges
  brings kt_fin no more gates than one that does not, and the bunch of up to three closes that
  follows a wait for an edge (four for the counted channel of gate-by-partner totalize) is
  within the sizes of kt_seq's, kt_lsq's and kt_fin's queues.
- Paired channels switch together whatever else the same commit does. Every switch onto a
  channel's own schedule is announced, also one that a partner's stop causes, so a channel that
  joins such a leader switches on its first tick. A follower that leaves a partner which joins
  a third channel switches at that join, and its old gate is flagged short when the join falls
  between the old schedule's boundaries. A follower that a commit moves to another partner
  follows its old partner until it joins the new one, and when the old partner stops or joins
  a third channel first, it moves onto the new partner's schedule and is armed on its ticks
  under its old epoch, so it is never left without ticks. A channel that waits for such a
  switch takes calibration arms clear of the schedule it will switch on. Each channel queues up
  to two triggered re-arms (three at FE_LATENCY below 2), so two triggers that meet are both
  kept.
- Ratio A/B pairs A's gate only with B's gate of the same epoch and index from the partner
  that A's settings name, tells B's gates apart by the tick numbers of A's schedule, so that a
  gate of A's new schedule that B closes under its old epoch never pairs with A's last job
  (for gates of any length), and sends every waiting
  job away without B once that gate can no longer come, so the partial result of a stop always
  returns and its reservation comes back. A third B gate in one cycle does not push out the
  one that a waiting job needs.
- Time interval checks each late or triggered stamp against the latest stamp of B, whatever
  role B had when it was taken, and a checked first stamp of B after reset makes the
  measurement ambiguous. Tick numbers are 28 bits, enough for every setting that commit
  validation accepts.
- Time interval keeps the measurement that waits when a commit moves A to another partner: until
  A's switch record, a current record of the old partner still answers it, and the new
  partner's records leave it alone.
- The job path into kt_fin: each source (kt_seq, kt_lsq, kt_stats) hands a job over through one
  staging register, and kt_fin copies it 64 bits per cycle into a 32-entry store of six
  two-port SRAM macros. A channel's results leave in gate order across every mode switch:
  kt_seq holds a new-mode job behind the channel's older kt_lsq jobs, and kt_lsq holds a
  new-mode close behind the channel's older kt_seq job, each hold delaying only that channel.

## Measured results

Figures from the last runs; each names the make target that measured it. The final RTL is that
of commit 268d01a. Rows that name another commit ran on earlier RTL. Since d82effb the RTL
changed in a simulation-only assertion of kt_fin, one multiplier shared by kt_lsq and kt_stats,
kt_seq_ch split into three modules, a reset on kt_seq's data registers, and the fixes of the
R10, R11 and R12 rows of the design review, which change the switch, ratio, time interval,
calibration slot, error stop and commit check rules and widen tick numbers to 28 bits. None of them touches
the histogram, the calibration tables or the fine time lookup, and the resolution and precision
runs were not repeated after d82effb.

| Figure | Value | Measured by |
| --- | --- | --- |
| Tests, unit and top level, under the simulator and Verilator | 394 passed, 6 failed, all 6 listed as known failures: the three ratio limits R10-15, R10-17 and R10-27 (902, 904, 905), each in both simulators | `make test` |
| Lint checks (Verilator `-Wall` and slang, design and testbenches) | 38 of 38 checks pass | `make lint` |
| Latches, loops, undriven or multiply driven nets | none; one warning that a read of kt_seq's five-entry job queue can pass the end of its array, which its pointers never do, because they wrap at the last entry | `make elab` |
| Formal proofs (bounded) | commit bookkeeping, depth 24, and the two-channel merge, depth 22: both pass | `make formal` |
| Mutants, 59 rows | 55 killed, 3 proved equivalent by miters (M011, M021, M030), 1 waived with its reason (M072), none survived | `make mutants` |
| Line and branch coverage of `rtl/` | 99.8 % of 4,259 line points and 99.6 % of 4,982 branch points hit (Verilator's coverage points, goal 90 %) | `make coverage` |
| Test plan cover points | 55 of 55 hit, none excluded | `make coverage` |
| Single-shot resolution, taps of 27 to 63 ps, 2^20 hits (targets 20 ps RMS, 70 ps worst) | met: 14.68 ps RMS and 35.28 ps worst case over 2,000 calibrated stamps of channel 0, on the RTL of commit d82effb (the same figures as on fbd962b) | `make resolution SIMULATOR=verilator` |
| Regression precision, 100 gates of 200 us at 1 us sampling, 2^20-hit tables (target 1.25 sigma_t sqrt(12/N)/tau, 2.242e-8 with sigma_t = 14.68 ps) | met at three generic inputs on the RTL of commit d82effb, with the same figures as on fbd962b: spread 1.852e-8, 1.716e-8 and 1.686e-8 at 7.31, 13.17 and 2.72 MHz (seed 61). The scoring reproduces the design's value0 from the dumped stamps in every gate of every channel. The near-commensurate input of DR-13 (9.999681 MHz, channel 3) gives 1.194e-7, a stated limitation. A second run (seed 62, inputs set by `PRECISION_INPUTS`, none scored apart) met at four more: 1.942e-8, 1.529e-8, 1.872e-8 and 1.402e-8 at 2.72, 11.62, 19.74 and 5.38 MHz. | `make precision SIMULATOR=verilator` |
| Streaming, four channels at 1 MS/s, memory at one beat in four with stalls up to 5 us | met on commit 73eaf8c, whose RTL is the final one, with the same figures as on ea4e656, 1a2cfb7, efb43c9 and 7aa5ba5: 416,684 records in 10 million cycles, none lost; highest fill 848 of 65,536 bytes in the stream ring and 44 of 256 records in the stream FIFO (read inside kt_dma by the testbench) | `make streaming SIMULATOR=verilator` |
| Reconfiguration, 1,000 random commits under full streaming load, drawing every mode and pairing the specification accepts and moves of followers onto the other pair's schedule (targets zero lost, duplicated or mis-epoched records and zero gap between gates) | met on commit 68d2e58, whose RTL is the final one: 1,000 commits accepted (624 ROOM refusals written again; 89 moves accepted and 4 refused with STREAM; 184 of gate-by-partner totalize, 47 of pulse width on the partner's schedule), 44,288 stream records checked against the model with none lost, duplicated or mis-epoched and no overflow record; every switch opened gate 0 on the closing stamp; 507 gap flags, all of kinds the specification makes; 353 pulse width results replayed, and none of 238 time interval results has an interval past the holdoff plus one period of B. The run on 73eaf8c, before the replay followed the gates of a moved channel, failed 7 replay checks while the model's checks of the same results passed | `make reconfig SIMULATOR=verilator` |
| kt_fin job time with an empty queue, copy and read included | reciprocal 172 cycles, regression 357, statistics block 294 | `make test TESTS=kt_fin` |
| kt_fin load at the budget (8 jobs per 960 cycles, each source at its hand-over spacing) | 24 windows in 22,987 cycles (957.8 per window), worst queue occupancy 8 of 32 | `make test TESTS=kt_fin` |
| kt_fin load in a burst of three closes on every channel at once, with 8 entries reserved | 16 bursts, worst ordinary occupancy 24 of the 24 entries left beside the reservations, no job at a full queue | `make test TESTS=kt_fin` |
| Worst setup slack at 96 MHz, slow corner, synthesis report (aim +0.3 ns) | -0.243 ns, missed in the report: one failing endpoint, kt_dma's `unclaimed_q[8]` from `bvalid_i`, unchanged RTL since it read -0.028 ns; kt_seq's count distance follows at +0.236 ns; the layouts of the same RTL meet both corners | `make synth` |
| Same, the synthesis tool's layout estimate | +1.95 ns | `make synth` |
| Cells, registers, area after synthesis | 718,132 cells, 124,470 registers, 13.66 mm² | `make synth` |
| SRAM macros in the netlist | 1 single-port 256x32, 8 two-port 256x32, 6 two-port 512x32 (kt_fin's job store), 4 two-port 512x16 | `make synth` |
| Layout of the whole block, both corners | every net routed, no DRC violation, no negative slack (slow corner setup +0.021 ns, hold +0.575 ns; fast corner setup +4.005 ns, hold +0.172 ns), in the second run; the first, with a hold margin of 0.2 ns, ended at -0.022 ns of hold at the fast corner | `make pnr PNR_UNIT=kt_top` |
| Gate-level runs of the synthesized and of the routed kt_top | `recip_one` passed (7,576 checks) and every control output known after reset from unknown values (2,000 checks), on each netlist | `make gls` |

The test, lint, elab and formal figures come from `.ci/run` on a clean clone of commit f6a763f
with an empty HOME, whose RTL and tests are the final ones, on a machine loaded with layouts and
proofs. That run's mutant step stopped when the machine's disk filled, so `make mutants
coverage` ran again in the same clone after space was freed (244 s). The commits after
f6a763f change only documents. [tools/README.rst](tools/README.rst)
gives each unit's worst endpoint, cells and registers. The layouts, their equivalence proofs and
the gate-level runs are in the Layout section below.

## Known issues

This state is not a release. Every feature is in the RTL and tested at the top level, the four
targets are met, and every unit's layout of the final RTL and the layout of the whole block pass
timing at both corners. Three top tests fail and are listed as known failures, each on a limit
that the specification states: ratio jobs that leave without a B gate that closed clean
(R10-15, R10-17, R10-27). The routed netlist of kt_seq is not proved equal to its RTL (first
item below), and a release needs that proof.

- kt_seq's routed netlist on the final RTL is not proved. Synthesis removes some 2,750 of its
  registers as constants and 4,200 as unused and merges 240 more, and the equivalence checker
  finds no relation between the registers of the two designs within its hour. On earlier
  netlists two runs showed a difference that lay only in the power-up value of a register
  without a reset (bits of the staging register that every job leaves at zero), so kt_seq's
  data registers and its job queue take a reset, which changes nothing that a port shows. The
  layout of the final RTL passes, and its proof, started from the reset, again used up its hour
  (3,593 s) with no relation between the registers found and no difference found, as did the
  runs on ea4e656, cf4caaf, 644fbd5 and the RTL before the R10 fixes. Keeping every register through synthesis did not help
  either. The runs are listed in [tools/README.rst](tools/README.rst). kt_seq's layout of
  commit c23c903 was proved, and the gate-level runs of the whole synthesized block pass.
- Whole jobs still wait in flop queues in front of kt_fin's staging hand-over, so the target of
  one staging register per source is missed after two attempts. A channel can close three gates
  within about one tick after a wait for an edge, and jobs come faster than a 64-bit macro port
  takes them, so kt_seq keeps five jobs per channel in flops (10,420 flops) and four pulse width
  sums per channel (3,584). kt_lsq's queue entries now hold only samples (eight of 95 bits per
  channel), and each close's job fields go into one of four slots per channel (6,544 flops).
  kt_stats' result queue keeps only the fields its engine reads (1,744 flops). The block has
  123,323 registers, more than the 116,315 before the queues were sized for bunched closes.
- kt_fin's and kt_seq's bounds have little or no margin. A window of eight jobs at full load
  takes 957.8 of kt_fin's 960 cycles, and the burst of three closes on all four channels fills
  exactly the 24 ordinary entries in the kt_fin unit testbench, so any further ordinary job in
  that span would use an entry that ROOM keeps for reservations. A counted channel of
  gate-by-partner totalize can close four gates within one partner tick (R9-3), which with a
  stop fills kt_seq's job store of five exactly. The top tests of that burst saw at most 12
  ordinary kt_fin entries. An assertion now checks kt_fin's results over long spans (R6-1), but
  no test retires them near that bound.
- kt_lsq's queue of eight per channel is shown to cover a 200-cycle hold behind kt_seq while
  such holds come at most once per 4,800 cycles with the channel's samples at the envelope of
  Regression sums, or once per 1,920 cycles at one sample per tick. A channel switched between
  ratio with a late B and regression every second gate while its samples stay at the envelope
  is not covered by that bound. The top test order_hold_envelope holds such a channel every
  2,880 cycles, but only for 20 cycles with two samples queued, so the queue's assertion
  remains the only check near its bound. A time interval channel whose arm waited across
  boundaries can send five or six samples within about 30 cycles, which the queue's input
  bound does not cover (R9-6). review_interval_burst drives such bursts beside three busy
  regression channels, and its kt_lsq jobs entered kt_fin at most 285 cycles after their
  closing records reached kt_seq (335 allowed), but the worst case of the review was not
  reached.
- A wait for an edge that ends before TIMEOUT leaves no flag, so the long gate before it and
  the short gates after it can enter a statistics block (R8-2). With TIMEOUT longer than about
  two gates, a wait that holds a timeout leaves the missed gate, which can span several
  boundaries, and the second short gate after it clean as well (R9-1). The specification
  advises TIMEOUT of at most S for statistics, which prevents both.
- Commit validation checks a follower's own SAMPLE + TIMEOUT + HOLDOFF against 10 s (SPAN),
  but a follower's responses come on its partner's ticks. With a partner at S = 1 s and
  TIMEOUT near 10 s, about 11 s can pass between two responses, above the 10.74 s in which
  2^32 events at 400 MHz fit, and the extended count can then be wrong by 2^32, marked only
  by the spacing flag (R11-10, not fixed).
- A channel that a commit moves to another partner keeps its gate open from its old partner's
  last boundary to its new partner's next one, so with both schedules near the 1,000 s gate
  limit that gate can last up to about 2,000 s. Past about 1,432 s the time of the regression
  sums passes its 2^53 units and the value is wrong, flagged only short (R12-2, not fixed, no
  test: the case needs over 1,400 s of simulated time).
- STREAM holds a moved streaming pulse width channel against every own schedule of the
  channels linked to it, some of which it is never armed on, so it can refuse a move that
  would stay within the stream budget (R12-4). Clearing the stream bit with the old partner
  first always works.
- The routed kt_top is not proved equal to its RTL. The equivalence checker gave no answer on
  the whole block in six runs, the last on the final RTL (it finds no relation between the
  registers of the two netlists), so the block is signed off unit by unit, and every unit but
  kt_seq is proved on its own layout of the final RTL. Hold slack at the fast corner is
  positive everywhere but below the 0.2 ns margin that the repair aims for (0.060 ns in
  kt_dma's layout, 0.144 ns in kt_seq's, 0.172 ns on the whole block).
- The layout of the whole block on the final RTL passes with little margin: +0.021 ns of setup
  at the slow corner, from the front-end tap input `fe_taps_i` into kt_capture's popcount
  (`group_count_q`), and +0.172 ns of hold at the fast corner, into a data input of kt_dma's
  result FIFO macro, after a first run with a hold margin of 0.2 ns ended at -0.022 ns there.
  kt_dma's own layout reads +0.216 ns and +0.060 ns.
- Synthesis of the final RTL misses the clock in its own report by 0.243 ns at kt_dma's
  `unclaimed_q[8]`, from the AXI input `bvalid_i` (one failing endpoint), against the team's
  aim of +0.3 ns; kt_seq's 48-bit count distance follows at +0.236 ns. Neither path's RTL
  changed since runs that read -0.028 ns and -0.393 ns there, so this is the run-to-run
  movement of the synthesis result. The layouts of the same RTL, which repair timing with the
  wires in place, meet both corners in the units and in the whole block, and those are what the
  block is signed off on. Splitting the count-distance subtraction into 16-bit chunks with
  carries from flops, as elsewhere in the block, and registering `bvalid_i` before the count
  would remove both paths, and was not done.
- Ratio pairing has stated limits, and three top tests that hold the design to the promise of
  the requirements fail on them and are listed as known failures. A's job leaves without B when
  B has closed two more gates before A's record that closes the job's gate (R10-15, R10-17,
  tests pairing_b_three_ahead and pairing_b_moves_first), or when B's gate closes after A's
  next close (R10-27, pairing_b_lags_gate). A's first job of a new partner can wait up to one
  tick of A longer than the general bound (R10-16). When A's switch arm is itself deferred
  across ticks of its new schedule and B's record of A's switching tick merges above B's
  position, a gate of A's new schedule with the job's index that began before A's late closing
  tick still pairs (R11-2). That gate lies inside A's gate in time, and no test reaches it.
- The R10 fixes were not given to an outside reviewer again. The mends of R11-1 and R11-2 were
  (R11-3 to R11-9), and the mends of R11-3 to R11-5 and R11-11 only by their own tests and
  sweep_moves. The mends of R11-8 (R12-1 to R12-6) and of R12-1 (R12-7, R12-8) were as well. R10-20, R10-21 and R11-3 are shown only in the kt_seq unit testbench, because
  their tick distances (2^25 and more) take days of simulation at the top level.
- R10-10 was also reported with a counted channel of gate-by-partner totalize that joins a
  partner leaving a third channel's schedule, at FE_LATENCY = 44, taking a calibration arm with
  its latest answer at tick 239 and its own tick record at 563. The top tests built on that
  description (switch_counted_cal_join and its two variants) give no such arm on the design
  before the fix either, so that case was not reproduced and its cause is not known.
- No top test reaches a follower whose partner joins a third channel on a boundary tick of the
  partner's old schedule, whose old gate is not flagged short. The reference model and the
  kt_timebase unit testbench follow that rule, and only the unit testbench reaches it. Around an
  error stop the model lets the stream skip up to the records that LOST took, and the ring tests
  check LOST's exact step.
- The reference model predicts ROOM exactly, but it takes the cycles in which kt_fin receives a
  job and presents a result from a probe inside kt_top, because the ports do not show them, so
  those cycles are not checked independently.
- Tests that do not reach or cannot show a case: the stop's two guards against a trigger in
  w + 1 (R7-6) have one outcome at the ports, so a fault in one alone cannot be caught by a
  top test; the empty variant of mode_interval_old_partner shows only at the new partner's
  calibration arms (mode_interval_old_empty_cal), not in any result. The probe that let a
  triggered channel calibrate ahead of a deferred tick was not run again.
  calib_triggered_deferred reaches those ticks of B and of a counted channel, and a copy of
  the reference model that lets them calibrate there fails it, but it does not reach them with
  the quiet bit high and the response 11 or more cycles old, which for these two roles never
  happens at a deferred tick. A counted channel of gate-by-partner totalize whose partner keeps
  timing out gets no calibration arms, as the specification says, and that test checks it. B
  of a time interval pair whose measurements pair only near A's next tick (S = 96 and a
  holdoff of 88 cycles in that test) gets no calibration arm either, so its runs end by
  CAL_TIMEOUT and it keeps its table.
- Regression precision leaves the least margin at inputs that sample few phases of the clock in
  a gate (2.72 MHz: 1.686e-8 and 1.942e-8 in two runs against 2.242e-8). The near-commensurate
  input of DR-13 misses its bound (1.194e-7 with 2^20-hit tables) as a stated limitation. The
  single-shot target is measured on channel 0 only. `make precision SIMULATOR=verilator` scores
  every channel's regression stamps as well (14.2 to 14.6 ps RMS, 33.5 to 36.0 ps worst), but
  channel 3's fall in only 45 tap codes.
- The merge proof runs with a macro latency of one cycle and the coarse count starting 12 cycles
  before its wrap, and both proofs are bounded at the depths above. M021's proof assumes the
  operand load order that kt_fin_unit keeps, which no assertion checks.
- The edge-near-clock tests rest on the macro model's 3 ps metastability window, and a
  drift-free calibration oscillator near a simple fraction of 8 T is sampled at few phases, so
  the calibration tests move its phase randomly.
- The full setting ranges are accepted and every counter is sized for them, but simulation has
  run only short intervals and gates; the regression sums at their largest widths are checked
  in the kt_lsq unit testbench only.

## Build and test

The flow needs GNU make, Python 3 with NumPy, a C compiler, Verilator 5.052, slang, Verible,
SymbiYosys with Yosys and Yices, and the team's simulator and synthesis tool;
[tools/README.rst](tools/README.rst) names the tools, their versions and the step each one runs.
`make check-tools` tells what is missing. Synthesis also needs the IHP SG13G2 PDK below
`$PDK_ROOT`, and the layout needs OpenROAD-flow-scripts in `$FLOW_HOME` and the team's router and
equivalence checker.

CI runs the test command below from a clean clone (`.ci/run`):

```
make lint test elab formal mutants coverage
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design (`rtl/kt_top.f`, read with the behavioral SRAM models) and on every testbench file list. Waivers and their reasons are in `lint/`. |
| `make test` | Every unit testbench (`dv/unit/<unit>/`) and every top-level test of `dv/tests/top_tests.txt` under the simulator, then the same testbenches built and run by Verilator with line and branch coverage. It ends with a line `N passed, N failed`. |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets. |
| `make formal` | The SymbiYosys proofs of `dv/formal/`: commit bookkeeping and the two-channel merge. The same properties run as concurrent assertions bound into the design in every top-level test. |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`, each on its own copy of `rtl/`. |
| `make coverage` | Line and branch coverage of `rtl/` from the Verilator runs of the last `make test`, against 90 %, with the exclusions of `dv/coverage/exclusions.txt`, and the hit counts of the test plan's cover points (`dv/tb/kt_cover.sv`), each of which must be hit unless the test plan excludes it with a reason. |
| `make resolution`, `make precision` | The single-shot resolution and regression precision targets, scored by `dv/scripts/score_resolution.py` and `score_precision.py`. Not part of CI. Precision calibrates with 2^20 hits and takes sigma_t from the last resolution run. |
| `make streaming`, `make reconfig` | The long forms of the streaming and reconfiguration tests. Not part of CI. `SIMULATOR=verilator` runs any of these four targets on a Verilator build of the same testbench. |
| `make synth` | Full synthesis of `kt_top` at the slow corner (1.08 V, 125 C) with `syn/kt_top.sdc`. Reports go to `build/synth/`. With `SYNTH_HIERARCHY=units` the cells are grouped by module, for a count per unit. Not part of CI. |
| `make pnr PNR_UNIT=<unit>` | Synthesis, layout, pass check and equivalence proof of one unit (see Layout). Not part of CI. |
| `make gls` | The gate-level tests of the synthesized kt_top (see Layout). Needs a `make synth` first. Not part of CI. |
| `make format FILES=...` | Formats RTL files with Verible. |

Every output goes below `build/`, which git ignores.

A unit testbench lives in `dv/unit/<unit>/` with a file list `files.f` (paths from the
repository root), top module `tb_<unit>` and, if it needs them, C models `*.c`. The top-level
testbench is `dv/tb/files.f` with top module `tb_top`. Each line of `dv/tests/top_tests.txt`
names a test (passed as `+TEST=<name>`) and a seed (passed to the simulator and as
`+SEED=<n>`), and can add `tb_top` parameters as `NAME=VALUE` and the word `random-start`.
Every testbench ends by printing `RESULT <name> checks=<n> errors=<m>` and calling `$finish`.
A test passes only if the simulator exits with 0, that line is there, `errors` is 0 and
`checks` is above 0. A missing line, a crash or a time-out (300 s for a run, 900 s for a
Verilator build) fails.

Tests are named `<unit>`, `<unit>:verilator`, `top:<name>:<seed>` and
`top:<name>:<seed>:verilator`, and `make test TESTS="kt_ram top:recip_one"` runs the tests
whose names start so. A test that is known to fail is listed in `dv/tests/known_fail.txt` as
its name (or a prefix of names that ends before a `:`) followed by the reason. It still runs
and is reported, but it does not fail `make test`.

Mutation testing uses two scripts. `dv/mutants/draw UNIT COUNT CONTROL [TEST]` draws COUNT
lines of logic of a unit with `shuf` from a fixed seed, CONTROL of them control lines, and
appends one fault per line to `dv/mutants/mutants.tsv`. `make mutants` applies each row to a
copy of `rtl/` below `build/mutants/` and runs the row's test, `MUTANT_JOBS` rows at once
(the number of cores by default). A row is killed when the test fails. A row's line is found
by its text, also where it moved or took a new indentation. A row whose line is gone leaves
the table and a new draw replaces it. A survivor fails the run unless its waiver
column gives the reason, or names a miter in `dv/mutants/equiv/` that the formal tool proves.

## Layout

`make pnr PNR_UNIT=kt_top` lays out the whole block (about 655,000 cells and 19 SRAM macros),
and `make pnr PNR_UNIT=<unit>` one unit of it. Either run synthesizes its top, places and
routes it with the stock OpenROAD flow scripts for IHP SG13G2 (`$FLOW_HOME`, platform
`ihp-sg13g2`), checks the result and proves the routed netlist equal to the RTL. Every run takes
the same configuration, `syn/config.mk`, and the same constraints, `syn/kt_top.sdc`. The whole
block took 20 and 45 minutes in two runs on three and four cores, with up to 8.4 GB of memory,
and a unit takes from two to 25 minutes. The router and its versions are given in
[tools/README.rst](tools/README.rst).

The SDC keeps the full 10.417 ns clock on `clk_i` and gives every port a minimum and a maximum
delay. At the edge of kt_top these are the budgets of the host buses and the front-end macros.
A unit's ports that face other units get the host buses' budget (3.646 ns maximum, 0.1 ns
minimum on inputs, outputs held 0.1 ns past the edge), so a path between two units is only
timed in a layout of the whole block. In kt_top, `rst_ni` only feeds the reset synchronizer and
is a false path. In a unit it is the synchronized reset, so its recovery and removal checks are
timed.

The layout settings are:

| Setting | Value |
| --- | --- |
| Corners | slow (1.08 V, 125 C) and fast (1.32 V, -40 C), each with the SRAM macros' Liberty of that corner (the kit's fast macro views are for -55 C) |
| Hold margin | 0.2 ns (`HOLD_SLACK_MARGIN`), 0.3 ns for the whole block |
| Floorplan | 40 % utilization at the start, square core |
| SRAM macros | placed by the flow's macro placer with a 20 um halo, LEF and GDS from `$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram` |
| Power grid | the platform's grid, plus Metal5 stripes across each macro that join its VDD!, VDDARRAY! and VSS! pins on Metal4 to the TopMetal1 stripes (`syn/pdn.tcl`) |
| Fill | fill cells only, because the decap cells break rule M1.b |

Until placement the reset net is one unbuffered net that reaches every cleared flop, so the
floorplan's timing repair would chase its recovery checks. A flow hook takes the clear pins out
of timing before the floorplan and puts them back at its end (`syn/floorplan_untime_clears.tcl`
and `syn/floorplan_time_clears.tcl`), so only data pins are timed before placement.

A unit passes when every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at either corner, and the equivalence checker proves the routed netlist equal
to the RTL. `PNR_EQUIV_RESET=rst_ni` starts that proof from the reset instead of pairing the
registers of the two designs without one. At the end of the flow, `syn/final_report.tcl` writes the worst slack of each corner
and the count of unrouted nets into `6_signoff.rpt`, and the failing and worst paths of each
corner into `6_failing_*.rpt` and `6_worst_*.rpt`. `syn/pnr_check.py` reads that file and the
flow's metrics and fails on a missing file, section or line it cannot parse. Everything lands in
`build/pnr/<unit>/`, with the summary in `summary.txt`.

### Layout results

Measured with `make pnr PNR_UNIT=<unit>` on the commit of each row. A unit passes when every net
is routed, the router reports no DRC violation, no setup or hold slack is negative at the slow
or fast corner, and the routed netlist is proved equal to the RTL. Slacks are in ns, and
[tools/README.rst](tools/README.rst) has the worst paths, run times and memory. We sign the
block off unit by unit: each unit's layout carries its own equivalence proof, and the layout
of the whole block adds the timing of the paths between units, which a unit run only sees
against the budgets of its ports.

| Unit | Commit | Cells | Macros | Area (um²) | Util. | Setup slow | Hold slow | Setup fast | Hold fast | DRC | Equivalence |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| kt_top | 968afe5 | 942,361 | 19 | 14,291,900 | 48.0 % | +0.021 | +0.575 | +4.005 | +0.172 | 0 | no answer |
| kt_seq | 268d01a | 329,780 | 0 | 5,004,130 | 50.3 % | +0.765 | +0.479 | +4.282 | +0.144 | 0 | not proved |
| kt_fin | 8cf01c1 | 259,228 | 6 | 3,440,660 | 45.0 % | +0.392 | +0.588 | +1.923 | +0.167 | 0 | proved |
| kt_lsq | 8cf01c1 | 97,667 | 0 | 1,565,160 | 53.5 % | +1.449 | +0.306 | +4.537 | +0.169 | 0 | proved |
| kt_regs | 055959c | 98,224 | 0 | 1,555,570 | 50.0 % | +0.425 | +0.180 | +1.947 | +0.153 | 0 | proved |
| kt_capture | 90336ac | 9,013 | 0 | 140,511 | 52.9 % | +3.468 | +0.318 | +5.323 | +0.169 | 0 | proved |
| kt_stamp | 90336ac | 17,955 | 0 | 297,324 | 56.7 % | +1.233 | +0.359 | +2.242 | +0.192 | 0 | proved |
| kt_stamp_merge | 90336ac | 17,757 | 0 | 282,787 | 54.0 % | +2.135 | +0.283 | +4.771 | +0.168 | 0 | proved |
| kt_calib | d63406c | 5,581 | 5 | 70,796 | 42.2 % | +2.290 | +0.363 | +4.845 | +0.148 | 0 | proved |
| kt_dma | cf4caaf | 43,171 | 8 | 661,088 | 46.6 % | +0.216 | +0.250 | +1.812 | +0.060 | 0 | proved |
| kt_timebase | ea4e656 | 21,902 | 0 | 334,212 | 53.3 % | +0.938 | +0.491 | +2.149 | +0.181 | 0 | proved |
| kt_stats | 8cf01c1 | 44,765 | 0 | 700,667 | 50.5 % | +2.357 | +0.323 | +4.859 | +0.169 | 0 | proved |

The final RTL is that of 268d01a. Since ea4e656 it changed only in kt_regs' commit check
(the moved-channel term of STREAM) and kt_seq's time interval class, so kt_regs, kt_seq and the
whole block were laid out again; kt_regs' row ran on 055959c, whose kt_regs files are the
final ones, and the whole block's on 968afe5, whose RTL is the final one. kt_timebase is
unchanged since ea4e656. Since cf4caaf the RTL changed in kt_timebase, kt_seq, kt_top's wiring
of three strobes into kt_seq and kt_pkg's close record, which only kt_seq uses. The units laid
out on 90336ac and cf4caaf have the same files as the final RTL apart from that record type.
kt_calib, kt_fin, kt_lsq and kt_stats have not changed since their rows' commits except for a
comment in kt_lsq, and they use none of the kt_pkg types that changed since (the arm tag, whose
tick number grew from 26 to 28 bits, and kt_seq's close record).
kt_capture, kt_stamp and kt_stamp_merge are laid out by themselves and sit in kt_top as one and
four instances. Cells and area count the layout's buffers, tie and
filler-free cells, and the macros are counted apart.

In a unit run every port that faces another unit has the host buses' budget, so the worst
paths of the units start at input ports. kt_fin's worst path alone was +0.026 ns on d63406c,
mostly hold repair on `job_valid_i`, whose minimum input delay of 0.1 ns is below the hold
margin; with its read data registered it is +0.392 ns. Hold slack at the fast corner ends
between 0.060 ns (kt_dma) and 0.192 ns, below the 0.2 ns margin that the repair aims
at, but positive everywhere. The whole block's first layout of the final RTL, with a hold
margin of 0.2 ns, ended at -0.022 ns of hold at the fast corner, from kt_dma's result packer
into a data input of its result FIFO macro (setup +0.704 ns slow), so the whole block now aims
its repair at 0.3 ns; the second run passes with +0.172 ns there and +0.021 ns of setup at the
slow corner, from the front-end tap input `fe_taps_i` into kt_capture's count.

### Gate-level simulation

`make gls` runs the netlist of the last `make synth` of kt_top in the simulator with the PDK's
cell models (`libs.ref/sg13g2_stdcell/verilog`), with their timing off and every register
starting from an unknown value. `make gls SYNTH_DIR=<folder>` runs another netlist of kt_top
kept there as `kt_top.v`, such as the routed `6_final.v` of `make pnr PNR_UNIT=kt_top`. It runs
two tests:

- the top-level test `GLS_TEST` (`recip_one` by default) on the unchanged top-level testbench,
  with `dv/gls/kt_top.sv` standing in for kt_top around the netlist. The cover points and
  properties that are bound into RTL modules are left out, and only tests with the default
  parameters can run, because the netlist is built with them;
- `dv/gls/tb_gls_reset.sv`, which holds every input idle and known, asserts `rst_ni` for
  8 cycles and then checks for 200 cycles that every control output is known.

The control outputs are `pready_o`, `pslverr_o`, `irq_o`, `awvalid_o`, `wvalid_o`, `bready_o`,
`fe_arm_o`, `fe_fall_o`, `fe_cal_o` and `fe_disarm_o`. The data outputs count only under their
valid or ready and are printed but not checked: `prdata_o`, the AXI address fields (`awid_o`,
`awaddr_o`, `awlen_o`, `awsize_o`, `awburst_o`, `awlock_o`, `awcache_o`, `awprot_o`), `wdata_o`,
`wstrb_o` and `wlast_o`. After reset `wdata_o` is unknown, and the other data outputs are known.

| Test | Result | Measured by |
| --- | --- | --- |
| `recip_one`, seed 1, on the routed kt_top of `make pnr PNR_UNIT=kt_top` (`6_final.v`, 942,361 cells, RTL of commit 268d01a, the final one) | passed, 7,576 checks | `make gls SYNTH_DIR=...` |
| Control outputs known after reset, on the same routed netlist | passed, 2,000 checks | `make gls SYNTH_DIR=...` |
| `recip_one`, seed 1, on the synthesized kt_top (718,132 cells, RTL of commit 268d01a) | passed, 7,576 checks | `make gls` |
| Control outputs known after reset, on the same netlist | passed, 2,000 checks | `make gls` |
| `recip_one`, seed 1, on the routed kt_top (929,249 cells, RTL of commit ea4e656) | passed, 7,576 checks | `make gls SYNTH_DIR=...` |
| `recip_one`, seed 1, on the synthesized kt_top (718,306 cells, RTL of commit ea4e656) | passed, 7,576 checks | `make gls` |
| `recip_one`, seed 1, on the synthesized kt_top (710,145 cells, RTL of commit cf4caaf) | passed, 7,576 checks | `make gls` |
| Control outputs known after reset, on the same netlist | passed, 2,000 checks | `make gls` |
| `recip_one`, seed 1, on the synthesized kt_top (698,003 cells, RTL of commit 644fbd5) | passed, 7,576 checks | `make gls` |
| Control outputs known after reset, on the same netlist | passed, 2,000 checks | `make gls` |
| `recip_one` and the reset test on the netlist of commit f7892b0 (696,850 cells) | passed, 7,576 and 2,000 checks | `make gls` |
| `recip_one`, seed 1, on the netlist of commit d63406c (654,528 cells) | passed, 7,572 checks | `make gls` |
| `stats_smallest`, seed 124, and `stats_large`, seed 125, on the same netlist (`GLS_TEST`, `GLS_SEED`) | passed, 9,388 and 115,883 checks | `make gls` |
| Control outputs known after reset, on the same netlist | passed, 2,000 checks | `make gls` |
| `recip_one` and the reset test on the netlist of commit ade5534 (654,950 cells) | passed, 7,572 and 2,000 checks | `make gls` |

