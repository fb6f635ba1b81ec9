#!/usr/bin/env python3
"""Runs every unit testbench and every listed top-level test, under the simulator and Verilator.

Test names: <unit> and <unit>:verilator for dv/unit/<unit>/, top:<name>:<seed> and
top:<name>:<seed>:verilator for the lines of dv/tests/top_tests.txt. A line there holds a test
name, a seed, and optionally tb_top parameters as NAME=VALUE and the word random-start.
A line of dv/tests/known_fail.txt is a test name (or a prefix that ends before a ':') and the
reason. The simulator runs in four states from unknown start values, or with random-start from
random register contents of the design; Verilator always starts from random contents. Every
top-level test also runs under Verilator, one build for each set of parameters.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

RESULT = re.compile(r"^RESULT (\S+) checks=(\d+) errors=(\d+)\s*$", re.M)
TOP_TESTS = Path("dv/tests/top_tests.txt")
TOP_FILES = Path("dv/tb/files.f")
UNIT_SEED = "1"
print_lock = threading.Lock()
running = set()


def run(command, log, timeout):
    """Runs one command into its log; returns the exit code, or None after a time-out."""
    with open(log, "w") as out:
        out.write(command + "\n")
        out.flush()
        proc = subprocess.Popen(command, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        running.add(proc.pid)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None
        finally:
            running.discard(proc.pid)


def stop(signal_number, _frame):
    """Ends the runs in flight, which sit in sessions of their own, before leaving."""
    for pid in list(running):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signal_number)


ASSERTION_FAILED = re.compile(r"^.*(Assertion failed|%Error: .*assert).*$", re.M)


def judge(code, log):
    """A pass needs exit code 0 and one RESULT line with errors=0 and checks above 0."""
    if code is None:
        return False, "time-out"
    text = Path(log).read_text(errors="replace")
    results = RESULT.findall(text)
    # Verilator keeps running past a failed assertion once its error limit is raised, and
    # exits 0, so a failed design assertion is found in the log.
    failed = ASSERTION_FAILED.search(text)
    if failed:
        return False, f"assertion failed: {failed.group(0).strip()[:120]}"
    if len(results) != 1:
        return False, f"{len(results)} RESULT lines, exit code {code}"
    _, checks, errors = results[0]
    detail = f"checks={checks} errors={errors}"
    if code != 0:
        return False, f"{detail}, exit code {code}"
    return int(errors) == 0 and int(checks) > 0, detail


class TopTest:
    """One line of dv/tests/top_tests.txt."""

    def __init__(self, line):
        words = line.split()
        self.test, self.seed = words[0], words[1] if len(words) > 1 else "1"
        self.name = f"top:{self.test}:{self.seed}"
        self.params = []
        self.random_start = False
        self.problem = None
        for word in words[2:]:
            if word == "random-start":
                self.random_start = True
            elif re.fullmatch(r"\w+=\S+", word):
                name, value = word.split("=", 1)
                # plain numbers are 32 bits wide on some command lines
                if value.isdigit() and int(value) >= 1 << 31:
                    value = f"64'd{value}"
                self.params.append((name, value))
            else:
                self.problem = f"unknown word '{word}' in {TOP_TESTS}"
        self.plusargs = f"+TEST={self.test} +SEED={self.seed}"

    def options(self, param_template, random_template=None, dut=None):
        words = [shlex.quote(param_template.format(name=name, value=value))
                 for name, value in self.params]
        if self.random_start and random_template:
            words.append(random_template.format(seed=self.seed, dut=dut))
        return " ".join(words)


def read_top_tests():
    tests = []
    for line in TOP_TESTS.read_text().splitlines():
        line = line.split("#", 1)[0]
        if line.strip():
            tests.append(TopTest(line))
    return tests


def c_models(folder):
    return [str(path) for path in sorted(Path(folder).glob("*.c"))]


class Runner:
    def __init__(self, args):
        self.args = args
        self.out = Path(args.out)
        self.known = self.read_known(Path("dv/tests/known_fail.txt"))
        self.outcomes = []

    @staticmethod
    def read_known(path):
        known = {}
        if path.exists():
            for number, line in enumerate(path.read_text().splitlines(), 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: a known failure needs a reason")
                known[name] = reason.strip()
        return known

    def matches(self, entry, name):
        return name == entry or name.startswith(entry + ":")

    def report(self, name, passed, detail, seconds):
        known = not passed and any(self.matches(entry, name) for entry in self.known)
        word = "PASS" if passed else "FAIL (known)" if known else "FAIL"
        with print_lock:
            self.outcomes.append((name, passed, known))
            print(f"{word:<12}  {name:<44}  {detail}  {seconds:.1f} s", flush=True)

    def fail(self, name, detail):
        self.report(name, False, detail, 0.0)

    def log(self, name):
        return self.out / (name.replace(":", "_") + ".log")

    def simulate(self, name, files, top, seed, options, plusargs):
        start = time.monotonic()
        command = self.args.sim.format(files=files, cmodels=" ".join(c_models(files.parent)),
                                       top=top, seed=seed, options=options, plusargs=plusargs)
        code = run(command, self.log(name), self.args.timeout)
        passed, detail = judge(code, self.log(name))
        self.report(name, passed, f"{detail} ({self.log(name)})", time.monotonic() - start)

    def verilate(self, build, files, top, options):
        """Builds one testbench; returns its folder, or None and the reason."""
        folder = (self.out / "verilator" / re.sub(r"[^\w.=-]", "_", build)).resolve()
        folder.mkdir(parents=True, exist_ok=True)
        objects = []
        for source in c_models(files.parent):
            obj = folder / (Path(source).stem + "_model.o")
            log = folder / f"{Path(source).stem}_cc.log"
            if run(self.args.cc.format(source=source, obj=obj), log, self.args.timeout) != 0:
                return None, f"C model {source} does not compile ({log})"
            objects.append(str(obj))
        command = self.args.verilator_build.format(files=files, cmodels=" ".join(objects),
                                                   top=top, dir=folder, options=options)
        if run(command, folder / "build.log", self.args.build_timeout) != 0:
            return None, f"Verilator build failed ({folder / 'build.log'})"
        return folder, ""

    def verilator_runs(self, build, files, top, options, runs):
        start = time.monotonic()
        folder, problem = self.verilate(build, files, top, options)
        for name, seed, plusargs in runs:
            if folder is None:
                self.report(name, False, problem, time.monotonic() - start)
                continue
            command = self.args.verilator_run.format(dir=folder, seed=seed, plusargs=plusargs,
                                                     run=re.sub(r"\W", "_", name))
            code = run(command, self.log(name), self.args.timeout)
            passed, detail = judge(code, self.log(name))
            self.report(name, passed, f"{detail} ({self.log(name)})", time.monotonic() - start)
            start = time.monotonic()

    def selected(self, name):
        return not self.args.only or any(name.startswith(prefix) for prefix in self.args.only)

    def jobs(self):
        """Yields (function, arguments) for every run, unit testbenches first."""
        for unit_dir in sorted(Path("dv/unit").glob("*/")):
            unit = unit_dir.name
            if not self.selected(unit):
                continue
            files = unit_dir / "files.f"
            if not files.exists():
                yield self.fail, (unit, f"{files} missing")
                continue
            top = f"tb_{unit}"
            plusargs = f"+SEED={UNIT_SEED}"
            yield self.simulate, (unit, files, top, UNIT_SEED, "", plusargs)
            yield self.verilator_runs, (f"{unit}:verilator", files, top, "",
                                        [(f"{unit}:verilator", UNIT_SEED, plusargs)])

        if self.args.only and not any(prefix.startswith("top") or "top".startswith(prefix)
                                      for prefix in self.args.only):
            return
        if not TOP_TESTS.exists():
            yield self.fail, ("top", f"{TOP_TESTS} missing")
            return
        tests = [test for test in read_top_tests() if self.selected(test.name)]
        if not tests and not self.args.only:
            yield self.fail, ("top", f"{TOP_TESTS} lists no test")
        builds = {}
        for test in tests:
            if test.problem or not TOP_FILES.exists():
                yield self.fail, (test.name, test.problem or f"{TOP_FILES} missing")
                continue
            options = test.options(self.args.sim_param, self.args.sim_random_start, self.args.dut)
            yield self.simulate, (test.name, TOP_FILES, "tb_top", test.seed, options,
                                  test.plusargs)
            build_options = test.options(self.args.verilator_param)
            builds.setdefault(build_options, []).append(
                (f"{test.name}:verilator", test.seed, test.plusargs))
        for options, runs in builds.items():
            build = "top:verilator" + "".join(f":{word}" for word in shlex.split(options))
            yield self.verilator_runs, (build, TOP_FILES, "tb_top", options, runs)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True, help="simulator run with {files} {cmodels} "
                        "{top} {seed} {options} {plusargs}")
    parser.add_argument("--sim-param", required=True, help="one parameter, {name} {value}")
    parser.add_argument("--sim-random-start", required=True,
                        help="random start of the design module {dut} from {seed}")
    parser.add_argument("--dut", default="kt_top", help="design module of the top testbench")
    parser.add_argument("--verilator-build", required=True,
                        help="Verilator build with {files} {cmodels} {top} {dir} {options}")
    parser.add_argument("--verilator-param", required=True, help="one parameter, {name} {value}")
    parser.add_argument("--verilator-run", required=True, help="run with {dir} {seed} {run} {plusargs}")
    parser.add_argument("--cc", required=True, help="C model compile with {source} {obj}")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=300, help="seconds per test run")
    parser.add_argument("--build-timeout", type=float, default=900,
                        help="seconds per Verilator build")
    parser.add_argument("only", nargs="*", help="run only tests whose names start so")
    args = parser.parse_args()

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    runner = Runner(args)
    runner.out.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(function, *arguments) for function, arguments in runner.jobs()]
        for future in futures:
            future.result()

    passed = sum(1 for _, ok, _ in runner.outcomes if ok)
    failed = len(runner.outcomes) - passed
    known = sum(1 for _, _, is_known in runner.outcomes if is_known)
    for entry in runner.known:
        results = [ok for name, ok, _ in runner.outcomes if runner.matches(entry, name)]
        if results and all(results):
            print(f"note: {entry} is listed as a known failure but passed")
    if known:
        print(f"{known} of the failures are known failures (dv/tests/known_fail.txt)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > known or not runner.outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
