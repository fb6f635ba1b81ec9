#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, from the Verilator runs.

Reads every coverage.dat below the test folder, merges them with verilator_coverage, and counts
the lines and branches of rtl/*.sv that were hit. Lines listed in dv/coverage/exclusions.txt
(file:line and the reason) are left out of both counts. The cover points are the cover
properties of kt_cover, whose hits are summed over every run. Their list and their exclusions
are the two tables of the test plan's section Cover points, and every point that the test plan
lists and does not exclude must be hit. Exit code 1 means a figure is below its goal or a cover
point was missed, 2 that the figures could not be made.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

EXCLUSIONS = Path("dv/coverage/exclusions.txt")
TEST_PLAN = Path("doc/test_plan.rst")
COVER_MODULE = "kt_cover"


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


def read_plan_tables():
    """The cover points and the excluded cover points of the test plan, each a dict of the
    table's first column to the rest of its row. Rows are lines of a simple table that start
    with a name; indented lines continue the row above."""
    if not TEST_PLAN.exists():
        return None, None
    tables = {}
    section = None
    lines = TEST_PLAN.read_text().splitlines()
    for number, line in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[-=~]{3,}", underline) and len(underline) >= len(line):
            section = line.strip()
            continue
        if section not in ("Cover points", "Excluded cover points"):
            continue
        match = re.match(r"^([a-z][a-z0-9_]*)\s{2,}(\S.*)$", line)
        if match:
            table = tables.setdefault(section, {})
            table[match.group(1)] = match.group(2).strip()
            last = (section, match.group(1))
        elif line.startswith(" ") and line.strip() and not re.fullmatch(r"[ =]+", line) \
                and section in tables:
            tables[last[0]][last[1]] += " " + line.strip()
    return tables.get("Cover points"), tables.get("Excluded cover points", {})


def read_cover_hits(data):
    """Hits of every cover property of COVER_MODULE, summed over the runs. A cover property in a
    generate loop is one point for all of its copies."""
    hits = {}
    for path in data:
        for line in Path(path).read_text(errors="replace").splitlines():
            if not line.startswith("C "):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError(f"{path}: unreadable coverage line {line[:80]!r}")
            fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")
                          if "\x02" in field)
            if fields.get("page") != f"v_user/{COVER_MODULE}":
                continue
            name = fields.get("o", "")
            hits[name] = hits.get(name, 0) + int(match.group(2))
    return hits


def score_cover_points(data, out):
    """Prints a line for the cover points and returns the exit status of that check."""
    planned, excluded = read_plan_tables()
    if not planned:
        print(f"FAIL  cover points: no table under Cover points in {TEST_PLAN}")
        return 2
    try:
        hits = read_cover_hits(data)
    except ValueError as problem:
        print(f"FAIL  cover points: {problem}")
        return 2
    if not hits:
        print(f"FAIL  cover points: no {COVER_MODULE} cover properties in the coverage data")
        return 2
    status = 0
    for name in sorted(set(excluded) - set(planned)):
        print(f"FAIL  cover points: excluded point {name} is not in the table of cover points")
        status = 2
    for name in sorted(set(planned) - set(hits)):
        print(f"FAIL  cover points: {name} is in the test plan and not in the coverage data")
        status = 2
    for name in sorted(set(hits) - set(planned)):
        print(f"FAIL  cover points: {name} is in the coverage data and not in the test plan")
        status = 2
    report = []
    missed = []
    for name in sorted(planned):
        count = hits.get(name, 0)
        state = "excluded" if name in excluded else "hit" if count else "MISSED"
        report.append(f"{name:<32} {count:>10}  {state}")
        if state == "MISSED":
            missed.append(name)
    (out / "cover_points.txt").write_text("\n".join(report) + "\n")
    for name in sorted(excluded):
        if hits.get(name, 0):
            print(f"note: excluded cover point {name} was hit {hits[name]} times")
    counted = [name for name in planned if name not in excluded]
    hit = sum(1 for name in counted if hits.get(name, 0))
    word = "PASS" if not missed and status == 0 else "FAIL"
    print(f"{word}  cover points: {hit} of {len(counted)} hit, {len(excluded)} excluded"
          + (f"; missed: {', '.join(missed)}" if missed else ""))
    if missed and status == 0:
        status = 1
    return status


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

    status = score_cover_points(data, out)
    for label, hit, total, percent in figures:
        word = "PASS" if percent >= args.goal else "FAIL"
        print(f"{word}  coverage {label}: {hit} of {total} hit, {percent:.1f} % (goal {args.goal:.0f} %)")
        if percent < args.goal:
            status = max(status, 1)
    print(f"missed lines and branches are listed in {out}/missed_*.txt, "
          f"cover point hits in {out}/cover_points.txt")
    return status


if __name__ == "__main__":
    sys.exit(main())
