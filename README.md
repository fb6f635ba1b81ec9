# Korat-TIC

Korat-TIC is the digital core of a four-channel timer/counter for IHP SG13G2 at 96 MHz. It arms
four front-end macros (comparator, prescaler, Gray event counter and a 256-tap delay line),
turns their tap snapshots and event counts into 64-bit timestamps, runs a measurement on every
gate of every channel without dead time, and reports to a host over APB4. Settings change only
through atomic, epoch-numbered commits at gate boundaries.

The specification is [doc/interface.rst](doc/interface.rst); the design review with its
failing cases is [doc/design_review.rst](doc/design_review.rst), and the test plan is
[doc/test_plan.rst](doc/test_plan.rst).

```
            +-----------+  commit, epoch           +--------------------+
 APB4 ----->|  kt_regs  |------------------------->|    kt_timebase     |----> fe_arm/disarm[4]
 irq  <-----|  shadow,  |<---- switch -------------| coarse count, ticks|
            |  active   |                          | arms and tags      |
            +-----------+                          +--------------------+
              ^      ^  markers                              | tags
              |      |                                        v
              |      |      fe_valid/taps/count[c] -----> kt_capture x4 ----> (kt_calib histogram,
              |      |                                        |                 not built)
              |      |                                        v
              |      +------------------------------- kt_stamp: fine lookup <--- kt_calib tables
              |                                               | stamps
              |                                               v
              |  results                                    kt_seq ---- jobs ----> kt_fin
              +---------------------------------------------------------------------+
```

## What works

- Four channels, each armed on every tick of its own schedule (S from 1 us to 1 s, G up to
  2^30 samples, gates from 10 us to 1,000 s), with deferral and merging of late ticks, a
  no-signal timeout and the reset rules towards the macros.
- Capture: a pipelined 256-tap count that absorbs bubbles, overrange detection, Gray decode,
  48-bit event-count extension with the spacing flag, and in-order pairing of every response
  with its arm's tag.
- Timestamps of 48 coarse and 16 fraction bits with the coarse/fine seam, from the nominal
  linear fine table (every stamp is flagged uncalibrated until calibration is built).
- Reciprocal frequency and period per gate, with the closing stamp of one gate opening the
  next. kt_fin returns f and 1/f as correctly rounded binary64 and the fractional deviation
  from the nominal frequency as signed fixed point, with partial, no-signal, no-data, short,
  gap, uncalibrated, clamp, spacing and saturation flags.
- The register bank: shadow and active copies of every setting, commits validated against
  every rule of the specification (PSLVERR with a refusal code), several commits pending on
  disjoint channels, epochs, shadow locks, kt_fin queue reservations, sticky W1C status, the
  interrupt line and tear-free result windows. The C register header is
  [sw/kt_regs.h](sw/kt_regs.h).

## Not built yet

These units and modes are specified but not in `kt_top` yet, and commit validation refuses
what would need them:

- kt_lsq and the regression mode, kt_stats and the statistics window, kt_dma and the AXI4
  ring writer (the AXI port is held idle), the four-way merge and the record stream.
- The calibration engine of kt_calib (histogram, table builder, checks, swap and background
  recalibration; the fine tables are written by nothing yet) and calibration arms.
- The pulse width mode, and gated totalize gated by the partner's edges. Ratio, time
  interval, gated totalize on the own schedule, raw streaming and arming from the partner
  are accepted by commit validation.
- The RMS residual and the statistics jobs of kt_fin.

## Measured results

Figures from the last full runs; each names the make target that measured it.

| Figure | Value | Measured by |
| --- | --- | --- |
| Tests, unit and top level, under the simulator and Verilator | 66 passed, 0 failed (8 unit testbenches and 25 top-level runs of 21 tests, each under both simulators) | `make test` |
| Lint checks (Verilator `-Wall` and slang, design and testbenches) | 20 of 20 checks pass | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | `make elab` |
| Mutants of the landed units | 21 rows: 19 killed, 1 proved equivalent, 1 waived | `make mutants` |
| Worst setup slack at 96 MHz, slow corner (1.08 V, 125 C), synthesis report | +0.601 ns | `make synth` |
| Same, the synthesis tool's layout estimate | +0.31 ns | `make synth` |
| Cells, registers, area after synthesis | 175,224 cells, 33,995 registers, 2.97 mm² | `make synth` |
| kt_fin reciprocal job, latency from acceptance to result | 142 cycles | kt_fin unit testbench |
| kt_fin sustained rate, two recurrence units | 52.3 cycles per reciprocal job | kt_fin unit testbench |

Synthesis builds the netlist for 80 % of the clock period and times it at the full period;
[tools/README.rst](tools/README.rst) gives the reason. The netlist holds no SRAM macro yet:
nothing writes the fine tables until the calibration engine is built, so synthesis removes
them. No layout has been run, so no slack
after place and route, no hold figure at the fast corner and no equivalence check of a routed
netlist exist yet. The requirements' precision targets (20 ps RMS and 70 ps worst-case
single-shot error, regression precision, reconfiguration and streaming) need calibration,
kt_lsq, kt_dma and the stream, and have not been measured.

## Known issues

- Synthesis meets 96 MHz only with its 80 % margin. Without it, kt_seq's difference from the
  gate's opening stamp into its job queue misses by 0.60 ns, and a few paths of kt_regs miss.
- No place and route, fast-corner hold check, equivalence check of a netlist or gate-level
  simulation has been run (`make pnr` does not exist yet).
- Coverage and formal targets are not set up yet; they join once every unit runs at the top
  level.
- The STREAM refusal code cannot be reached while pulse width is not built (a stream of one
  capture per tick always meets the budget), so no test covers it yet. ROOM is not reached at
  the top level, where reservations never came above 3 of 8; kt_regs' unit testbench covers
  it.
- Mutant M011 (a table read for a code above the highest calibrated code) is waived as
  equivalent at the ports without a proof; the clamp discards that read.
- When the calibration engine is built, a spacing flag that ends on a calibration response
  must be carried to the next stamp; kt_capture does not do that yet.
- The testbench clock is 10.417 ns while FTB is 96,000,000 Hz, so measured frequencies read
  3.2e-5 high against the true input; the result checks use the model, which is exact, but a
  precision script must use the testbench period.
- The edge-near-clock tests rest on the macro model's 3 ps metastability window.
- The full setting ranges (S to 96,000,000 cycles, G to 2^30, timeouts to 2^32 - 1) are
  accepted and every counter is sized for them, but simulation has run only short intervals
  and gates (S and G each up to about a thousand in the listed tests).

## Build and test

The flow needs GNU make, Python 3, a C compiler, Verilator 5.052, slang, Verible, and the
team's simulator and synthesis tool; [tools/README.rst](tools/README.rst) names the tools,
their versions and the step each one runs. `make check-tools` tells what is missing. Synthesis
also needs the IHP SG13G2 PDK below `$PDK_ROOT`.

CI runs the test command below from a clean clone (`.ci/run`):

```
make lint test elab mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design (`rtl/kt_top.f`, read with the behavioral SRAM models) and on every testbench file list. Waivers and their reasons are in `lint/`. |
| `make test` | Every unit testbench (`dv/unit/<unit>/`) and every top-level test of `dv/tests/top_tests.txt` under the simulator, then the same testbenches built and run by Verilator. It ends with a line `N passed, N failed`. |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets. |
| `make synth` | Full synthesis of `kt_top` at the slow corner (1.08 V, 125 C) with `syn/kt_top.sdc`. The netlist and the timing, area and memory reports go to `build/synth/`, and a summary of worst slack, cell count and area is printed at the end. Not part of CI. |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`, each on its own copy of `rtl/`. |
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
lines of logic of a unit, CONTROL of them control logic, with `shuf` from a fixed seed and
appends one fault per line to `dv/mutants/mutants.tsv`. `make mutants` applies each row to a
copy of `rtl/` below `build/mutants/` and runs the row's test, `MUTANT_JOBS` rows at once
(`TEST_JOBS` by default). A row is killed when the test fails. A row whose line has changed
or that does not build is reported and not counted, and leaves the table. A survivor fails
the run unless its waiver column gives the reason (two rows at most) or names a miter in
`dv/mutants/equiv/` that the formal tool proves.

## Layout

The layout starts from the synthesized netlist and the constraints in `syn/kt_top.sdc`: one
96 MHz clock on `clk_i` and separate minimum and maximum delays on every port, with `rst_ni`
as an asynchronous input. The SRAM macros are IHP's `RM_IHPSG13_1P_*` and `RM_IHPSG13_2P_*`
from `$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram`. The RAM wrappers `kt_ram_1p` and
`kt_ram_2p` pick them by depth and width, and `build/synth/area.rpt` lists those a netlist
uses. The place-and-route configuration is not in the repository yet, so there is no
`make pnr`.
