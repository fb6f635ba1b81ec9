# Korat-TIC

## Build and test

The flow needs GNU make, Python 3, a C compiler, Verilator 5.052, slang, Verible, and the
team's simulator and synthesis tool; [tools/README.rst](tools/README.rst) names the tools,
their versions and the step each one runs. `make check-tools` tells what is missing. Synthesis
also needs the IHP SG13G2 PDK below `$PDK_ROOT`.

CI runs the test command below from a clean clone (`.ci/run`):

```
make lint test elab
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

Mutation testing uses two scripts. `dv/mutants/draw UNIT COUNT [TEST]` draws lines of logic
of a unit with `shuf` from a fixed seed and appends one fault per line to
`dv/mutants/mutants.tsv`, and `make mutants` applies each row to a copy of `rtl/` below
`build/mutants/` and runs the row's test. A row is killed when the test fails. A row whose
line has changed or that does not build is reported and not counted, and a survivor fails the
run unless its waiver column gives the reason.

## Layout

The layout starts from the synthesized netlist and the constraints in `syn/kt_top.sdc`: one
96 MHz clock on `clk_i` and separate minimum and maximum delays on every port, with `rst_ni`
as an asynchronous input. The SRAM macros are IHP's `RM_IHPSG13_1P_*` and `RM_IHPSG13_2P_*`
from `$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram`. The RAM wrappers `kt_ram_1p` and
`kt_ram_2p` pick them by depth and width, and `build/synth/area.rpt` lists those a netlist
uses. The place-and-route configuration is not in the repository yet, so there is no
`make pnr`.
