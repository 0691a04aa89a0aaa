#!/usr/bin/env python3
# ============================================================================
# check_regs_header.py : compare the C register header with the RTL includes
# ============================================================================
"""Check sw/uod_regs.h against the register-map, opcode and timing includes.

Every localparam of the register map must appear in the header with the same
value, every UOD_REG_ address in the header must exist in the register map,
and every header name that the opcode or timing include also defines must
agree with it. Reset and floor values are matched to the timing include by
name. Any mismatch, missing name or unparsed line exits with status 1.
"""

import argparse
import re
import sys
from pathlib import Path

LOCALPARAM = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
DEFINE = re.compile(r"#define\s+(\w+)\s+(\S+)\s*$")
VERILOG_NUMBER = re.compile(r"^(-?)(?:(\d+)?'([hdbo]))?([0-9a-fA-F_]+)$")
BASES = {"h": 16, "d": 10, "b": 2, "o": 8, None: 10}


def verilog_value(text):
    match = VERILOG_NUMBER.match(text.strip().replace(" ", ""))
    if not match:
        return None
    sign, _, base, digits = match.groups()
    value = int(digits.replace("_", ""), BASES[base])
    return -value if sign else value


def read_include(path, errors):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//", 1)[0]
        if "localparam" not in code:
            continue
        found = LOCALPARAM.findall(code)
        if len(found) != code.count("localparam"):
            errors.append(f"{path}:{number}: unparsed localparam line")
            continue
        for name, text in found:
            value = verilog_value(text)
            if value is None:
                errors.append(f"{path}:{number}: unparsed value '{text.strip()}' of {name}")
            else:
                values[name] = value
    return values


def read_header(path, errors):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.startswith("#define"):
            continue
        match = DEFINE.match(line)
        if not match:
            if line.split()[1:2] != ["UOD_REGS_H"]:
                errors.append(f"{path}:{number}: unparsed define")
            continue
        name, text = match.groups()
        try:
            values[name] = int(text.rstrip("uU"), 0)
        except ValueError:
            errors.append(f"{path}:{number}: unparsed value '{text}' of {name}")
    return values


def timing_names(name):
    """Timing-include names that a header _RESET or _FLOOR name stands for."""
    for suffix, timing_suffix in (("_RESET", "_RST"), ("_FLOOR", "_MIN")):
        if name.endswith(suffix):
            stem = name[len("UOD_"):-len(suffix)]
            return [f"UOD_{stem.replace('_', '')}{timing_suffix}", f"UOD_{stem}{timing_suffix}"]
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--header", default="sw/uod_regs.h")
    parser.add_argument("--include-dir", default="rtl/include")
    args = parser.parse_args()

    errors = []
    include_dir = Path(args.include_dir)
    regmap = read_include(include_dir / "uod_regmap.vh", errors)
    ops = read_include(include_dir / "uod_ops.vh", errors)
    timing = read_include(include_dir / "uod_timing.vh", errors)
    header = read_header(Path(args.header), errors)
    if not regmap or not header or not timing:
        errors.append("an input file holds no definitions")

    checked = 0
    for name, value in sorted(regmap.items()):
        if name not in header:
            errors.append(f"{name} is in the register map but not in the header")
        elif header[name] != value:
            errors.append(f"{name}: header {header[name]:#x}, register map {value:#x}")
        else:
            checked += 1

    unmatched = []
    for name, value in sorted(header.items()):
        if name.startswith("UOD_REG_") and name not in regmap:
            errors.append(f"{name} is an address in the header but not in the register map")
        elif name in ops:
            checked += 1
            if ops[name] != value:
                errors.append(f"{name}: header {value}, opcode include {ops[name]}")
        elif name in timing:
            checked += 1
            if timing[name] != value:
                errors.append(f"{name}: header {value}, timing include {timing[name]}")
        elif name not in regmap:
            matches = [timing[other] for other in timing_names(name) if other in timing]
            if matches:
                checked += 1
                if matches[0] != value:
                    errors.append(f"{name}: header {value}, timing include {matches[0]}")
            else:
                unmatched.append(name)

    # Addresses must be distinct
    addresses = {}
    for name, value in regmap.items():
        if name.startswith("UOD_REG_"):
            if value in addresses:
                errors.append(f"{name} and {addresses[value]} share address {value:#04x}")
            addresses[value] = name

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    print(f"{checked} header values checked against the RTL includes, "
          f"{len(unmatched)} header-only values not checked: {' '.join(unmatched)}")
    if errors:
        print(f"FAILED: {len(errors)} errors", file=sys.stderr)
        return 1
    print("register header matches the RTL includes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
