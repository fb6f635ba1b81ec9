#!/usr/bin/env python3
"""Scores the regression precision run against the single-shot error of the resolution run.

For every channel the fractional frequency error of each gate is the design's value0, taken
back to the testbench clock, against the input's true rate. Its spread (standard deviation
over the gates) must stay within 1.25 * sigma_t * sqrt(12 / N) / tau, where N is the samples
of a gate, tau its length and sigma_t the RMS single-shot error that the resolution run
measured. Channels listed with --limitation are scored and printed apart, and do not decide
the outcome.

When the run also dumped its stamps and the macro model's captures, a second table breaks each
spread down. Every stamp's error against its true edge time is split into the mean error of its
tap code over the run (the table's own error, which repeats wherever the code comes back) and
the rest (the spread of edges within a bin). Each part is fitted over the gates like the stamps
themselves, and the stamps' own fit shows any rounding in the design's value0. The breakdown is
informative and does not decide the outcome.
"""
import argparse
import csv
import json
import re
import struct
import sys
from pathlib import Path

import numpy as np

MARGIN = 1.25
RESULT = re.compile(r"^RESULT (\S+) checks=(\d+) errors=(\d+)\s*$", re.M)
FLAG_UNCAL = 1 << 5
FLAG_CLAMP = 1 << 6


def binary64(bits):
    return struct.unpack("<d", struct.pack("<Q", bits))[0]


def read_rows(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def slopes(x, t, starts, length):
    """Least-squares slope of t on x over each gate of `length` samples from `starts`."""
    result = []
    for start in starts:
        xs = x[start:start + length]
        ts = t[start:start + length]
        xs = xs - xs.mean()
        result.append(float(np.dot(xs, ts - ts.mean()) / np.dot(xs, xs)))
    return np.array(result)


def breakdown(folder, by_channel, gate_count, latency):
    """Splits every channel's spread into the table's error and the spread within bins."""
    try:
        stamps = read_rows(folder / "stamps.csv")
        captures = read_rows(folder / "captures.csv")
    except OSError as error:
        print(f"no breakdown: {error}")
        return
    true_edge = {}
    for row in captures:
        if row["cal"] == "0" and row["in_reset"] == "0":
            true_edge[(int(row["channel"]), int(row["sample_cycle"]))] = (
                float(row["elapsed_ps"]), float(row["edge_ps"]), int(row["count"]))

    print()
    print("Breakdown of the spread (stamp errors in ps, spreads as fractional frequency error)")
    print(f"{'Ch':<4}{'RMS':>7}{'Table':>7}{'In bin':>7}{'Codes':>7}{'value0':>11}{'Stamps':>11}"
          f"{'Table':>11}{'In bin':>11}{'White':>11}{'Rounding':>11}")
    for channel in sorted(by_channel):
        gates = by_channel[channel][:gate_count]
        period_ps = float(gates[0]["period_ps"])
        input_hz = float(gates[0]["input_hz"])
        samples = int(np.median([int(row["samples"]) for row in gates]))

        # the channel's regression stamps, one per sample, in order
        cycles, codes, errors, counts = [], [], [], []
        for row in stamps:
            if int(row["channel"]) != channel or row["uncal"] == "1":
                continue
            sample = int(row["response_cycle"]) - latency
            truth = true_edge.get((channel, sample))
            if truth is None:
                continue
            # signed, since a stamp on the coarse/fine seam can lie after its sample cycle
            fine = ((sample % (1 << 48)) * 65536 - int(row["ts"])) % (1 << 64)
            if fine >= 1 << 63:
                fine -= 1 << 64
            cycles.append(sample)
            codes.append(int(row["code"]))
            errors.append(truth[0] - fine * period_ps / 65536.0)
            counts.append(truth[2])
        cycles = np.array(cycles)
        codes = np.array(codes)
        errors = np.array(errors)
        counts = np.array(counts, dtype=np.float64)
        spacing = int(gates[0]["sample_cycles"])
        steady = np.flatnonzero(np.diff(cycles) > 2 * spacing)
        first = int(steady[-1]) + 1 if steady.size else 0

        # gate g of the dump starts where the stamps' own fit gives its value0
        truth_time = cycles * period_ps - np.array([true_edge[(channel, c)][0] for c in cycles])
        stamp_time = truth_time + errors
        measured = np.array([binary64(int(row["value0"])) for row in gates])
        want = measured[0] / (float(gates[0]["ftb"]) * period_ps * 1e-12)
        start = None
        for offset in range(first, min(first + 4 * samples, len(cycles) - samples)):
            rate = 1e12 / slopes(counts, stamp_time, [offset], samples)[0]
            if abs(rate / want - 1.0) < 1e-12:
                start = offset
                break
        if start is None or start + (len(gates) - 1) * (samples - 1) + samples > len(cycles):
            print(f"{channel:<4}no match between the stamps and the first gate's value0")
            continue
        starts = [start + g * (samples - 1) for g in range(len(gates))]

        # the table's error per code, and the rest within the bin
        used = np.concatenate([np.arange(s0, s0 + samples) for s0 in starts])
        table = {}
        for code in np.unique(codes[used]):
            table[code] = float(np.mean(errors[used][codes[used] == code]))
        table_part = np.array([table.get(code, 0.0) for code in codes])
        bin_part = errors - table_part

        period_true = 1e12 / input_hz
        design = measured / (float(gates[0]["ftb"]) * period_ps * 1e-12) / input_hz - 1.0
        stamp_fit = period_true / slopes(counts, stamp_time, starts, samples) - 1.0
        table_fit = -slopes(counts, table_part, starts, samples) / period_true
        bin_fit = -slopes(counts, bin_part, starts, samples) / period_true
        unmatched = int(np.sum(np.abs(design - stamp_fit) > 1e-11))
        if unmatched:
            print(f"{channel:<4}the stamps reproduce value0 in only {len(gates) - unmatched} of {len(gates)} gates")
            continue
        rms = float(np.sqrt(np.mean(errors[used] ** 2)))
        tau = (samples - 1) * spacing * period_ps * 1e-12
        white = rms * 1e-12 * np.sqrt(12.0 / samples) / tau
        distinct = np.median([np.unique(codes[s0:s0 + samples]).size for s0 in starts])
        print(f"{channel:<4}{rms:>7.2f}{float(np.std(table_part[used])):>7.2f}"
              f"{float(np.std(bin_part[used])):>7.2f}{distinct:>7.0f}"
              f"{float(np.std(design, ddof=1)):>11.3e}{float(np.std(stamp_fit, ddof=1)):>11.3e}"
              f"{float(np.std(table_fit, ddof=1)):>11.3e}{float(np.std(bin_fit, ddof=1)):>11.3e}"
              f"{white:>11.3e}{float(np.max(np.abs(design - stamp_fit))):>11.1e}")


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
    if not resolution.get("passed") or "rms_ps_reported" not in resolution:
        print("FAIL  precision: the resolution run did not pass, so sigma_t is not known")
        return 1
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
    elif (folder / "stamps.csv").exists():
        breakdown(folder, by_channel, args.gates, args.latency)
    if problems:
        for problem in problems:
            print(f"FAIL  precision: {problem}")
        return 1
    print("PASS  precision: every generic input within its bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
