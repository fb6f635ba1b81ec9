#!/usr/bin/env python3
"""Scores the single-shot resolution run against the macro model's true edge times.

Each calibrated stamp that the design reported in a result (as an opening or closing stamp) is
matched to the macro model's capture with the same sample cycle, and its error is the
calibrated fine value against the true time from the edge to the sampling clock edge. The
target is at most 20 ps RMS and at most 70 ps worst case with 2^20 calibration hits. The run
fails when the simulation did not pass, when it calibrated with fewer hits, when a stamp has no
capture, or when fewer than --min-stamps stamps are scored. Such a run still prints its figures.
"""
import argparse
import csv
import json
import re
import sys
from pathlib import Path

import numpy as np

RMS_TARGET_PS = 20.0
WORST_TARGET_PS = 70.0
RESULT = re.compile(r"^RESULT (\S+) checks=(\d+) errors=(\d+)\s*$", re.M)
HITS = re.compile(r"calibration: background \d+, 2\^(\d+) hits")
TARGET_LOG2_HITS = 20


def read_csv(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def calibration_hits(log):
    """log2 of the hits of the run's first calibration, or None when the log does not give it."""
    match = HITS.search(log)
    return int(match.group(1)) if match else None


def simulation_passed(folder):
    """The simulator's exit code and the run's own RESULT line: checks above 0 and no error."""
    code = (folder / "sim.exit").read_text().strip()
    if code != "0":
        return False, f"the simulator exited with {code}"
    match = RESULT.search((folder / "sim.log").read_text(errors="replace"))
    if not match:
        return False, "no RESULT line in the simulation log"
    checks, errors = int(match.group(2)), int(match.group(3))
    if checks == 0 or errors != 0:
        return False, f"the simulation reported checks={checks} errors={errors}"
    return True, f"checks={checks} errors=0"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True, help="folder with sim.log and the dumps")
    parser.add_argument("--latency", type=int, default=4, help="FE_LATENCY of the run")
    parser.add_argument("--period-ps", type=float, default=10417.0, help="testbench clock period")
    parser.add_argument("--min-stamps", type=int, default=1000)
    args = parser.parse_args()
    folder = Path(args.dir)

    problems = []
    try:
        passed, detail = simulation_passed(folder)
        if not passed:
            problems.append(detail)
        log2_hits = calibration_hits((folder / "sim.log").read_text(errors="replace"))
        if log2_hits is None:
            problems.append("no calibration line in the simulation log")
        elif log2_hits < TARGET_LOG2_HITS:
            problems.append(f"calibrated with 2^{log2_hits} hits, and the target is set at 2^{TARGET_LOG2_HITS}")
        stamps = read_csv(folder / "stamps.csv")
        captures = read_csv(folder / "captures.csv")
        results = read_csv(folder / "results.csv")
    except (OSError, csv.Error) as error:
        print(f"FAIL  resolution: {error}")
        return 1

    # stamps the design reported, by channel
    reported = {}
    for row in results:
        if int(row["samples"]) < 2:
            continue
        for field in ("open_ts", "close_ts"):
            reported.setdefault(int(row["channel"]), set()).add(int(row[field]) % (1 << 64))

    # measurement captures by channel and sample cycle
    true_elapsed = {}
    for row in captures:
        if row["cal"] == "1" or row["in_reset"] == "1":
            continue
        true_elapsed[(int(row["channel"]), int(row["sample_cycle"]))] = float(row["elapsed_ps"])

    errors_all = []
    errors_reported = []
    unmatched = 0
    for row in stamps:
        if row["uncal"] == "1":
            continue
        channel = int(row["channel"])
        sample = int(row["response_cycle"]) - args.latency
        elapsed = true_elapsed.get((channel, sample))
        if elapsed is None:
            unmatched += 1
            continue
        ts = int(row["ts"])
        fine = ((sample % (1 << 48)) * 65536 - ts) % (1 << 64)
        error = elapsed - fine * args.period_ps / 65536.0
        errors_all.append(error)
        if ts in reported.get(channel, ()):
            errors_reported.append(error)

    if unmatched:
        problems.append(f"{unmatched} calibrated stamps have no capture with their sample cycle")
    if len(errors_reported) < args.min_stamps:
        problems.append(f"only {len(errors_reported)} reported calibrated stamps, {args.min_stamps} needed")

    summary = {"stamps_reported": len(errors_reported), "stamps_all": len(errors_all), "log2_hits": log2_hits}
    print(f"{'Stamps':<34}{'Count':>8}{'Mean ps':>10}{'RMS ps':>10}{'Worst ps':>10}")
    for name, values in (("reported in results (target)", errors_reported),
                         ("every calibrated model stamp", errors_all)):
        if not values:
            print(f"{name:<34}{0:>8}")
            continue
        array = np.asarray(values)
        rms = float(np.sqrt(np.mean(array ** 2)))
        worst = float(np.max(np.abs(array)))
        print(f"{name:<34}{array.size:>8}{float(np.mean(array)):>10.2f}{rms:>10.2f}{worst:>10.2f}")
        key = "reported" if values is errors_reported else "all"
        summary[f"rms_ps_{key}"] = rms
        summary[f"worst_ps_{key}"] = worst
        summary[f"mean_ps_{key}"] = float(np.mean(array))

    if errors_reported:
        if summary["rms_ps_reported"] > RMS_TARGET_PS:
            problems.append(f"RMS {summary['rms_ps_reported']:.2f} ps above {RMS_TARGET_PS} ps")
        if summary["worst_ps_reported"] > WORST_TARGET_PS:
            problems.append(f"worst case {summary['worst_ps_reported']:.2f} ps above {WORST_TARGET_PS} ps")
    summary["passed"] = not problems
    summary["problems"] = problems
    (folder / "summary.json").write_text(json.dumps(summary, indent=2) + "\n")

    if problems:
        for problem in problems:
            print(f"FAIL  resolution: {problem}")
        return 1
    print(f"PASS  resolution: {summary['rms_ps_reported']:.2f} ps RMS, {summary['worst_ps_reported']:.2f} ps worst "
          f"(targets {RMS_TARGET_PS} and {WORST_TARGET_PS} ps)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
