#!/usr/bin/env python3
"""Scores the regression precision run against the single-shot error of the resolution run.

For every channel the fractional frequency error of each gate is the design's value0, taken
back to the testbench clock, against the input's true rate. Its spread (standard deviation
over the gates) must stay within 1.25 * sigma_t * sqrt(12 / N) / tau, where N is the samples
of a gate, tau its length and sigma_t the RMS single-shot error that the resolution run
measured. Channels listed with --limitation are scored and printed apart, and do not decide
the outcome.

The run also dumps its stamps and the macro model's captures, and a second table breaks each
spread down. Every gate is found in the stamps from its own open_ts and sample count, and its
closing stamp must be the next gate's opening stamp. Its value0 must equal the regression over
exactly those stamps, computed from exact integer sums and rounded once, and the stamps' float
fit must agree within 1e-11. A gate that cannot be found or reproduced fails the run, whatever
the channel. Every stamp's error against its true edge time is split into the mean error of its
tap code over the run (the table's own error, which repeats wherever the code comes back) and
the rest (the spread of edges within a bin). Each part is fitted over the gates like the stamps
themselves. These parts, and the single-shot error of each channel's stamps, are informative
and do not decide the outcome.
"""
import argparse
import csv
import json
import re
import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

MARGIN = 1.25
RESULT = re.compile(r"^RESULT (\S+) checks=(\d+) errors=(\d+)\s*$", re.M)
HITS = re.compile(r"calibration: background \d+, 2\^(\d+) hits")
TARGET_LOG2_HITS = 20
FLAG_UNCAL = 1 << 5
FLAG_CLAMP = 1 << 6


def binary64(bits):
    return struct.unpack("<d", struct.pack("<Q", bits))[0]


def read_rows(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def slopes(x, t, windows):
    """Least-squares slope of t on x over each (first, last) window of samples."""
    result = []
    for first, last in windows:
        xs = x[first:last + 1]
        ts = t[first:last + 1]
        xs = xs - xs.mean()
        result.append(float(np.dot(xs, ts - ts.mean()) / np.dot(xs, xs)))
    return np.array(result)


def exact_value0(counts, ts, first, last, ftb):
    """value0 of the gate from exact integer sums, rounded once to binary64."""
    xs = [counts[i] - counts[first] for i in range(first, last + 1)]
    times = [(ts[i] - ts[first]) % (1 << 64) for i in range(first, last + 1)]
    n = len(xs)
    sum_x = sum(xs)
    sum_t = sum(times)
    dxx = n * sum(x * x for x in xs) - sum_x * sum_x
    dxt = n * sum(x * t for x, t in zip(xs, times)) - sum_x * sum_t
    return float(Fraction(ftb * 65536 * dxx, dxt)) if dxt > 0 else float("nan")


def breakdown(folder, by_channel, gate_count, latency):
    """Splits every channel's spread into the table's error and the spread within bins."""
    problems = []
    try:
        stamps = read_rows(folder / "stamps.csv")
        captures = read_rows(folder / "captures.csv")
    except OSError as error:
        return [f"no breakdown: {error}"]
    true_edge = {}
    for row in captures:
        if row["cal"] == "0" and row["in_reset"] == "0":
            true_edge[(int(row["channel"]), int(row["sample_cycle"]))] = (
                float(row["elapsed_ps"]), float(row["edge_ps"]), int(row["count"]))

    print()
    print("Breakdown of the spread (stamp errors in ps, spreads as fractional frequency error)")
    print(f"{'Ch':<4}{'RMS':>7}{'Worst':>7}{'Table':>7}{'In bin':>7}{'Codes':>7}{'Exact':>7}{'value0':>11}"
          f"{'Stamps':>11}{'Table':>11}{'In bin':>11}{'White':>11}{'Rounding':>11}")
    for channel in sorted(by_channel):
        gates = by_channel[channel][:gate_count]
        period_ps = float(gates[0]["period_ps"])
        input_hz = float(gates[0]["input_hz"])
        ftb = int(gates[0]["ftb"])
        if "open_ts" not in gates[0]:
            problems.append(f"channel {channel}: the results dump has no open_ts, so the gates cannot be aligned")
            continue

        # the channel's stamps in order, each the sample of its response cycle
        rows = [row for row in stamps if int(row["channel"]) == channel]
        cycles = np.array([int(row["response_cycle"]) - latency for row in rows])
        codes = np.array([int(row["code"]) for row in rows])
        ts = [int(row["ts"]) % (1 << 64) for row in rows]
        position = {value: index for index, value in enumerate(ts)}

        # each gate from its own opening stamp and sample count
        windows = []
        for index, gate in enumerate(gates):
            first = position.get(int(gate["open_ts"]) % (1 << 64))
            last = None if first is None else first + int(gate["samples"]) - 1
            if first is None or last >= len(ts):
                problems.append(f"channel {channel} gate {gate['gate']}: its stamps are not in the stamp dump")
                break
            if index + 1 < len(by_channel[channel]):
                following = position.get(int(by_channel[channel][index + 1]["open_ts"]) % (1 << 64))
                if following != last:
                    problems.append(f"channel {channel} gate {gate['gate']}: the closing stamp (sample "
                                    f"{last - first + 1}) is not the next gate's opening stamp")
            windows.append((first, last))
        if len(windows) < len(gates):
            continue
        # a boundary stamp belongs to two gates and counts once
        used = np.unique(np.concatenate([np.arange(first, last + 1) for first, last in windows]))
        missing = [int(cycles[i]) for i in used if (channel, int(cycles[i])) not in true_edge]
        if missing:
            problems.append(f"channel {channel}: {len(missing)} stamps of the gates have no capture "
                            f"(first at sample cycle {missing[0]})")
            continue

        # every stamp's error against its true edge
        errors = np.zeros(len(ts))
        counts = [0] * len(ts)
        truth_time = np.zeros(len(ts))
        for i in used:
            elapsed, _, count = true_edge[(channel, int(cycles[i]))]
            # signed, since a stamp on the coarse/fine seam can lie after its sample cycle
            fine = ((int(cycles[i]) % (1 << 48)) * 65536 - ts[i]) % (1 << 64)
            if fine >= 1 << 63:
                fine -= 1 << 64
            errors[i] = elapsed - fine * period_ps / 65536.0
            counts[i] = count
            truth_time[i] = int(cycles[i]) * period_ps - elapsed
        stamp_time = truth_time + errors
        count_values = np.array(counts, dtype=np.float64)

        # the design's value0 against the regression over exactly the gate's samples
        measured = np.array([binary64(int(row["value0"])) for row in gates])
        exact = sum(exact_value0(counts, ts, first, last, ftb) == value
                    for (first, last), value in zip(windows, measured))
        if exact != len(gates):
            problems.append(f"channel {channel}: value0 is the regression over the gate's own stamps "
                            f"in only {exact} of {len(gates)} gates")

        # the table's error per code, and the rest within the bin
        table = {}
        for code in np.unique(codes[used]):
            table[code] = float(np.mean(errors[used][codes[used] == code]))
        table_part = np.array([table.get(code, 0.0) for code in codes])
        bin_part = errors - table_part

        period_true = 1e12 / input_hz
        design = measured / (ftb * period_ps * 1e-12) / input_hz - 1.0
        stamp_fit = period_true / slopes(count_values, stamp_time, windows) - 1.0
        table_fit = -slopes(count_values, table_part, windows) / period_true
        bin_fit = -slopes(count_values, bin_part, windows) / period_true
        unmatched = int(np.sum(np.abs(design - stamp_fit) > 1e-11))
        if unmatched:
            problems.append(f"channel {channel}: the stamps' fit reproduces value0 in only "
                            f"{len(gates) - unmatched} of {len(gates)} gates")
        samples = int(np.median([last - first + 1 for first, last in windows]))
        spacing = int(gates[0]["sample_cycles"])
        rms = float(np.sqrt(np.mean(errors[used] ** 2)))
        worst = float(np.max(np.abs(errors[used])))
        tau = (samples - 1) * spacing * period_ps * 1e-12
        white = rms * 1e-12 * np.sqrt(12.0 / samples) / tau
        distinct = np.median([np.unique(codes[first:last + 1]).size for first, last in windows])
        print(f"{channel:<4}{rms:>7.2f}{worst:>7.2f}{float(np.std(table_part[used])):>7.2f}"
              f"{float(np.std(bin_part[used])):>7.2f}{distinct:>7.0f}{exact:>7}"
              f"{float(np.std(design, ddof=1)):>11.3e}{float(np.std(stamp_fit, ddof=1)):>11.3e}"
              f"{float(np.std(table_fit, ddof=1)):>11.3e}{float(np.std(bin_fit, ddof=1)):>11.3e}"
              f"{white:>11.3e}{float(np.max(np.abs(design - stamp_fit))):>11.1e}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True, help="folder with sim.log and results.csv")
    parser.add_argument("--resolution", required=True, help="summary.json of the resolution run")
    parser.add_argument("--gates", type=int, default=100, help="gates scored per channel")
    parser.add_argument("--limitation", type=int, action="append", default=[],
                        help="channel scored as a stated limitation")
    parser.add_argument("--latency", type=int, default=4, help="FE_LATENCY of the run")
    args = parser.parse_args()
    folder = Path(args.dir)

    problems = []
    try:
        log = (folder / "sim.log").read_text(errors="replace")
        exit_code = (folder / "sim.exit").read_text()
        with open(folder / "results.csv", newline="") as handle:
            rows = list(csv.DictReader(handle))
        resolution = json.loads(Path(args.resolution).read_text())
    except (OSError, ValueError, csv.Error) as error:
        print(f"FAIL  precision: {error}")
        return 1
    code = exit_code.strip()
    match = RESULT.search(log)
    if code != "0":
        problems.append(f"the simulator exited with {code}")
    if not match or int(match.group(2)) == 0 or int(match.group(3)) != 0:
        problems.append("the simulation did not pass" if match else "no RESULT line in the simulation log")
    hits = HITS.search(log)
    if not hits:
        problems.append("no calibration line in the simulation log")
    elif int(hits.group(1)) < TARGET_LOG2_HITS:
        problems.append(f"calibrated with 2^{hits.group(1)} hits, and the target is set at 2^{TARGET_LOG2_HITS}")
    if "rms_ps_reported" not in resolution:
        print("FAIL  precision: the resolution run gave no RMS error, so sigma_t is not known")
        return 1
    if not resolution.get("passed"):
        problems.append("sigma_t comes from a resolution run that did not pass")
    sigma_s = resolution["rms_ps_reported"] * 1e-12

    by_channel = {}
    for row in rows:
        by_channel.setdefault(int(row["channel"]), []).append(row)

    print(f"sigma_t {sigma_s * 1e12:.2f} ps from the resolution run")
    print(f"{'Ch':<4}{'Input Hz':>16}{'Gates':>7}{'N':>6}{'tau us':>9}{'Mean':>12}{'Spread':>12}"
          f"{'Bound':>12}  Outcome")
    for channel in sorted(by_channel):
        gates = by_channel[channel][:args.gates]
        flags = np.array([int(row["flags"]) for row in gates])
        samples = np.array([int(row["samples"]) for row in gates])
        period_s = float(gates[0]["period_ps"]) * 1e-12
        ftb = float(gates[0]["ftb"])
        input_hz = float(gates[0]["input_hz"])
        measured = np.array([binary64(int(row["value0"])) for row in gates]) / (ftb * period_s)
        error = measured / input_hz - 1.0
        n = float(np.median(samples))
        tau = (n - 1.0) * float(gates[0]["sample_cycles"]) * period_s
        bound = MARGIN * sigma_s * np.sqrt(12.0 / n) / tau
        spread = float(np.std(error, ddof=1)) if len(gates) > 1 else float("nan")
        limitation = channel in args.limitation
        outcome = "meets" if spread <= bound else "misses"
        notes = []
        if len(gates) < args.gates:
            notes.append(f"only {len(gates)} gates")
        if np.any(flags & ~FLAG_CLAMP):
            notes.append("gates with flags other than clamp")
        if np.any(flags & FLAG_UNCAL):
            notes.append("uncalibrated stamps")
        print(f"{channel:<4}{input_hz:>16.3f}{len(gates):>7}{n:>6.0f}{tau * 1e6:>9.1f}{float(np.mean(error)):>12.3e}"
              f"{spread:>12.3e}{bound:>12.3e}  {outcome}{' (stated limitation)' if limitation else ''}"
              f"{'; ' + ', '.join(notes) if notes else ''}")
        if limitation:
            continue
        if notes:
            problems.append(f"channel {channel}: {', '.join(notes)}")
        if not spread <= bound:
            problems.append(f"channel {channel}: spread {spread:.3e} above {bound:.3e}")

    if not by_channel:
        problems.append("no gate results")
    else:
        problems += breakdown(folder, by_channel, args.gates, args.latency)
    if problems:
        for problem in problems:
            print(f"FAIL  precision: {problem}")
        return 1
    print("PASS  precision: every generic input within its bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
