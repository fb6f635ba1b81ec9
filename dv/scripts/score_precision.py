#!/usr/bin/env python3
"""Scores the regression precision run against the single-shot error of the resolution run.

For every channel the fractional frequency error of each gate is the design's value0, taken
back to the testbench clock, against the input's true rate. Its spread (standard deviation
over the gates) must stay within 1.25 * sigma_t * sqrt(12 / N) / tau, where N is the samples
of a gate, tau its length and sigma_t the RMS single-shot error that the resolution run
measured. Channels listed with --limitation are scored and printed apart, and do not decide
the outcome.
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True, help="folder with sim.log and results.csv")
    parser.add_argument("--resolution", required=True, help="summary.json of the resolution run")
    parser.add_argument("--gates", type=int, default=100, help="gates scored per channel")
    parser.add_argument("--limitation", type=int, action="append", default=[],
                        help="channel scored as a stated limitation")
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
    if problems:
        for problem in problems:
            print(f"FAIL  precision: {problem}")
        return 1
    print("PASS  precision: every generic input within its bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
