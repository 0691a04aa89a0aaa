#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py : draws the RTL lines of the mutant table
# ============================================================================
"""Draw one-line RTL faults for the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

RTL_DIR = Path("rtl")
LIB_DIR = RTL_DIR / "lib"
SIM_LIST = RTL_DIR / "uod.f"
TOP_FILE = RTL_DIR / "uod_top.v"
UNIT_DIR = Path("dv/unit")
TESTS_LIST = Path("dv/tests/tests.list")
TOP_BENCH = "top"
DEFAULT_SEED = "uod-mutants"
DEFAULT_PER_CLASS = 15
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status"]

HEADER = """\
# ============================================================================
# mutants.tsv : one-line RTL faults and the tests that must catch them
# ============================================================================
#
# Every row is a deliberate test bug. It is applied only to a copy of the RTL
# in a build folder, never to rtl/, and the row's test must fail on that copy.
# Rows are drawn by scripts/mutants_draw.py and run by scripts/mutants_run.py.
# old and new are the code of the line before and after the fault. test is the
# bench and the test name as in the regression test list. status is the
# outcome of the last run: not run, killed, survived, build-error, line-gone,
# or waived, equivalent or equivalent-sequential with the reason after a
# colon. A row leaves the table only when it does not build or its line is
# gone, and later draws only add rows.
"""

# ----------------------------------------------------------------------------
# Lines
# ----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"module|endmodule|function|endfunction|generate|endgenerate|always|initial)\b")
NET_WITH_VALUE = re.compile(r"^\s*wire\b[^;=]*\b(\w+)\s*=[^=]")
LOOP_HEADER = re.compile(r"^\s*for\s*\(")
END_PREFIX = re.compile(r"^\s*end\b\s*")


def strip_comments(lines):
    """Yield (number, code) with comments removed."""
    in_block = False
    for number, line in enumerate(lines, 1):
        code = ""
        rest = line
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block = False
                    rest = rest[end + 2:]
                continue
            line_comment = rest.find("//")
            block = rest.find("/*")
            if line_comment >= 0 and (block < 0 or line_comment < block):
                code += rest[:line_comment]
                rest = ""
            elif block >= 0:
                code += rest[:block]
                in_block = True
                rest = rest[block + 2:]
            else:
                code += rest
                rest = ""
        yield number, code.rstrip()


def unit_files():
    listed = set()
    if SIM_LIST.exists():
        listed = {line.strip() for line in SIM_LIST.read_text().splitlines()}
    files = [path for path in sorted(RTL_DIR.glob("uod_*.v")) if path != TOP_FILE]
    files += [path for path in sorted(LIB_DIR.glob("*.v")) if str(path) in listed]
    return files


def genvars(codes):
    names = set()
    for _, code in codes:
        match = re.match(r"^\s*genvar\s+(.*);", code)
        if match:
            names.update(name.strip() for name in match.group(1).split(","))
    return names


def reset_lines(codes):
    """Line numbers inside the reset branch of a clocked block."""
    lines = set()
    depth = 0
    for number, code in codes:
        if depth == 0:
            reset = re.search(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)\s*(begin\b)?", code)
            if reset and reset.group(1):
                depth = 1
            elif reset and code[reset.end():].strip():
                lines.add(number)
            continue
        depth += len(re.findall(r"\bbegin\b", code))
        depth -= len(re.findall(r"\bend\b", code))
        if depth > 0:
            lines.add(number)
    return lines


def is_candidate(code, loop_vars):
    text = code.strip()
    if not text or text.startswith("`"):
        return False
    if NET_WITH_VALUE.match(code):
        return True
    if DECLARATION.match(code) or LOOP_HEADER.match(code):
        return False
    # Generate conditions pick structure, not logic.
    header = re.match(r"^\s*(?:end\s+)?(?:else\s+)?(?:if|case)\s*\((.*)", code)
    if header and any(re.search(rf"\b{re.escape(name)}\b", header.group(1))
                      for name in loop_vars):
        return False
    return True


# ----------------------------------------------------------------------------
# Expression regions
# ----------------------------------------------------------------------------
LVALUE = r"(?:\{[^{}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)"
CASE_LABEL = re.compile(
    r"^(\s*(?:default|[A-Za-z_]\w*|\d*'[bdhoBDHO][0-9a-fA-F_xzXZ]+|\d+)"
    r"(?:\s*,\s*(?:[A-Za-z_]\w*|\d*'[bdhoBDHO][0-9a-fA-F_xzXZ]+|\d+))*\s*:)(?!:)")


def statement_start(code):
    """Offset where a statement begins after any end, else or case label."""
    offset = 0
    match = END_PREFIX.match(code)
    if match and not code.strip().startswith("endcase"):
        offset = match.end()
    match = re.match(r"\s*else\b\s*", code[offset:])
    if match:
        offset += match.end()
    match = CASE_LABEL.match(code[offset:])
    if match and not code[offset:].lstrip().startswith(("assign", "if", "case")):
        offset += match.end()
    return offset


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def protected_spans(code):
    """Spans of assignment operators, which no operator may touch."""
    spans = []
    offset = statement_start(code)
    rest = code[offset:]
    condition = re.match(r"\s*(?:if|case|casez|casex)\s*\(", rest)
    if condition:
        close = matching_paren(code, offset + condition.end() - 1)
        if close < 0:
            return spans
        offset = close + 1
        rest = code[offset:]
        match = re.match(r"\s*begin\b", rest)
        if match:
            return spans
    match = re.match(r"\s*(?:assign\s+|wire\b[^=;]*?)?" + LVALUE + r"\s*(<=|=)(?!=)", rest)
    if match:
        spans.append((offset + match.start(1), offset + match.end(1)))
    return spans


def in_spans(position, length, spans):
    return any(start < position + length and position < end for start, end in spans)


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def find_token(code, pattern, spans):
    for match in re.finditer(pattern, code):
        if not in_spans(match.start(), match.end() - match.start(), spans):
            return match
    return None


def swap_token(pairs):
    def apply(code, spans):
        pattern = "|".join(f"(?:{left})" for left, _ in pairs)
        match = find_token(code, pattern, spans)
        if not match:
            return None
        for left, right in pairs:
            if re.fullmatch(left, match.group(0)):
                return code[:match.start()] + right + code[match.end():]
        return None
    return apply


def in_width(code, position):
    """True inside a bit range or a replication count, which set widths, not values."""
    if code[:position].count("[") > code[:position].count("]"):
        return True
    depth = 0
    for index in range(position, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            if depth == 0:
                return code[index + 1:].lstrip().startswith("{")
            depth -= 1
    return False


def bump_one(code, spans):
    for match in re.finditer(r"(?<![\w'])([+-])(\s*)1(?![\w'.])", code):
        if in_spans(match.start(), 1, spans) or in_width(code, match.start()):
            continue
        return code[:match.start()] + match.group(1) + match.group(2) + "2" + code[match.end():]
    return None


def drop_negation(code, spans):
    match = find_token(code, r"~(?![&|^])|!(?!=)", spans)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def swap_ternary(code, spans):
    """Swap both arms of the first ? : whose arms end on this line."""
    for start in (index for index, char in enumerate(code) if char == "?"):
        if in_spans(start, 1, spans):
            continue
        depth = 0
        nested = 0
        colon = -1
        for index in range(start + 1, len(code)):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and char == "?":
                nested += 1
            elif depth == 0 and char == ":":
                if nested == 0:
                    colon = index
                    break
                nested -= 1
        if colon < 0:
            continue
        depth = 0
        end = -1
        for index in range(colon + 1, len(code)):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    end = index
                    break
                depth -= 1
            elif depth == 0 and char in ";,":
                end = index
                break
        if end < 0:
            continue
        first = code[start + 1:colon].strip()
        second = code[colon + 1:end].strip()
        if not first or not second or first == second:
            continue
        return code[:start + 1] + " " + second + " : " + first + code[end:]
    return None


OPERATORS = [
    ("==/!=", swap_token([(r"==", "!="), (r"!=", "==")])),
    ("&&/||", swap_token([(r"&&", "||"), (r"\|\|", "&&")])),
    ("&/|", swap_token([(r"(?<![&~])&(?!&)", "|"), (r"(?<![|~])\|(?!\|)", "&")])),
    ("</<=", swap_token([(r"(?<![<])<=", "<"), (r"(?<![<])<(?![<=])", "<=")])),
    (">/>=", swap_token([(r"(?<![>])>=", ">"), (r"(?<![>=-])>(?![>=])", ">=")])),
    ("+1/-1", bump_one),
    ("1'b1/1'b0", swap_token([(r"1'b1", "1'b0"), (r"1'b0", "1'b1")])),
    ("~/!", drop_negation),
    ("?:", swap_ternary),
]


def mutate(code):
    spans = protected_spans(code)
    for name, operator in OPERATORS:
        new = operator(code, spans)
        if new is not None and new != code:
            return name, new
    return None, None


# ----------------------------------------------------------------------------
# Classes
# ----------------------------------------------------------------------------
CONTROL_WORDS = {
    "state", "st", "fsm", "phase", "step", "mode", "kind", "op", "valid", "vld", "req",
    "gnt", "grant", "ack", "busy", "go", "done", "flag", "flags", "cnt", "count",
    "credit", "ptr", "pend", "pending", "arm", "en", "enable", "hit", "match", "sel",
    "take", "wait", "alert", "full", "empty", "start", "stop", "err", "ec",
    "perr", "ue", "viol", "sat", "hold", "fire", "win", "timer", "tally", "live",
    "lock", "clr", "clear", "inc", "active", "open", "ready", "idle", "run", "due",
    "owed", "skip", "found", "ovf", "any", "left", "pass", "down",
}
GENERIC_WORDS = {"next", "nxt", "upd", "new", "base", "sum", "in", "out", "reg", "c", "d",
                 "q", "r", "n"}
STAGE_WORD = re.compile(r"^[ps]\d+$")


def role_word(name):
    """The word of a signal name that says what it holds."""
    words = [word for word in name.lower().split("_") if word]
    while len(words) > 1 and (words[-1] in GENERIC_WORDS or STAGE_WORD.match(words[-1])):
        words.pop()
    return words[-1] if words else ""


def declared_widths(codes):
    """Map of name to (packed width is one bit, has unpacked dimensions)."""
    widths = {}
    pattern = re.compile(
        r"^\s*(?:(?:input|output|inout)\s+)?(?:wire|reg|function)\s+(?:signed\s+)?"
        r"(\[[^\]]*\])?\s*(.*)")
    for _, code in codes:
        match = pattern.match(code)
        if not match:
            continue
        packed = match.group(1) is not None
        body = match.group(2).split("=", 1)[0]
        for part in body.split(","):
            name = re.match(r"\s*([A-Za-z_]\w*)\s*(\[)?", part)
            if name:
                widths[name.group(1)] = (not packed, name.group(2) is not None)
    return widths


def statement_head(codes, index):
    """The code of the line that starts the statement holding codes[index]."""
    for back in range(index, max(-1, index - 12), -1):
        code = codes[back][1]
        rest = code[statement_start(code):]
        if re.match(r"\s*(assign\b|wire\b|(?:if|case|casez|casex)\s*\(|\.\w+\s*\(|"
                    + LVALUE + r"\s*(<=|=)(?!=))", rest):
            return code
        if back < index and code.rstrip().endswith((";", "begin", "end")):
            break
    return codes[index][1]


def classify(codes, index, widths):
    head = statement_head(codes, index)
    rest = head[statement_start(head):]
    if re.match(r"\s*(?:if|case|casez|casex)\s*\(", rest):
        return "control"
    port = re.match(r"\s*\.(\w+)\s*\(", rest)
    if port:
        target, select = port.group(1), ""
    else:
        match = re.match(r"\s*(?:assign\s+|wire\b[^=;]*?\b(?=\w+\s*=))?\{?\s*([A-Za-z_]\w*)"
                         r"((?:\s*\[[^\]]*\])*)", rest)
        if not match:
            return "data"
        target, select = match.group(1), match.group(2)
    role = role_word(target)
    if role in CONTROL_WORDS or "cnt" in role or "count" in role:
        return "control"
    one_bit, unpacked = widths.get(target, (False, False))
    selects = re.findall(r"\[([^\]]*)\]", select)
    if unpacked and selects:
        selects = selects[1:]
    if one_bit and not selects:
        return "control"
    if selects and ":" not in selects[-1] and not unpacked:
        return "control"
    return "data"


def reset_class(codes, index, widths):
    """Class of a reset line, by its statement when it follows the condition."""
    number, code = codes[index]
    condition = re.search(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)", code)
    if condition and code[condition.end():].strip():
        return classify([(number, code[condition.end():])], 0, widths)
    return classify(codes, index, widths)


# ----------------------------------------------------------------------------
# Changed lines
# ----------------------------------------------------------------------------
HUNK = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")


def git(*words):
    result = subprocess.run(["git", *words], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"error: git {' '.join(words)} failed: {result.stderr.strip()}")
    return result.stdout


def changed_lines(revision):
    """Entries (file:line) that the working tree adds or modifies in rtl/ since revision."""
    check = subprocess.run(["git", "rev-parse", "--verify", "--quiet", f"{revision}^{{commit}}"],
                           capture_output=True, text=True, check=False)
    if check.returncode != 0:
        sys.exit(f"error: {revision} is not a git revision of this repository")
    if git("status", "--porcelain", "--", str(RTL_DIR)).strip():
        sys.exit(f"error: {RTL_DIR}/ has uncommitted changes; draw from committed RTL")
    diff = git("diff", "-U0", "--no-color", "--no-ext-diff", "--no-renames", revision,
               "--", str(RTL_DIR))
    entries = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[4:].strip()
            path = name[2:] if name.startswith("b/") else None
            continue
        match = HUNK.match(line)
        if match and path:
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            entries.update(f"{path}:{number}" for number in range(start, start + count))
    return entries


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def bench_lists():
    benches = {}
    for path in sorted(UNIT_DIR.glob("*.f")):
        benches[path.stem] = {line.strip() for line in path.read_text().splitlines()}
    return benches


def unit_of(path):
    if path.parent == LIB_DIR:
        return "lib"
    return "_".join(path.stem.split("_")[:2])


def listed_tests(path):
    """First test name of every bench in the regression test list."""
    names = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2:
                names.setdefault(words[0], words[1])
    return names


def test_of(path, benches, names, top_test=None):
    """The unit bench that compiles the file, else the top-level test if one is given,
    else the bench that its unit is expected to get."""
    bench = next((bench for bench, files in benches.items() if str(path) in files), None)
    if bench is None and top_test:
        return f"{TOP_BENCH} {top_test}"
    bench = bench or f"{unit_of(path)}_tb"
    return f"{bench} {names.get(bench, 'all')}"


def top_tests(path):
    """Names of the top-level tests in the regression test list."""
    names = set()
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and words[0] == TOP_BENCH:
                names.add(words[1])
    return names


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: {path}: row with {len(fields)} fields: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in rows:
        for column in COLUMNS:
            if "\t" in row[column] or "\n" in row[column]:
                sys.exit(f"error: a tab or newline in the {column} of row {row['id']}")
        lines.append("\t".join(row[column] for column in COLUMNS))
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")


# shuf takes its random bits from this stream, so that a draw can be repeated
# exactly from the same RTL and seed.
def random_source(seed, size):
    blocks = []
    for counter in range((size + 31) // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return b"".join(blocks)[:size]


def shuffled(entries, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_source(seed, 1 << 20))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(entries) + "\n", capture_output=True,
                                text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"error: shuf failed: {result.stderr.strip()}")
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults.")
    parser.add_argument("--out", required=True, help="table to write")
    parser.add_argument("--append", action="store_true",
                        help="keep the rows of the table and add rows to fill the classes")
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--per-class", type=int, default=DEFAULT_PER_CLASS,
                        help="rows of each class in the table, or with --changed-since "
                             "rows of each class that this draw adds")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from rtl/ lines added or modified since git revision REV")
    parser.add_argument("--top-test", metavar="NAME",
                        help="top-level test of the rows on files that no unit bench compiles")
    parser.add_argument("--candidates", help="also write every candidate line here")
    args = parser.parse_args()

    if not RTL_DIR.is_dir():
        sys.exit("error: run from the repository root, where rtl/ is")
    if args.per_class < 1:
        sys.exit("error: --per-class must be 1 or more")
    if args.top_test and args.top_test not in top_tests(TESTS_LIST):
        sys.exit(f"error: {args.top_test} is not a top-level test of {TESTS_LIST}")

    rows = read_table(args.out) if args.append else []
    if not args.append and Path(args.out).exists():
        sys.exit(f"error: {args.out} exists; later draws only add rows (--append)")
    taken = {(row["file"], row["old"]) for row in rows}
    counts = {"control": 0, "data": 0}
    # A draw from changed lines counts only the rows that it adds.
    if not args.changed_since:
        for row in rows:
            counts[row["class"]] += 1
    changed = changed_lines(args.changed_since) if args.changed_since else None

    files = unit_files()
    if not files:
        sys.exit("error: no RTL unit found")
    benches = bench_lists()
    names = listed_tests(TESTS_LIST)
    sources = {}
    entries = []
    for path in files:
        codes = list(strip_comments(path.read_text().splitlines()))
        loop_vars = genvars(codes)
        widths = declared_widths(codes)
        resets = reset_lines(codes)
        sources[str(path)] = (codes, widths)
        # A data register's reset value is seen at no port before its first
        # valid transfer, so those lines are left out.
        entries += [f"{path}:{number}" for index, (number, code) in enumerate(codes)
                    if is_candidate(code, loop_vars)
                    and not (number in resets and reset_class(codes, index, widths) == "data")
                    and (changed is None or f"{path}:{number}" in changed)]
    if not entries:
        sys.exit("error: no candidate line" +
                 (f" changed since {args.changed_since}" if changed is not None else ""))

    order = shuffled(entries, args.seed)
    log = []
    next_id = max((int(row["id"].lstrip("M")) for row in rows), default=0) + 1
    for entry in order:
        if all(count >= args.per_class for count in counts.values()):
            break
        file_name, number = entry.rsplit(":", 1)
        codes, widths = sources[file_name]
        index = int(number) - 1
        code = codes[index][1]
        operator, new = mutate(code)
        if operator is None:
            log.append(f"{entry}\tskipped\tno operator applies")
            continue
        old = code.strip()
        new = new.strip()
        if (file_name, old) in taken:
            log.append(f"{entry}\tskipped\tline already in the table")
            continue
        kind = classify(codes, index, widths)
        if counts[kind] >= args.per_class:
            log.append(f"{entry}\tskipped\t{kind} class full")
            continue
        counts[kind] += 1
        taken.add((file_name, old))
        rows.append({
            "id": f"M{next_id:02d}",
            "file": file_name,
            "line": number,
            "class": kind,
            "old": old,
            "new": new,
            "test": test_of(Path(file_name), benches, names, args.top_test),
            "status": "not run",
        })
        log.append(f"{entry}\tM{next_id:02d}\t{kind}\t{operator}")
        next_id += 1

    if args.candidates:
        Path(args.candidates).parent.mkdir(parents=True, exist_ok=True)
        Path(args.candidates).write_text("\n".join(order + [""] + log) + "\n")
    if any(count < args.per_class for count in counts.values()):
        sys.exit(f"error: too few lines for {args.per_class} rows a class: {counts}")
    write_table(args.out, rows)
    scope = f" changed since {args.changed_since}" if changed is not None else ""
    print(f"{len(rows)} rows in {args.out} from {len(entries)} candidate lines{scope} "
          f"in {len(files)} files")
    return 0


if __name__ == "__main__":
    sys.exit(main())
