#!/usr/bin/env python3
# ============================================================================
# cover_report.py : lists every cover point with its hit count
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

from run_tests import TOP_BENCH, VERILATOR, is_known, read_runs

COVER_LINE = re.compile(r"^COVER\b.*$", re.MULTILINE)
COVER_FIELDS = re.compile(r"^COVER (\S+) (\d+)$")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def checker_points(path, errors):
    """User points of the merged Verilator data, by hierarchical name."""
    points = {}
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = DATA_LINE.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed coverage line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, _, value = item.partition("\x02")
            fields[key] = value
        if fields.get("t") != "user":
            continue
        name = fields.get("h")
        if not name:
            errors.append(f"{path}:{number}: cover point without a hierarchical name")
            continue
        where = f"{fields.get('f', '?')}:{fields.get('l', '?')}"
        count, _ = points.get(name, (0, where))
        points[name] = (count + int(match.group(2)), where)
    return points


def bench_points(runs, data_dir, known, errors, notes):
    """COVER lines of the top-level testbench, summed over every simulator that
    ran each line, and the number of logs read in each simulator."""
    points = {}
    logs = {}
    for run in runs:
        if run["simulator"] == VERILATOR and \
                not (Path(data_dir) / f"{run['run']}.dat").exists():
            message = f"the Verilator run {run['run']} left no coverage data in {data_dir}"
            if is_known(known, run["test"], run["seed"]):
                notes.append(message + " (known issue)")
            else:
                errors.append(message)
    top_runs = [run for run in runs if run["bench"] == TOP_BENCH]
    if not top_runs:
        errors.append("no top-level run in the list of runs")
    for run in top_runs:
        log = Path(run["log"])
        if not log.exists():
            errors.append(f"{log} is missing")
            continue
        logs[run["simulator"]] = logs.get(run["simulator"], 0) + 1
        lines = COVER_LINE.findall(log.read_text(errors="replace"))
        if not lines and is_known(known, run["test"], run["seed"]):
            notes.append(f"{log} holds no cover report (known issue)")
        elif not lines:
            errors.append(f"{log} holds no cover report")
        for line in lines:
            match = COVER_FIELDS.match(line.strip())
            if not match:
                errors.append(f"{log}: unparsed line '{line.strip()}'")
                continue
            points[match.group(1)] = points.get(match.group(1), 0) + int(match.group(2))
    return points, logs


def listed(path, errors):
    excluded = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            errors.append(f"{path}:{number}: expected '<name> <reason>'")
            continue
        excluded[words[0]] = words[1]
    return excluded


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Report every cover point as hit, excluded or missed.")
    parser.add_argument("--merged", required=True, help="merged Verilator coverage data")
    parser.add_argument("--data", required=True, help="folder of the per-run coverage data")
    parser.add_argument("--runs", required=True, help="list of runs that the test runner wrote")
    parser.add_argument("--excluded", required=True, help="list of excluded cover points")
    parser.add_argument("--known", required=True, help="list of tests known to fail")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    errors = []
    notes = []
    for path in (args.merged, args.runs, args.excluded, args.known):
        if not Path(path).exists():
            sys.exit(f"error: {path} is missing")
    checkers = checker_points(args.merged, errors)
    bench, logs = bench_points(read_runs(args.runs), args.data, listed(args.known, errors),
                               errors, notes)
    excluded = listed(args.excluded, errors)
    if not checkers:
        errors.append(f"no cover point of a bound checker in {args.merged}")

    rows = [("kind", "cover point", "count", "status")]
    counts = {"hit": 0, "excluded": 0, "missed": 0}
    entries = [("checker", name, count, where) for name, (count, where) in sorted(checkers.items())]
    entries += [("bench", name, count, "") for name, count in sorted(bench.items())]
    for kind, name, count, where in entries:
        if name in excluded:
            status = "excluded: " + excluded[name]
            counts["excluded"] += 1
        elif count > 0:
            status = "hit"
            counts["hit"] += 1
        else:
            status = "missed"
            counts["missed"] += 1
            errors.append(f"cover point {name} {where} was not hit and is not excluded".replace("  ", " "))
        rows.append((kind, name, str(count), status))

    names = set(checkers) | set(bench)
    for name in excluded:
        if name not in names:
            errors.append(f"excluded cover point {name} matches no cover point")

    widths = [max(len(row[column]) for row in rows) for column in range(3)]
    table = ["  ".join([cell.ljust(width) for cell, width in zip(row[:3], widths)] + [row[3]])
             for row in rows]
    closing = (f"cover points: {len(entries)}, {counts['hit']} hit, {counts['excluded']} excluded, "
               f"{counts['missed']} missed ({len(checkers)} of bound checkers, "
               f"{len(bench)} of the testbench, from the top-level logs of "
               f"{', '.join(f'{count} {name}' for name, count in sorted(logs.items()))} runs)")
    text = "\n".join(table + [""] + notes + [closing]) + "\n"
    Path(args.output).write_text(text)
    print(text, end="")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
