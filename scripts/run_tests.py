#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the test list in both simulators
# ============================================================================

import argparse
import heapq
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

TOP_BENCH = "top"
TOP_LIST = "dv/tb.f"
TOP_MODULE = "tb_top"
UNIT_DIR = "dv/unit"
VERILATOR = "verilator"

# A run passes on exit status 0, a line that reads exactly TEST PASSED, and no
# line that starts with Error or Fatal (after an optional time stamp or %) or
# reports a failed assertion.
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAIL_LINE = re.compile(
    r"^\s*(\[[^\]]*\]\s*)?%?(error|fatal)\b|assert\w*\s*fail",
    re.IGNORECASE | re.MULTILINE,
)
METRIC_LINE = re.compile(r"^\s*METRIC\s+(\S+)\s+(\S+)\s*$", re.MULTILINE)

# Words of a test-list line besides plusargs and random-state=<module>
LONG_MARK = "long"
CI_SIMULATOR_ONLY = "ci=simulator"

# List of the runs made, which the coverage report reads
RUNS_FILE = "runs.tsv"


@dataclass
class Test:
    bench: str
    name: str
    seed: int
    plusargs: list
    random_state: str
    run_id: str
    long: bool = False
    ci_simulator_only: bool = False
    order: int = 0


@dataclass
class Result:
    test: Test
    simulator: str
    status: str
    seconds: float
    log: Path
    metrics: list = field(default_factory=list)


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------
def read_lines(path):
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if text:
            yield number, text


def read_tests(path):
    tests = []
    seen = {}
    for number, text in read_lines(path):
        words = text.split()
        if len(words) < 3 or not words[2].isdigit() or int(words[2]) < 1:
            sys.exit(f"error: {path}:{number}: expected '<bench> <test> <seed> [+plusargs]' "
                     f"with a seed of 1 or more")
        bench, name, seed = words[0], words[1], int(words[2])
        plusargs = []
        random_state = ""
        marks = set()
        for word in words[3:]:
            if word.startswith("random-state="):
                random_state = word.split("=", 1)[1]
            elif word.startswith("+"):
                plusargs.append(word)
            elif word in marks:
                sys.exit(f"error: {path}:{number}: '{word}' is given twice")
            elif word in (LONG_MARK, CI_SIMULATOR_ONLY):
                marks.add(word)
            else:
                sys.exit(f"error: {path}:{number}: '{word}' is not a plusarg, "
                         f"random-state=<module>, {LONG_MARK} or {CI_SIMULATOR_ONLY}")
        run_id = f"{bench}.{name}.{seed}"
        seen[run_id] = seen.get(run_id, 0) + 1
        if seen[run_id] > 1:
            run_id += f".{seen[run_id]}"
        tests.append(Test(bench, name, seed, plusargs, random_state, run_id,
                          long=LONG_MARK in marks,
                          ci_simulator_only=CI_SIMULATOR_ONLY in marks,
                          order=len(tests)))
    return tests


def read_known_issues(path):
    known = {}
    if not Path(path).exists():
        return known
    for number, text in read_lines(path):
        words = text.split(None, 1)
        if len(words) < 2:
            sys.exit(f"error: {path}:{number}: expected '<test-name> <reason>'")
        known[words[0]] = words[1]
    return known


def is_known(known, name, seed):
    """True when the known-issues list names the test or this seed of it."""
    return name in known or f"{name}.{seed}" in known


def bench_sources(bench):
    if bench == TOP_BENCH:
        return TOP_LIST, TOP_MODULE
    return f"{UNIT_DIR}/{bench}.f", bench


# ----------------------------------------------------------------------------
# Processes
# ----------------------------------------------------------------------------
def run_logged(command, log, timeout):
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    return code, seconds


def build_verilator(bench, build_jobs, args):
    file_list, top = bench_sources(bench)
    object_dir = Path(args.build) / "verilator" / bench
    object_dir.mkdir(parents=True, exist_ok=True)
    log = object_dir.parent / f"{bench}.build.log"
    if not Path(file_list).exists():
        log.write_text(f"error: file list {file_list} is missing\n")
        return None, log
    command = shlex.split(args.verilator) + [
        "-j", str(build_jobs), "-f", file_list, "--top-module", top,
        "-Mdir", str(object_dir), "-o", f"{bench}_sim",
    ]
    code, _ = run_logged(command, log, args.build_timeout)
    binary = object_dir / f"{bench}_sim"
    if code != 0 or not binary.exists():
        return None, log
    return binary, log


def log_blocks(log, size=1 << 24):
    """The log after its first line, the command, in blocks of whole lines."""
    with open(log, errors="replace") as handle:
        handle.readline()
        rest = ""
        while block := handle.read(size):
            block = rest + block
            cut = block.rfind("\n") + 1
            rest = block[cut:]
            if cut:
                yield block[:cut]
        if rest:
            yield rest


def judge(code, log):
    if code is None:
        return "TIMEOUT", []
    # A faulty design can write gigabytes of errors, so the log is read in blocks.
    metrics = []
    passed = failed = False
    for block in log_blocks(log):
        if "METRIC" in block:
            metrics += METRIC_LINE.findall(block)
        if not passed and "TEST PASSED" in block:
            passed = PASS_LINE.search(block) is not None
        failed = failed or FAIL_LINE.search(block) is not None
    if code == 0 and passed and not failed:
        return "PASS", metrics
    return "FAIL", metrics


def run_simulator(test, args):
    file_list, top = bench_sources(test.bench)
    log = Path(args.build) / "tests" / f"{test.run_id}.{args.sim_label}.log"
    if not Path(file_list).exists():
        log.write_text(f"error: file list {file_list} is missing\n")
        return Result(test, args.sim_label, "FAIL", 0.0, log)
    command = shlex.split(args.sim_run.format(filelist=file_list, top=top, seed=test.seed))
    if test.random_state:
        command += shlex.split(args.sim_random.format(module=test.random_state, seed=test.seed))
    command += test_plusargs(test, args)
    code, seconds = run_logged(command, log, args.timeout)
    status, metrics = judge(code, log)
    return Result(test, args.sim_label, status, seconds, log, metrics)


def run_verilator(test, binary, args):
    log = Path(args.build) / "tests" / f"{test.run_id}.{VERILATOR}.log"
    coverage = Path(args.build) / "coverage" / "data" / f"{test.run_id}.dat"
    command = [
        str(binary),
        f"+verilator+seed+{test.seed}",
        f"+verilator+coverage+file+{coverage}",
    ]
    # Verilator has no option for one module, so the whole model starts random.
    if test.random_state:
        command += shlex.split(args.verilator_random)
    command += test_plusargs(test, args)
    code, seconds = run_logged(command, log, args.timeout)
    status, metrics = judge(code, log)
    return Result(test, VERILATOR, status, seconds, log, metrics)


def test_plusargs(test, args):
    return ([f"+UOD_TEST={test.name}", f"+seed={test.seed}"] + shlex.split(args.plusargs)
            + test.plusargs)


# ----------------------------------------------------------------------------
# Scheduling
# ----------------------------------------------------------------------------
class Scheduler:
    """Jobs on a fixed number of cores, lowest key first."""

    def __init__(self, cores):
        self.cores = max(1, cores)
        self.free = self.cores
        self.queue = []
        self.active = 0
        self.count = 0
        self.failure = None
        self.condition = threading.Condition()

    def submit(self, key, cores, function, *arguments):
        with self.condition:
            self.count += 1
            heapq.heappush(self.queue, (key, self.count, min(cores, self.cores), function,
                                        arguments))
            self.condition.notify_all()

    def _work(self, cores, function, arguments):
        try:
            function(*arguments)
        except BaseException as error:  # noqa: BLE001, reported by run()
            with self.condition:
                self.failure = self.failure or error
        finally:
            with self.condition:
                self.free += cores
                self.active -= 1
                self.condition.notify_all()

    def run(self):
        # A job that needs more cores than are free waits at the head of the
        # queue, so that short runs never starve a build of several cores.
        with self.condition:
            while self.queue or self.active:
                if self.queue and self.queue[0][2] <= self.free and not self.failure:
                    _, _, cores, function, arguments = heapq.heappop(self.queue)
                    self.free -= cores
                    self.active += 1
                    threading.Thread(target=self._work, args=(cores, function, arguments),
                                     daemon=True).start()
                elif self.failure and not self.active:
                    break
                else:
                    self.condition.wait()
        if self.failure:
            raise self.failure


def run_key(test, simulator):
    # Builds first. Verilator goes ahead of the simulator among lines of one
    # length class because its runs are several times slower.
    return (1, not test.long, simulator != VERILATOR, test.order)


def build_cores(bench, jobs):
    """Cores that a Verilator build holds, and its compile jobs."""
    # The top-level build is by far the longest, and its runs wait for it, so
    # it holds half of the cores. It compiles with at least two jobs: on two
    # cores the second is then shared with the runs only while it compiles,
    # and left to them while Verilator itself runs on one thread.
    if bench != TOP_BENCH:
        return 1, 1
    cores = max(1, jobs // 2)
    return cores, min(max(1, jobs), max(2, cores))


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def write_runs(results, path):
    """One row a run, for the coverage report."""
    rows = ["\t".join(("run", "bench", "test", "seed", "simulator", "result", "log"))]
    for result in sorted(results, key=lambda r: (r.test.order, r.simulator)):
        test = result.test
        rows.append("\t".join((test.run_id, test.bench, test.name, str(test.seed),
                               result.simulator, result.status, str(result.log))))
    Path(path).write_text("\n".join(rows) + "\n")


def read_runs(path):
    """Rows of write_runs, as dictionaries."""
    lines = Path(path).read_text().splitlines()
    header = lines[0].split("\t") if lines else []
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def write_summary(results, known, tests, notes, path):
    rows = [("test", "simulator", "result", "seconds")]
    for result in sorted(results, key=lambda r: (r.test.run_id, r.simulator)):
        rows.append((result.test.run_id, result.simulator, result.status,
                     f"{result.seconds:.1f}"))
    widths = [max(len(row[column]) for row in rows) for column in range(4)]
    table = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in rows]

    metrics = []
    for result in sorted(results, key=lambda r: (r.test.run_id, r.simulator)):
        for name, value in result.metrics:
            metrics.append(f"METRIC {result.test.run_id} {result.simulator} {name} {value}")

    names = {test.name for test in tests} | {f"{test.name}.{test.seed}" for test in tests}
    stale = [f"known issue {name} matches no test in the list" for name in known
             if name not in names]

    counts = {}
    for result in results:
        counts[result.status] = counts.get(result.status, 0) + 1
    passed = counts.get("PASS", 0)
    failed = sum(counts.get(status, 0) for status in ("FAIL", "TIMEOUT", "BUILD-FAIL"))
    known_line = (f"known issues: {counts.get('KNOWN-FAIL', 0)} known failures, "
                  f"{counts.get('UNEXPECTED-PASS', 0)} unexpected passes")
    closing = f"{passed} passed, {failed} failed"

    text = "\n".join(table + [""] + metrics + ([""] if metrics else []) + stale + notes +
                     [known_line, closing]) + "\n"
    Path(path).write_text(text)
    print()
    print(text, end="")
    return failed


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run the test list in the simulators.")
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=1, help="cores to use")
    parser.add_argument("--timeout", type=float, default=900)
    parser.add_argument("--build-timeout", type=float, default=2400,
                        help="seconds for one Verilator build of a bench")
    parser.add_argument("--sim-label", required=True)
    parser.add_argument("--sim-run", required=True)
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--sim-random", default="",
                        help="simulator options of a random start state, with {module} and {seed}")
    parser.add_argument("--verilator-random", default="",
                        help="Verilator runtime options of a random start state")
    parser.add_argument("--simulators", default="all", choices=["all", "verilator"])
    parser.add_argument("--ignore-ci", action="store_true",
                        help=f"run the lines marked {CI_SIMULATOR_ONLY} in Verilator too")
    args = parser.parse_args()

    if not Path(args.tests).exists():
        sys.exit(f"error: test list {args.tests} is missing")
    tests = read_tests(args.tests)
    if not tests:
        sys.exit(f"error: test list {args.tests} holds no test")
    sim_tests = tests if args.simulators == "all" else []
    verilator_tests = [test for test in tests if args.ignore_ci or not test.ci_simulator_only]
    if not sim_tests and not verilator_tests:
        sys.exit(f"error: no line of {args.tests} runs in Verilator without --ignore-ci")
    missing = [test.run_id for test in sim_tests if test.random_state and not args.sim_random]
    if missing:
        sys.exit(f"error: {', '.join(missing)} ask for a random start state, "
                 f"and the simulator has no option for it")
    missing = [test.run_id for test in verilator_tests
               if test.random_state and not args.verilator_random]
    if missing:
        sys.exit(f"error: {', '.join(missing)} ask for a random start state, "
                 f"and Verilator has no option for it")
    known = read_known_issues(args.known)
    build = Path(args.build)
    for folder in ("tests", "verilator", "coverage/data"):
        (build / folder).mkdir(parents=True, exist_ok=True)
    # Coverage data left by an earlier call would be merged with this one's.
    for stale in (build / "coverage" / "data").glob("*.dat"):
        stale.unlink()

    results = []
    lock = threading.Lock()
    scheduler = Scheduler(args.jobs)

    def finish(result):
        if is_known(known, result.test.name, result.test.seed):
            result.status = "UNEXPECTED-PASS" if result.status == "PASS" else "KNOWN-FAIL"
        with lock:
            results.append(result)
            print(f"{result.status:<15} {result.test.run_id:<40} {result.simulator:<10} "
                  f"{result.seconds:7.1f} s  {result.log}", flush=True)

    def run_one(runner, test, *rest):
        finish(runner(test, *rest, args))

    def build_then_run(bench, compile_jobs):
        binary, build_log = build_verilator(bench, compile_jobs, args)
        for test in (t for t in verilator_tests if t.bench == bench):
            if binary is None:
                finish(Result(test, VERILATOR, "BUILD-FAIL", 0.0, build_log))
            else:
                scheduler.submit(run_key(test, VERILATOR), 1, run_one, run_verilator, test,
                                 binary)

    for bench in sorted({test.bench for test in verilator_tests}):
        cores, compile_jobs = build_cores(bench, args.jobs)
        scheduler.submit((0, bench != TOP_BENCH, bench), cores, build_then_run, bench,
                         compile_jobs)
    for test in sim_tests:
        scheduler.submit(run_key(test, args.sim_label), 1, run_one, run_simulator, test)
    scheduler.run()

    write_runs(results, build / "tests" / RUNS_FILE)
    not_in_verilator = len(tests) - len(verilator_tests)
    notes = [f"{not_in_verilator} lines not run in Verilator, marked {CI_SIMULATOR_ONLY} "
             f"(--ignore-ci runs them)"] if not_in_verilator else []
    failed = write_summary(results, known, tests, notes, build / "test_summary.txt")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
