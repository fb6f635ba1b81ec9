#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the Verilator runs of make test.

Reads every coverage.dat below the test folder, merges them with verilator_coverage, and counts
the lines and branches of rtl/*.sv that were hit. Lines listed in dv/coverage/exclusions.txt
(file:line and the reason) are left out of both counts. Fails when a figure is below its goal
or when there is nothing to count. Exit code 1 means a figure is below its goal, 2 that the
figures could not be made.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

EXCLUSIONS = Path("dv/coverage/exclusions.txt")


def read_exclusions():
    excluded = {}
    if not EXCLUSIONS.exists():
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        where, _, reason = line.partition(" ")
        match = re.fullmatch(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?", where)
        if not match or not reason.strip():
            print(f"FAIL  coverage: {EXCLUSIONS}:{number} needs rtl/FILE.sv:LINE[-LINE] and a reason")
            sys.exit(2)
        first = int(match.group(2))
        last = int(match.group(3) or first)
        excluded.setdefault(match.group(1), set()).update(range(first, last + 1))
    return excluded


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", default="build/test", help="folder searched for coverage.dat files")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    data = sorted(str(path) for path in Path(args.data).rglob("*.dat")
                  if path.name.startswith("coverage"))
    if not data:
        print(f"FAIL  coverage: no coverage data below {args.data}; make test makes it")
        return 2
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    info = out / "coverage.info"
    try:
        subprocess.run(["verilator_coverage", "--write-info", str(info)] + data, check=True)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        "--annotate-min", "1"] + data, check=True, stdout=subprocess.DEVNULL)
    except (OSError, subprocess.CalledProcessError) as problem:
        print(f"FAIL  coverage: verilator_coverage did not run ({problem})")
        return 2

    excluded = read_exclusions()
    lines = {}
    branches = {}
    source = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            source = raw[3:]
        elif raw.startswith("DA:") and source:
            number, hits = raw[3:].split(",")[:2]
            key = (source, int(number))
            lines[key] = max(lines.get(key, 0), int(hits))
        elif raw.startswith("BRDA:") and source:
            number, block, branch, hits = raw[5:].split(",")
            key = (source, int(number), block, branch)
            count = 0 if hits == "-" else int(hits)
            branches[key] = max(branches.get(key, 0), count)

    def counted(key):
        path = key[0]
        return path.startswith("rtl/") and key[1] not in excluded.get(path, set())

    figures = []
    for label, table in (("lines", lines), ("branches", branches)):
        keys = [key for key in table if counted(key)]
        hit = sum(1 for key in keys if table[key] > 0)
        if not keys:
            print(f"FAIL  coverage: no {label} of rtl/ in the coverage data")
            return 2
        percent = 100.0 * hit / len(keys)
        figures.append((label, hit, len(keys), percent))
        missed = sorted(f"{key[0]}:{key[1]}" for key in keys if table[key] == 0)
        (out / f"missed_{label}.txt").write_text("\n".join(missed) + "\n")

    status = 0
    for label, hit, total, percent in figures:
        word = "PASS" if percent >= args.goal else "FAIL"
        print(f"{word}  coverage {label}: {hit} of {total} hit, {percent:.1f} % (goal {args.goal:.0f} %)")
        if percent < args.goal:
            status = 1
    print(f"missed lines and branches are listed in {out}/missed_*.txt")
    return status


if __name__ == "__main__":
    sys.exit(main())
