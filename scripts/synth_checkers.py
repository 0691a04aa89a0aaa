#!/usr/bin/env python3
# ============================================================================
# synth_checkers.py : cell counts of the kept tree checkers
# ============================================================================

import argparse
import fnmatch
import re
import sys
from pathlib import Path

MODULE = re.compile(r"\bmodule\s+(\\\S+|[\w$]+)\s*(?:#\s*\(.*?\)\s*)?\((.*?)\)\s*;(.*?)\bendmodule\b",
                    re.S)
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*)\)\s*$", re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
DECLARATIONS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
                "tri", "wand", "wor", "parameter", "localparam", "specify", "initial", "always"}


class NetlistError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def clean_name(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    if not path.is_file():
        raise NetlistError(f"{path} is missing")
    text = strip_comments(path.read_text())
    modules = {}
    for match in MODULE.finditer(text):
        name = clean_name(match.group(1))
        instances = []
        for statement in match.group(3).split(";"):
            words = statement.split()
            if not words or words[0] in DECLARATIONS:
                continue
            found = INSTANCE.match(statement)
            if not found:
                raise NetlistError(f"unparsed statement in module {name}: {statement.strip()[:80]}")
            pins = {pin: net for pin, net in PIN.findall(found.group(3))}
            instances.append((clean_name(found.group(1)), clean_name(found.group(2)), pins))
        modules[name] = instances
    if not modules:
        raise NetlistError(f"no module in {path}")
    return modules


def parse_weights(specs):
    weights = []
    for spec in specs:
        parts = spec.split(":")
        if len(parts) != 3 or not parts[2].isdigit():
            raise NetlistError(f"weight {spec} is not CELL_PATTERN:OUTPUT_PIN:WEIGHT")
        weights.append((parts[0], parts[1], int(parts[2])))
    return weights


def count_cells(modules, module, weights, totals):
    for cell, _, pins in modules[module]:
        if cell in modules:
            count_cells(modules, cell, weights, totals)
            continue
        totals["cells"] += 1
        for pattern, pin, weight in weights:
            if fnmatch.fnmatchcase(cell, pattern) and pins.get(pin, ""):
                totals["xor"] += weight
                totals.setdefault(cell, 0)
                totals[cell] += 1
                break


def main():
    parser = argparse.ArgumentParser(description="Cell counts of the kept tree checkers")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--instances", required=True, nargs="+")
    parser.add_argument("--weights", required=True, nargs="+",
                        help="CELL_PATTERN:OUTPUT_PIN:WEIGHT of each XOR cell")
    parser.add_argument("--min-xor", required=True, type=int)
    parser.add_argument("--label", default="checker", help="word that starts each result line")
    args = parser.parse_args()

    try:
        modules = read_netlist(args.netlist)
        weights = parse_weights(args.weights)
        if args.top not in modules:
            raise NetlistError(f"top module {args.top} is not in {args.netlist}")
    except NetlistError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    status = 0
    top_cells = {name: cell for cell, name, _ in modules[args.top]}
    for instance in args.instances:
        module = top_cells.get(instance)
        if module is None:
            print(f"error: instance {instance} is missing from {args.top}", file=sys.stderr)
            status = 1
            continue
        if module not in modules:
            print(f"error: instance {instance} is a cell ({module}), not a kept module",
                  file=sys.stderr)
            status = 1
            continue
        totals = {"cells": 0, "xor": 0}
        count_cells(modules, module, weights, totals)
        kinds = ", ".join(f"{name} {count}" for name, count in sorted(totals.items())
                          if name not in ("cells", "xor"))
        print(f"{args.label} {instance} ({module}): {totals['cells']} cells, "
              f"weighted XOR count {totals['xor']} (minimum {args.min_xor}): {kinds or 'none'}")
        if totals["xor"] < args.min_xor:
            print(f"error: {instance} has a weighted XOR count of {totals['xor']}, below "
                  f"{args.min_xor}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
