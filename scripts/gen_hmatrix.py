#!/usr/bin/env python3
# ============================================================================
# gen_hmatrix.py : writes the H matrix localparam include
# ============================================================================
"""Write rtl/include/uod_hmatrix.vh, the H matrix of the 128+8 SEC code.

Columns are 8-bit values, bit i being the row of check bit i. They are
assigned to codeword positions as follows:

* data bits 0 to 119 take the odd-weight values of weight 3 or more, in
  ascending numeric order;
* data bits 120 to 127 take the even columns, the weight-2 values
  (1 << k) | (1 << ((k + 1) % 8)) for k = 0 to 7, an 8-cycle over the rows,
  so no even column is the XOR of two others and every row covers exactly
  65 data bits;
* check bits 128 to 135 take the unit values 1 << i.

Three reserved syndromes mark poisoned halves of a codeword: one the low
half (data bits 63:0), one the high half, and 0xFF both. Each has even weight,
is no column and is not the XOR of two even columns, so a single-bit error on
one of the even-column data bits of a marked codeword is still flagged. No two
of them differ by an even column, so that such an error never turns one mark
into another.

A half mark is written with a fixed 64-bit fill in the half that it marks,
and the decoder takes it as a mark only when that half holds the fill. Every
even syndrome that is no column is also reached by 64 double-bit errors of a
clean codeword, so a codeword whose marked half already equals the fill and
whose two flipped bits both lie outside that half passes as a half mark, with
any flipped data bit in the known half returned unflagged. Among the pairs
that keep the rules above, the half marks are the pair with the fewest such
double errors, the smallest values winning a tie.

The fill has 32 ones and is drawn from a fixed-seed generator. Of the draws,
the one farthest from every 64-bit pattern that repeats with a period of 1 to
16 bits is kept (all-zero, all-one, stripes and checkerboards among them), the
distance to a period being the number of bits outside the majority of their
residue class.

Usage: gen_hmatrix.py [OUTPUT]   (default rtl/include/uod_hmatrix.vh)
"""

import os
import random
import sys

DATA_W = 128
CHK_W = 8
CW_W = DATA_W + CHK_W
POISON = 0xFF
LOW_HALF = range(DATA_W // 2)
HIGH_HALF = range(DATA_W // 2, DATA_W)
HALF_W = DATA_W // 2
FILL_SEED = 2026
FILL_DRAWS = 4096
FILL_MAX_PERIOD = 16


def weight(value):
    return bin(value).count("1")


def build_columns():
    odd = [v for v in range(256) if weight(v) % 2 == 1 and weight(v) >= 3]
    even = [(1 << k) | (1 << ((k + 1) % CHK_W)) for k in range(CHK_W)]
    unit = [1 << i for i in range(CHK_W)]
    columns = odd + even + unit
    assert len(columns) == CW_W and len(set(columns)) == CW_W
    return columns


def hidden_double_errors(columns, mark, marked_half, known_half):
    return sum(1 for a in range(CW_W) for b in range(a + 1, CW_W)
               if columns[a] ^ columns[b] == mark
               and a not in marked_half and b not in marked_half
               and (a in known_half or b in known_half))


def choose_marks(columns):
    candidates = [v for v in range(1, 1 << CHK_W)
                  if not mark_faults(columns, (v, POISON))]
    low_cost = {v: hidden_double_errors(columns, v, LOW_HALF, HIGH_HALF) for v in candidates}
    high_cost = {v: hidden_double_errors(columns, v, HIGH_HALF, LOW_HALF) for v in candidates}
    pairs = [(low_cost[low] + high_cost[high], low, high)
             for low in candidates for high in candidates
             if not mark_faults(columns, (low, high, POISON))]
    if not pairs:
        raise SystemExit("error: no pair of half marks keeps the mark rules")
    _, low, high = min(pairs)
    return (("UOD_MARK_LO_SYN", low, "low half"),
            ("UOD_MARK_HI_SYN", high, "high half"),
            ("UOD_POISON_SYN", POISON, "both halves"))


def mark_faults(columns, values):
    even = [c for c in columns if weight(c) % 2 == 0]
    even_sums = {a ^ b for a in even for b in even if a != b}
    faults = []
    for value in values:
        if weight(value) % 2:
            faults.append("mark %02x has odd weight" % value)
        if value in columns:
            faults.append("mark %02x is a column" % value)
        if value in even_sums:
            faults.append("mark %02x is the XOR of two even columns" % value)
    for index, first in enumerate(values):
        for second in values[index + 1:]:
            if first == second:
                faults.append("mark %02x is reserved twice" % first)
            elif first ^ second in even:
                faults.append("marks %02x and %02x differ by an even column" % (first, second))
    return faults


def period_distance(value, period):
    distance = 0
    for residue in range(period):
        bits = [(value >> i) & 1 for i in range(residue, HALF_W, period)]
        distance += min(sum(bits), len(bits) - sum(bits))
    return distance


def choose_fill():
    draw = random.Random(FILL_SEED)
    best = None
    for _ in range(FILL_DRAWS):
        positions = draw.sample(range(HALF_W), HALF_W // 2)
        value = sum(1 << p for p in positions)
        distance = min(period_distance(value, p) for p in range(1, FILL_MAX_PERIOD + 1))
        if best is None or distance > best[0]:
            best = (distance, value)
    return best[1]


def row_masks(columns):
    masks = []
    for row in range(CHK_W):
        mask = 0
        for bit in range(DATA_W):
            if (columns[bit] >> row) & 1:
                mask |= 1 << bit
        masks.append(mask)
    return masks


def render(columns, masks, marks, fill):
    packed_cols = 0
    for position, column in enumerate(columns):
        packed_cols |= column << (CHK_W * position)
    packed_rows = 0
    for row, mask in enumerate(masks):
        packed_rows |= mask << (DATA_W * row)

    lines = [
        "// " + "=" * 76,
        "// uod_hmatrix.vh : H matrix, generated by scripts/gen_hmatrix.py",
        "// " + "=" * 76,
        "",
        "// Column of codeword bit p in [8p+7:8p]",
        "localparam [%d:0] UOD_H_COLS =" % (CW_W * CHK_W - 1),
        "    %d'h%0*x;" % (CW_W * CHK_W, CW_W * CHK_W // 4, packed_cols),
        "",
        "// Data bits of check bit i in [128i+127:128i]",
        "localparam [%d:0] UOD_H_ROWS =" % (DATA_W * CHK_W - 1),
        "    %d'h%0*x;" % (DATA_W * CHK_W, DATA_W * CHK_W // 4, packed_rows),
        "",
    ]
    lines.append("// Poison mark syndromes, by halves marked")
    for name, value, halves in marks:
        lines.append("localparam [%d:0] %-15s = %d'h%02x;  // %s" % (CHK_W - 1, name, CHK_W, value,
                                                                  halves))
    lines.append("")
    lines.append("// Data of a half mark's half")
    lines.append("localparam [%d:0] UOD_HALF_FILL = %d'h%016x;" % (HALF_W - 1, HALF_W, fill))
    lines.append("")
    return "\n".join(lines)


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    default = os.path.join(root, "rtl", "include", "uod_hmatrix.vh")
    output = sys.argv[1] if len(sys.argv) > 1 else default
    columns = build_columns()
    marks = choose_marks(columns)
    with open(output, "w", encoding="ascii") as handle:
        handle.write(render(columns, row_masks(columns), marks, choose_fill()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
