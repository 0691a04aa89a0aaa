#!/usr/bin/env python3
# ============================================================================
# mutants_run.py : runs every mutant of the table against its test
# ============================================================================
"""Apply each row of the mutant table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants_draw  # noqa: E402
import run_tests  # noqa: E402

COPY_FOLDERS = ("rtl", "dv")
UNIT_DIR = Path("dv/unit")
MAX_WAIVED = 2
EQUIVALENT = "equivalent"
SEQUENTIAL = "equivalent-sequential"
ACCEPTED = ("waived", EQUIVALENT, SEQUENTIAL)
COULD_NOT_RUN = ("build-error", "line-gone", "timeout", "baseline-fail", "no-bench",
                 "unproved")
# The simulator compiles and runs in one step. A compiler diagnostic in its log
# marks a build error, which is never counted as a kill.
DIAGNOSTIC = re.compile(r"^\S+:\d+(:\d+)?:\s*error\b", re.IGNORECASE | re.MULTILINE)
# Printed by the SAT solver when the miter has no counterexample, which the
# equivalence proof needs on top of a zero exit code.
PROVED = "SAT proof finished - no model found: SUCCESS!"
# Sequential proof: harness folder, k-induction depth and cover depth
HARNESS_DIR = Path("formal/mutants")
INDUCTION_DEPTH = 1
COVER_DEPTH = 10


# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
def sim_run_from_make():
    """The simulator command of the Makefile, read through make itself."""
    command = ["make", "-s", "--no-print-directory",
               "--eval=mutants-print-sim-run: ; @: $(info $(SIM_RUN))",
               "mutants-print-sim-run"]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    value = result.stdout.strip()
    if result.returncode != 0 or "{filelist}" not in value:
        sys.exit(f"error: could not read SIM_RUN from the Makefile: {result.stderr.strip()}")
    return value


def test_settings(tests_list):
    settings = {}
    if Path(tests_list).exists():
        for test in run_tests.read_tests(tests_list):
            settings.setdefault((test.bench, test.name), (test.seed, test.plusargs))
    return settings


def ecc_tables(build):
    single = build / "ecc_single_table.hex"
    double = build / "ecc_double_table.hex"
    result = subprocess.run([sys.executable, "scripts/ecc_tables.py", "--single", str(single),
                             "--double", str(double)], capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        sys.exit(f"error: scripts/ecc_tables.py failed:\n{result.stdout}{result.stderr}")
    return [f"+ecc_double_table={double.resolve()}", f"+ecc_single_table={single.resolve()}"]


# ----------------------------------------------------------------------------
# Copies
# ----------------------------------------------------------------------------
def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPY_FOLDERS:
        shutil.copytree(name, folder / name)


def code_of(line):
    return next(mutants_draw.strip_comments([line]))[1].strip()


def find_line(lines, row):
    """Index of the row's line: at its number, else the nearest line of equal code."""
    number = int(row["line"])
    if 0 < number <= len(lines) and code_of(lines[number - 1]) == row["old"]:
        return number - 1, ""
    matches = [index for index, line in enumerate(lines) if code_of(line) == row["old"]]
    if not matches:
        return None, "line-gone"
    index = min(matches, key=lambda candidate: abs(candidate + 1 - number))
    return index, f"moved to line {index + 1}"


def apply_mutant(folder, row):
    path = folder / row["file"]
    if not path.exists():
        return "line-gone", "file is gone"
    lines = path.read_text().split("\n")
    index, note = find_line(lines, row)
    if index is None:
        return "line-gone", "no line holds the old text"
    changed = lines[index].replace(row["old"], row["new"], 1)
    if changed == lines[index]:
        return "build-error", "the new text equals the old"
    lines[index] = changed
    path.write_text("\n".join(lines))
    return None, note


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def bench_list(bench):
    """File list and top module of a bench, the top-level bench included."""
    file_list, top = run_tests.bench_sources(bench)
    return Path(file_list), top


def list_lines(folder, file_list):
    """Lines of a file list with every nested -f list read in place."""
    lines = []
    for line in (folder / file_list).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2 and words[0] == "-f":
            lines += list_lines(folder, words[1])
        elif words:
            lines.append(" ".join(words))
    return lines


def rtl_list(folder, bench):
    """The RTL part of a bench file list, for the parse check."""
    target = folder / f"{bench}.rtl.f"
    lines = [line for line in list_lines(folder, bench_list(bench)[0])
             if line.startswith(("+incdir+", "rtl/"))]
    target.write_text("\n".join(dict.fromkeys(lines)) + "\n")
    return target.name


def build_check(folder, bench, timeout):
    log = folder / "parse.log"
    command = ["slang", "-q", "--std", "1364-2005", "-f", rtl_list(folder, bench)]
    code, _ = run_logged(command, log, folder, timeout)
    return code == 0, log


def run_logged(command, log, folder, timeout):
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def run_test(folder, test, args, settings, plusargs):
    bench, name = test
    seed, extra = settings.get((bench, name), (1, []))
    file_list, top = bench_list(bench)
    command = shlex.split(args.sim_run.format(filelist=str(file_list), top=top, seed=seed))
    command += [f"+UOD_TEST={name}", f"+seed={seed}"] + plusargs + extra
    log = folder / "test.log"
    code, seconds = run_logged(command, log, folder, args.timeout)
    status, _ = run_tests.judge(code, log)
    return status, seconds, log


def parse_test(text):
    words = text.split()
    if len(words) != 2:
        sys.exit(f"error: test '{text}' is not '<bench> <test-name>'")
    return words[0], words[1]


def run_row(row, args, settings, plusargs, baselines, lemmas):
    folder = Path(args.build) / row["id"]
    test = parse_test(row["test"])
    if not bench_list(test[0])[0].exists():
        return "no-bench", f"no file list {bench_list(test[0])[0]}", None
    if baselines[test] != "PASS":
        return "baseline-fail", f"the unchanged design fails {row['test']}", None
    make_copy(folder)
    status, note = apply_mutant(folder, row)
    if status:
        return status, note, None
    built, log = build_check(folder, test[0], args.timeout)
    if not built:
        return "build-error", f"{note} see {log}".strip(), log
    result, seconds, log = run_test(folder, test, args, settings, plusargs)
    detail = f"{note} {seconds:.1f} s".strip()
    if result == "TIMEOUT":
        return "timeout", detail, log
    if result == "PASS":
        word = status_word(row)
        if word in (EQUIVALENT, SEQUENTIAL):
            baseline = Path(args.build) / "baseline" / ".".join(test)
            if word == SEQUENTIAL:
                proved, message = prove_sequential(row, folder, baseline, lemmas, args.timeout)
            else:
                proved, message = prove_equivalent(row, folder, baseline, args.timeout)
            if not proved:
                return "unproved", f"{detail} {message}", log
            return "survived", f"{detail} {message}", log
        return "survived", detail, log
    if any(DIAGNOSTIC.search(block) for block in run_tests.log_blocks(log)):
        return "build-error", detail, log
    return "killed", detail, log


def equivalence_script(top, files, gold, gate):
    """Yosys script of a combinational miter with every register cut into ports."""
    script = []
    for name, root in (("gold", gold.resolve()), ("gate", gate.resolve())):
        reads = " ".join(str(root / path) for path in files)
        script += [f"read_verilog -I {root / 'rtl/include'} {reads}",
                   f"prep -flatten -top {top}",
                   "memory_map",
                   "dffunmap",
                   "expose -dff -evert-dff",
                   "opt_clean",
                   "select -assert-none t:$*ff* t:$*dlatch* t:$mem*",
                   f"rename {top} {name}",
                   f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold",
               "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter",
               "hierarchy -top miter",
               "opt -keepdc",
               "sat -verify -prove-asserts -enable_undef -set-def-inputs miter"]
    return "\n".join(script) + "\n"


def module_of(root, row):
    match = re.search(r"^\s*module\s+(\w+)", (root / row["file"]).read_text(), re.MULTILINE)
    return match.group(1) if match else None


def rtl_files(folder, bench):
    return [line.strip() for line in (folder / f"{bench}.rtl.f").read_text().splitlines()
            if line.strip().startswith("rtl/")]


def prove_equivalent(row, folder, baseline, timeout):
    """Prove the mutated module equal to the original, register for register.

    A status of the form 'equivalent in MODULE: reason' proves it inside the
    named enclosing module instead, for a fault whose inputs are held in range
    by the module around it."""
    if shutil.which("yosys") is None:
        return False, "yosys is not on PATH"
    top = enclosing_module(row) or module_of(baseline, row)
    if not top:
        return False, f"no module in {row['file']}"
    files = rtl_files(folder, parse_test(row["test"])[0])
    (folder / "equivalence.ys").write_text(equivalence_script(top, files, baseline, folder))
    log = folder / "equivalence.log"
    code, seconds = run_logged(["yosys", "-s", "equivalence.ys"], log, folder, timeout)
    if code == 0 and PROVED in log.read_text(errors="replace"):
        return True, f"proved equivalent in {seconds:.1f} s"
    reason = "timed out" if code is None else f"exit code {code}"
    return False, f"not proved equivalent ({reason}), see {log}"


# ----------------------------------------------------------------------------
# Sequential proof
# ----------------------------------------------------------------------------
def read_copy(top, files, root, name):
    """Yosys lines that read one copy, make its registers outputs and stash it."""
    root = root.resolve()
    reads = " ".join(str(root / path) for path in files)
    return [f"read_slang -I {root / 'rtl/include'} {reads} --top {top}",
            f"prep -flatten -top {top}",
            "memory_map",
            "opt_clean",
            "expose -dff",
            f"rename {top} {name}",
            f"design -stash {name}"]


def sequential_sby(top, files, gold, gate, mode, depth, check):
    """SymbiYosys file of the miter of two copies inside the module's harness.

    With check, the miter asserts that every output and register of the two
    copies is equal, and the harness lemmas become assumptions. Without it the
    two copies are the original, and the harness lemmas are what is proved."""
    harness = (HARNESS_DIR / f"{top}_seq.sv").resolve()
    script = read_copy(top, files, gold, "gold") + read_copy(top, files, gate, "gate")
    script += ["design -copy-from gold -as gold gold",
               "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_outputs" + (" -make_assert" if check else "") +
               " gold gate miter",
               f"read_verilog -sv -formal -I {gold.resolve() / 'rtl/include'} {harness}",
               f"hierarchy -top {top}_seq",
               "proc"]
    asserts = "t:$assert t:$check r:FLAVOR=assert %i %u"
    if check:
        script += [f"chformal -assert2assume {top}_seq",
                   f"select -assert-count 1 {asserts}"]
    else:
        script += [f"select -assert-min 1 {asserts}"]
    script += [f"prep -top {top}_seq", "flatten", "opt_clean"]
    return "\n".join(["[options]", f"mode {mode}", f"depth {depth}", "",
                      "[engines]", "smtbmc bitwuzla", "",
                      "[script]"] + script) + "\n"


def run_sby(folder, name, text, timeout):
    """Run one SymbiYosys file. Only a PASS status counts."""
    (folder / f"{name}.sby").write_text(text)
    log = folder / f"{name}.log"
    code, seconds = run_logged(["sby", "-f", "-j", "1", f"{name}.sby"], log, folder, timeout)
    status_file = folder / name / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
    if code is None:
        status = "TIMEOUT"
    return status == "PASS", status, seconds, log


def missing_formal_tool():
    return next((tool for tool in ("yosys", "sby", "yosys-smtbmc", "bitwuzla")
                 if shutil.which(tool) is None), None)


def prove_lemmas(top, bench, args):
    """Prove the harness lemmas and reach its cover points on the original module."""
    tool = missing_formal_tool()
    if tool:
        return top, False, f"{tool} is not on PATH"
    if not (HARNESS_DIR / f"{top}_seq.sv").exists():
        return top, False, f"no harness {HARNESS_DIR / (top + '_seq.sv')}"
    folder = Path(args.build) / "sequential" / top
    make_copy(folder)
    rtl_list(folder, bench)
    files = rtl_files(folder, bench)
    times = []
    for name, mode, depth in (("lemmas", "prove", INDUCTION_DEPTH),
                              ("cover", "cover", COVER_DEPTH)):
        text = sequential_sby(top, files, folder, folder, mode, depth, check=False)
        passed, status, seconds, log = run_sby(folder, name, text, args.timeout)
        if not passed:
            return top, False, f"{name} of {top} ended {status}, see {log}"
        times.append(seconds)
    return top, True, f"lemmas of {top} proved in {times[0]:.1f} s, cover in {times[1]:.1f} s"


def prove_sequential(row, folder, baseline, lemmas, timeout):
    """Prove the mutated module equal to the original from reset, by k-induction."""
    tool = missing_formal_tool()
    if tool:
        return False, f"{tool} is not on PATH"
    top = module_of(baseline, row)
    if not top:
        return False, f"no module in {row['file']}"
    proved, note = lemmas.get(top, (False, f"no lemma proof of {top}"))
    if not proved:
        return False, f"not proved equivalent ({note})"
    files = rtl_files(folder, parse_test(row["test"])[0])
    text = sequential_sby(top, files, baseline, folder, "prove", INDUCTION_DEPTH, check=True)
    passed, status, seconds, log = run_sby(folder, "sequential", text, timeout)
    if not passed:
        return False, f"not proved equivalent ({status}), see {log}"
    return True, (f"proved equivalent from reset by k-induction of depth {INDUCTION_DEPTH} "
                  f"in {seconds:.1f} s ({note})")


def run_baseline(test, args, settings, plusargs):
    folder = Path(args.build) / "baseline" / f"{test[0]}.{test[1]}"
    if not bench_list(test[0])[0].exists():
        return test, "NO-BENCH", None
    make_copy(folder)
    built, log = build_check(folder, test[0], args.timeout)
    if not built:
        return test, "BUILD-FAIL", log
    status, _, log = run_test(folder, test, args, settings, plusargs)
    return test, status, log


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def status_word(row):
    return row["status"].split(":", 1)[0].strip().split(" in ", 1)[0]


def enclosing_module(row):
    words = row["status"].split(":", 1)[0].strip().split(" in ", 1)
    return words[1].strip() if len(words) == 2 else None


def accepted(row):
    return status_word(row) in ACCEPTED


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", default="",
                        help="comma-separated units to run (uod_enc, lib, ...); all when empty")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--tests", default="dv/tests/tests.list")
    parser.add_argument("--sim-run", default="", help="simulator command, from make when empty")
    parser.add_argument("--jobs", type=int, default=max(1, min(8, os.cpu_count() or 1)))
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--update-table", action="store_true",
                        help="write each run row's outcome into the status column")
    args = parser.parse_args()

    if not Path("rtl").is_dir() or not UNIT_DIR.is_dir():
        sys.exit("error: run from the repository root, where rtl/ and dv/unit/ are")
    for tool in ("slang", "make"):
        if shutil.which(tool) is None:
            sys.exit(f"error: {tool} is not on PATH")
    rows = mutants_draw.read_table(args.table)
    waived = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"error: {len(waived)} rows are waived ({', '.join(waived)}), "
                 f"at most {MAX_WAIVED} may be")

    units = {unit for unit in args.units.replace(",", " ").split() if unit}
    ids = {name for name in args.ids.replace(",", " ").split() if name}
    selected = [row for row in rows
                if (not units or mutants_draw.unit_of(Path(row["file"])) in units)
                and (not ids or row["id"] in ids)]
    if not selected:
        sys.exit("error: no row of the table is selected")

    if not args.sim_run:
        args.sim_run = sim_run_from_make()
    if shutil.which(shlex.split(args.sim_run)[0]) is None:
        sys.exit(f"error: {shlex.split(args.sim_run)[0]} is not on PATH")
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    plusargs = ecc_tables(build)
    settings = test_settings(args.tests)

    tests = sorted({parse_test(row["test"]) for row in selected})
    # The lemmas of a module with sequential rows are proved once, on the
    # original, beside the baseline runs
    sequential = {}
    for row in selected:
        if status_word(row) == SEQUENTIAL:
            top = module_of(Path("."), row)
            if top:
                sequential.setdefault(top, parse_test(row["test"])[0])
    baselines = {}
    lemmas = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        lemma_futures = [pool.submit(prove_lemmas, top, bench, args)
                         for top, bench in sorted(sequential.items())]
        for test, status, log in pool.map(
                lambda item: run_baseline(item, args, settings, plusargs), tests):
            baselines[test] = status
            print(f"baseline {' '.join(test):<28} {status:<10} {log or ''}", flush=True)
        for future in lemma_futures:
            top, proved, note = future.result()
            lemmas[top] = (proved, note)
            print(f"lemmas   {top:<28} {'PASS' if proved else 'FAIL':<10} {note}", flush=True)
        futures = {pool.submit(run_row, row, args, settings, plusargs, baselines, lemmas): row
                   for row in selected}
        outcomes = {}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcomes[row["id"]] = future.result()

    report = ["\t".join(["id", "unit", "class", "test", "outcome", "table status", "detail"])]
    counts = {}
    failures = []
    for row in selected:
        outcome, detail, _ = outcomes[row["id"]]
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome in COULD_NOT_RUN or (outcome == "survived" and not accepted(row)):
            failures.append(row["id"])
        unit = mutants_draw.unit_of(Path(row["file"]))
        report.append("\t".join([row["id"], unit, row["class"], row["test"], outcome,
                                 row["status"], detail]))
        print(f"{row['id']:<5} {unit:<9} {row['class']:<8} {outcome:<14} {row['test']:<22} "
              f"{detail}", flush=True)
        if args.update_table and not (outcome == "survived" and accepted(row)):
            row["status"] = outcome
    (build / "mutants_report.tsv").write_text("\n".join(report) + "\n")
    if args.update_table:
        mutants_draw.write_table(args.table, rows)

    killed = counts.get("killed", 0)
    runnable = sum(counts.get(name, 0) for name in ("killed", "survived"))
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"\n{len(selected)} rows run: {summary}")
    print(f"killed {killed} of {runnable} rows that ran")
    if failures:
        print(f"error: rows not killed and not accepted: {', '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
