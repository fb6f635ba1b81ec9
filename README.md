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
  INCR bursts, at most four outstanding, heads after OKAY, watermarks, loss counts, error stop
  per ring and ring changes that drain first and keep OLD_HEAD.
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
  follows a wait for an edge is within the sizes of kt_seq's, kt_lsq's and kt_fin's queues.
- Time interval keeps the measurement that waits when a commit moves A to another partner: until
  A's switch record, a current record of the old partner still answers it, and the new
  partner's records leave it alone.
- The job path into kt_fin: each source (kt_seq, kt_lsq, kt_stats) hands a job over through one
  staging register, and kt_fin copies it 64 bits per cycle into a 32-entry store of six
  two-port SRAM macros. A channel's results leave in gate order across every mode switch:
  kt_seq holds a new-mode job behind the channel's older kt_lsq jobs, and kt_lsq holds a
  new-mode close behind the channel's older kt_seq job, each hold delaying only that channel.

## Measured results

Figures from the last runs; each names the make target that measured it.

| Figure | Value | Measured by |
| --- | --- | --- |
| Tests, unit and top level, under the simulator and Verilator | 236 passed, 2 failed; the failures are the kt_fin_budget unit testbench under both simulators, which shows design review R6-2 (listed in `dv/tests/known_fail.txt`) | `make test` |
| Lint checks (Verilator `-Wall` and slang, design and testbenches) | 38 of 38 checks pass | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | `make elab` |
| Formal proofs (bounded) | commit bookkeeping, depth 24, and the two-channel merge, depth 22: both pass | `make formal` |
| Mutants, 55 rows | 52 killed, 3 proved equivalent by miters (M011, M021, M030), none survived or waived | `make mutants` |
| Line and branch coverage of `rtl/` | 99.7 % of 3,737 line points and 99.5 % of 4,355 branch points hit (Verilator's coverage points, goal 90 %) | `make coverage` |
| Test plan cover points | 55 of 55 hit, none excluded | `make coverage` |
| Single-shot resolution, taps of 27 to 63 ps, 2^20 hits (targets 20 ps RMS, 70 ps worst) | met on the RTL of commit ade5534: 14.68 ps RMS and 35.28 ps worst case over 2,000 calibrated stamps | `make resolution SIMULATOR=verilator` |
| Regression precision, 100 gates of 200 us at 1 us sampling (target 1.25 sigma_t sqrt(12/N)/tau, 2.242e-8 with sigma_t = 14.68 ps) | met on commit 395c8bb with 2^20-hit tables at eight generic inputs in two runs: spread 1.861e-8, 1.813e-8, 1.688e-8 and 1.302e-8 at 7.31, 13.17, 2.72 and 4.41 MHz (seed 61), and 1.978e-8, 1.586e-8, 1.877e-8 and 1.432e-8 at 2.72, 11.62, 19.74 and 5.38 MHz (seed 62); the near-commensurate input of DR-13 was not in these runs | `make precision SIMULATOR=verilator` |
| Streaming, four channels at 1 MS/s, memory at one beat in four with stalls up to 5 us | met on the RTL of commit ade5534: 416,684 records in 10 million cycles, none lost; highest fill 976 of 65,536 bytes in the stream ring and 44 of 256 records in the stream FIFO (read inside kt_dma by the testbench) | `make streaming SIMULATOR=verilator` |
| Reconfiguration, 1,000 random commits under full streaming load, drawing every mode and pairing the specification accepts (targets zero lost, duplicated or mis-epoched records and zero gap between gates) | met on commit ade5534: 1,000 commits accepted (590 ROOM refusals written again; 165 of gate-by-partner totalize, 38 of pulse width on the partner's schedule), 40,380 stream records checked against the model with none lost, duplicated or mis-epoched and no overflow record; every switch opened gate 0 on the closing stamp; 442 gap flags, all of kinds the specification makes; 296 pulse width results replayed, and none of 196 time interval results has an interval past the holdoff plus one period of B | `make reconfig` |
| kt_fin job time with an empty queue, copy and read included | reciprocal 172 cycles, regression 357, statistics block 294 | `make test TESTS=kt_fin` |
| kt_fin load at the budget (8 jobs per 960 cycles, each source at its hand-over spacing) | 24 windows in 22,987 cycles (957.8 per window), worst queue occupancy 8 of 16 | `make test TESTS=kt_fin` |
| Worst setup slack at 96 MHz, slow corner, synthesis report (aim +0.3 ns) | +0.289 ns on commit d63406c, no failing endpoint (kt_seq's pulse width span); +0.009 ns on ade5534 at kt_stats' limb multiplier before its column sums were split | `make synth` |
| Same, the synthesis tool's layout estimate | +1.52 ns on commit d63406c | `make synth` |
| Cells, registers, area after synthesis | 654,528 cells, 116,276 registers, 12.43 mm² on commit d63406c (617,237, 108,500 and 14.69 mm² before the new job store, on e653e8d) | `make synth` |
| SRAM macros in the netlist | 1 single-port 256x32, 14 two-port 256x32, 4 two-port 512x16 | `make synth` |

The test, lint, elab, formal, mutant and coverage figures come from `.ci/run` on a clean clone
of commit ade5534 (1,659 s for the make targets). [tools/README.rst](tools/README.rst) gives
each unit's worst endpoint, cells and registers. The layouts, their equivalence proofs and the
gate-level runs are in the Layout section below.

## Known issues

This state is not a release. The open items below include two high-severity faults of the job
path into kt_fin.

- kt_fin's budget covers one gate per channel per 960 cycles, but a no-signal record can close a
  gate at every tick (design review R6-2, high, not fixed). Four regression channels whose input
  misses every third pulse at S = 96 bring more full jobs than the three units can run, and a job
  finds the queue full near cycle 3,400 of the kt_fin_budget unit testbench, which is listed in
  `dv/tests/known_fail.txt`.
- Pass-through jobs of pulse width channels that close a no-signal gate at every tick wait behind
  one long regression job for in-order retirement, so more than 8 ordinary entries are in use
  and a commit that ROOM accepted can meet a full queue (R6-4, high, not fixed, no test).
- A channel's results stay in gate order across a switch out of regression, but not across a
  switch into regression, where the new mode's first kt_lsq job can overtake a kt_seq job of the
  old mode that waits at the staging register (R6-3, no test reaches it).
- A record of time interval A's old partner that reaches kt_seq after A's switch cycle is not
  seen, so the measurement waiting then is lost without a count (R7-3, stated in the
  specification). The check for skipped B edges also leaves out a late B stamp whose skipped
  edges all lie before A's stamp.
- Whole jobs still wait in flop queues in front of kt_fin's staging hand-over: kt_seq's four
  channel queues (8,176 flops), kt_lsq's sample queues, which carry the job meta with every
  sample (7,888), and the pulse width operand queues, now three entries per channel (2,688).
  Only kt_fin's store has moved to SRAM (six two-port macros instead of 72 single-port ones).
  kt_stats' result queue keeps only the fields its engine reads (1,744 flops). Making it
  smaller would need a bound on the clean results waiting in it, which is not established, and
  a two-port SRAM macro is larger than the whole queue.
- At full load a window of eight jobs takes 957.8 of its 960 cycles in the kt_fin unit
  testbench, so the budget has little margin, and the bound on kt_fin's results over spans
  longer than a run of six, which kt_stats' result queue relies on, is not checked by an
  assertion (R6-1).
- Synthesis meets 96 MHz with +0.289 ns at commit d63406c, short of the aim of 0.3 ns. The two
  endpoints under it are kt_seq's pulse width spans (channel 1 at +0.289 ns, channel 3 at
  +0.308 ns), whose RTL is unchanged since ade5534, where another endpoint of the same
  subtractor read +0.251 ns. Every other unit keeps at least +0.66 ns, but the worst paths move
  by a few tenths of a nanosecond between runs.
- The routed kt_top is not proved equal to its RTL. On 6d850a7 the equivalence checker gave
  no answer after 32 minutes, because it found no relation between the registers of the two
  netlists, and on d63406c it gave the same answer after 45 minutes. A trial on the netlist of
  6d850a7 that held the reset for two cycles ran out of its 30 minutes. The synthesis hints that
  should guide the checker were not read in any run, because they name the SRAM macros without
  defining them, and the unit proofs pass without them. Apart from the proof, the whole block's
  layout passes on d63406c, with setup +0.329 ns at the slow corner (from the input
  `fe_taps_i`) and hold +0.062 ns at the fast corner.
- kt_lsq and kt_seq were last laid out alone on older RTL (commit 3a2ae52, and c23c903 for
  kt_seq). Hold slack at the fast corner ends between 0.062 ns (the whole block) and 0.185 ns
  in the layouts of d63406c, below the 0.2 ns margin that the repair aims for. kt_fin alone
  meets setup at the slow corner by only 0.026 ns, on an input path that hold repair
  lengthened.
- The reference model predicts ROOM exactly, but it takes the cycles in which kt_fin receives a
  job and presents a result from a probe inside kt_top, because the ports do not show them, so
  those cycles are not checked independently.
- The stop's two guards against a trigger in w + 1 (R7-6) are redundant in kt_timebase, so a
  fault in one of them alone is not caught by mode_pulse_stop_trigger. A counted
  channel of gate-by-partner totalize whose partner keeps timing out gets no calibration arms,
  and a probe that lets a triggered channel calibrate ahead of a deferred tick was not caught,
  because no test reaches that case.
- Regression precision leaves the least margin at inputs that sample few phases of the clock in
  a gate (2.72 MHz: 1.688e-8 and 1.978e-8 in two runs against 2.242e-8). The near-commensurate
  input of DR-13 was last scored with 2^16-hit tables (1.271e-7, a stated limitation). Single-shot
  resolution is measured on channel 0 only, and in one precision run channel 3's table bowed by
  up to 23 ps (19.9 ps RMS), likely because the testbench's calibration oscillator moves only
  0.04 of its period between calibration slots.
- The precision figures come from runs on commit 395c8bb, before the job path, the tick number
  and the pipelined arithmetic were merged. Those changes do not touch the stamp path, and
  kt_fin's results are checked bit for bit in the unit and top tests, but the two precision runs
  (about 50 minutes each) were not repeated on the final RTL.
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
(the number of cores by default). A row is killed when the test fails. A row whose line is
gone leaves the table and a new draw replaces it. A survivor fails the run unless its waiver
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
| Hold margin | 0.2 ns (`HOLD_SLACK_MARGIN`) |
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
to the RTL. At the end of the flow, `syn/final_report.tcl` writes the worst slack of each corner
and the count of unrouted nets into `6_signoff.rpt`, and the failing and worst paths of each
corner into `6_failing_*.rpt` and `6_worst_*.rpt`. `syn/pnr_check.py` reads that file and the
flow's metrics and fails on a missing file, section or line it cannot parse. Everything lands in
`build/pnr/<unit>/`, with the summary in `summary.txt`.

### Layout results

Measured with `make pnr PNR_UNIT=<unit>` on the commit of each row. A unit passes when every net
is routed, the router reports no DRC violation, no setup or hold slack is negative at the slow
or fast corner, and the routed netlist is proved equal to the RTL. Slacks are in ns, and
[tools/README.rst](tools/README.rst) has the worst paths, run times and memory.

| Unit | Commit | Cells | Macros | Area (um²) | Util. | Setup slow | Hold slow | Setup fast | Hold fast | DRC | Equivalence |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| kt_top | 6d850a7 | 848,818 | 19 | 12,862,000 | 47.1 % | +0.627 | +0.381 | +3.992 | +0.114 | 0 | no answer |
| kt_top | d63406c | 843,709 | 19 | 12,878,800 | 47.1 % | +0.329 | +0.258 | +4.027 | +0.062 | 0 | no answer |
| kt_capture | d63406c | 8,944 | 0 | 139,594 | 53.2 % | +3.439 | +0.387 | +5.306 | +0.175 | 0 | proved |
| kt_stamp | d63406c | 17,499 | 0 | 293,145 | 56.1 % | +1.590 | +0.280 | +2.380 | +0.178 | 0 | proved |
| kt_stamp_merge | d63406c | 17,224 | 0 | 283,553 | 54.7 % | +2.381 | +0.347 | +4.876 | +0.179 | 0 | proved |
| kt_calib | d63406c | 5,581 | 5 | 70,796 | 42.2 % | +2.290 | +0.363 | +4.845 | +0.148 | 0 | proved |
| kt_regs | d63406c | 95,022 | 0 | 1,533,040 | 49.3 % | +0.543 | +0.370 | +1.969 | +0.133 | 0 | proved |
| kt_dma | d63406c | 43,985 | 8 | 670,488 | 47.2 % | +0.144 | +0.412 | +1.798 | +0.100 | 0 | proved |
| kt_timebase | d63406c | 17,236 | 0 | 262,056 | 54.6 % | +0.420 | +0.352 | +2.173 | +0.185 | 0 | proved |
| kt_stats | d63406c | 44,875 | 0 | 703,846 | 50.5 % | +2.663 | +0.314 | +4.981 | +0.179 | 0 | proved |
| kt_fin | d63406c | 257,715 | 6 | 3,423,220 | 45.5 % | +0.026 | +0.406 | +1.860 | +0.114 | 0 | proved |
| kt_lsq | 3a2ae52 | 91,480 | 0 | 1,466,740 | 53.9 % | +1.025 | +0.626 | +4.296 | +0.168 | 0 | proved |
| kt_seq | c23c903 | 245,203 | 0 | 3,913,002 | 50.4 % | +1.441 | +0.551 | +4.589 | +0.158 | 0 | proved |

The kt_lsq and kt_seq rows come from their last runs, before the RTL that is now being rebuilt.
In a unit run every port that faces another unit has the host buses' budget, so the worst
paths of the units start at input ports. kt_fin's worst path (+0.026 ns) is mostly hold repair
on `job_valid_i`, whose minimum input delay of 0.1 ns is below the hold margin. The paths
between units are timed only in the whole-block run. The hold slack at the fast corner ends
between 0.062 ns (the whole block, into a stream FIFO macro of kt_dma) and 0.185 ns in the runs
on d63406c, below the 0.2 ns margin that the repair aims at, but positive everywhere. The run of
kt_top on d63406c stopped at the GDS merge when the machine's disk was full, and the merge, the
pass check and the proof were then run alone on its results.

### Gate-level simulation

`make gls` runs the netlist of the last `make synth` of kt_top in the simulator with the PDK's
cell models (`libs.ref/sg13g2_stdcell/verilog`), with their timing off and every register
starting from an unknown value. It runs two tests:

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
| `recip_one`, seed 1, on the synthesized kt_top (654,528 cells, RTL of commit d63406c) | passed, 7,572 checks | `make gls` |
| `stats_smallest`, seed 124, and `stats_large`, seed 125, on the same netlist (`GLS_TEST`, `GLS_SEED`) | passed, 9,388 and 115,883 checks | `make gls` |
| Control outputs known after reset, on the same netlist | passed, 2,000 checks | `make gls` |
| `recip_one` and the reset test on the netlist of commit ade5534 (654,950 cells) | passed, 7,572 and 2,000 checks | `make gls` |

