#!/usr/bin/env python3
# ============================================================================
# ecc_tables.py : checks the H matrix and writes error tables
# ============================================================================
"""Recompute the single- and double-error outcomes of the 128+8 SEC code.

The H matrix is read from rtl/include/uod_hmatrix.vh (UOD_H_COLS, UOD_H_ROWS
and the mark syndromes UOD_MARK_LO_SYN, UOD_MARK_HI_SYN, UOD_POISON_SYN) and
handled as a GF(2) array, with the fill UOD_HALF_FILL of a half mark. The
script exits with status 1 when a rule of the code is broken, when x8 reads
do not give exactly 1,536 miscorrected and 7,644 flagged double-bit patterns,
when an x8 masked write onto a flagged double error can write normal check
bits over a flipped bit, or when x4 half reads of codewords whose halves each
differ from the fill in two or more bits return more than the specification's
limit of 1,536 double-bit patterns wrong with rue low. The counts for a half
equal to the fill or one bit from it are printed as the stated limit of half
marks and checked against nothing. The rules are:

* 136 distinct nonzero columns, all 128 odd-weight values among them;
* check bit i (codeword bit 128+i) on the unit column with bit i set;
* exactly 8 even columns, none the XOR of two other even columns;
* the row masks agree with the columns over the 128 data bits;
* each mark syndrome has even weight, is no column and is not the XOR of
  two even columns;
* the three mark syndromes are distinct and no two differ by an even column.

Codeword bit positions run from 0 to 135, data in 0 to 127 and check bits in
128 to 135. Both tables hold one pattern per line as space-separated hex
fields, which $readmemh reads as consecutive words.

Single table, 136 lines "a pos": the error bit a and the bit the decoder
flips (equal to a for every line of a correct code).

Double table, 9,180 lines "a b outcome pos", with a < b, ordered by a and then
by b. outcome 0 means flagged uncorrectable (pos is ff, nothing is flipped),
and outcome 1 means miscorrected, pos being the bit the decoder flips.

Usage: ecc_tables.py [--vh PATH] [--double PATH] [--single PATH]
"""

import argparse
import itertools
import os
import re
import sys

import galois
import numpy as np

DATA_W = 128
CHK_W = 8
CW_W = DATA_W + CHK_W
MISCORRECT_LIMIT = 1536
FLAGGED = 0
MISCORRECTED = 1
NO_POS = 0xFF
MARK_NAMES = ("UOD_MARK_LO_SYN", "UOD_MARK_HI_SYN", "UOD_POISON_SYN")
HALF_W = DATA_W // 2
HALVES = (range(HALF_W), range(HALF_W, DATA_W))
# Distance of a half from the fill: 0, 1, or FAR for two bits or more
FAR = 2

GF2 = galois.GF(2)


def parse_include(path):
    text = open(path, encoding="ascii").read()
    values = {}
    for match in re.finditer(r"localparam\s*\[(\d+):0\]\s*(\w+)\s*=\s*(\d+)'h([0-9a-fA-F_]+)\s*;", text):
        msb, name, width, digits = match.groups()
        if int(msb) + 1 != int(width):
            raise ValueError("%s: range and literal width differ" % name)
        values[name] = int(digits.replace("_", ""), 16)
    for name in ("UOD_H_COLS", "UOD_H_ROWS", "UOD_HALF_FILL") + MARK_NAMES:
        if name not in values:
            raise ValueError("%s missing from %s" % (name, path))
    columns = [(values["UOD_H_COLS"] >> (CHK_W * p)) & 0xFF for p in range(CW_W)]
    rows = [(values["UOD_H_ROWS"] >> (DATA_W * i)) & ((1 << DATA_W) - 1) for i in range(CHK_W)]
    return columns, rows, {name: values[name] for name in MARK_NAMES}, values["UOD_HALF_FILL"]


def to_matrix(columns):
    bits = np.array([[(c >> i) & 1 for c in columns] for i in range(CHK_W)], dtype=np.uint8)
    return GF2(bits)


def weight(value):
    return bin(value).count("1")


def check_rules(columns, rows, marks, matrix):
    faults = []
    if len(set(columns)) != CW_W or 0 in columns:
        faults.append("columns are not 136 distinct nonzero values")
    odd_all = {v for v in range(256) if weight(v) % 2 == 1}
    if not odd_all <= set(columns):
        faults.append("not every odd-weight value is a column")
    for i in range(CHK_W):
        if columns[DATA_W + i] != 1 << i:
            faults.append("check bit %d is not on unit column %02x" % (i, 1 << i))
    even = [c for c in columns if weight(c) % 2 == 0]
    if len(even) != CHK_W:
        faults.append("%d even columns instead of 8" % len(even))
    even_sums = {a ^ b for a in even for b in even if a != b}
    for column in even:
        if column in even_sums:
            faults.append("even column %02x is the XOR of two others" % column)
    if np.linalg.matrix_rank(matrix) != CHK_W:
        faults.append("H does not have full rank")
    for i in range(CHK_W):
        expected = sum(1 << p for p in range(DATA_W) if (columns[p] >> i) & 1)
        if rows[i] != expected:
            faults.append("row mask %d disagrees with the columns" % i)
    for name, mark in marks.items():
        if mark == 0 or weight(mark) % 2 or mark in columns:
            faults.append("%s %02x is zero, odd or a column" % (name, mark))
        if mark in even_sums:
            faults.append("%s %02x is the XOR of two even columns" % (name, mark))
    names = list(marks)
    for index, first in enumerate(names):
        for second in names[index + 1:]:
            difference = marks[first] ^ marks[second]
            if difference == 0 or difference in even:
                faults.append("%s and %s differ by %02x" % (first, second, difference))
    return faults


def syndromes(matrix, errors):
    product = matrix @ GF2(errors)
    weights = (1 << np.arange(CHK_W)).astype(np.int64)
    return weights @ np.asarray(product, dtype=np.int64)


def decode(columns, syndrome_values):
    position_of = {c: p for p, c in enumerate(columns)}
    return [position_of.get(int(s), None) for s in syndrome_values]


def single_table(matrix, columns):
    errors = np.eye(CW_W, dtype=np.uint8)
    return decode(columns, syndromes(matrix, errors))


def double_table(matrix, columns):
    pairs = [(a, b) for a in range(CW_W) for b in range(a + 1, CW_W)]
    errors = np.zeros((CW_W, len(pairs)), dtype=np.uint8)
    for index, (a, b) in enumerate(pairs):
        errors[a, index] = 1
        errors[b, index] = 1
    flips = decode(columns, syndromes(matrix, errors))
    return pairs, flips


class X4Code:
    """Decoder and write outcomes of x4 half reads on a double-bit error.

    The codeword is clean, and half h of it lies at a given distance from
    the fill (0, 1 or FAR). A half mark's syndrome is accepted only when the
    received half equals the fill, which is possible for some codeword of the
    class exactly when the errors in that half number the distance (FAR
    standing for 2, the most a double error can flip in one half). Each
    pattern counts once when some codeword of the class reads it silently.
    """

    def __init__(self, columns, marks):
        self.columns = columns
        self.half_marks = (marks["UOD_MARK_LO_SYN"], marks["UOD_MARK_HI_SYN"])

    def outcomes(self, a, b, pos, distance):
        """Possible (unknown halves, wrong bits) after decoding the pattern."""
        if pos is not None:
            return [((False, False), {a, b, pos})]
        syndrome = self.columns[a] ^ self.columns[b]
        wrong = {a, b}
        results = [((True, True), wrong)]
        for half, mark in enumerate(self.half_marks):
            in_half = sum(1 for bit in wrong if bit in HALVES[half])
            if syndrome == mark and in_half == distance[half]:
                unknown = (half == 0, half == 1)
                results.append((unknown, wrong))
        return results

    @staticmethod
    def silent_half(unknown, wrong, half):
        return not unknown[half] and any(bit in HALVES[half] for bit in wrong)

    def is_silent(self, a, b, pos, distance):
        return any(self.silent_half(unknown, wrong, half)
                   for unknown, wrong in self.outcomes(a, b, pos, distance) for half in range(2))

    def silent_reads(self, pairs, flips, distance):
        return sum(1 for (a, b), pos in zip(pairs, flips) if self.is_silent(a, b, pos, distance))

    def silent_writes(self, pairs, flips, distance):
        """An x4 WR of half h, then a read of the other half g."""
        count = 0
        for (a, b), pos in zip(pairs, flips):
            silent = False
            for unknown, wrong in self.outcomes(a, b, pos, distance):
                for half in range(2):
                    other = 1 - half
                    # The other half is kept whole. Marked when unknown, and
                    # then written as the fill and flagged on reads.
                    if not unknown[other] and any(bit in HALVES[other] for bit in wrong):
                        silent = True
            count += silent
        return count

    def worst_near(self, pairs, flips, half):
        """Most patterns silent on one codeword whose half is one bit from the fill.

        Such a codeword is reached only by patterns with exactly one bit in
        that half, at the bit that differs from the fill, so each pattern
        counts towards the codeword of its bit in the half.
        """
        near = [FAR, FAR]
        near[half] = 1
        extra = {bit: 0 for bit in HALVES[half]}
        for (a, b), pos in zip(pairs, flips):
            in_half = [bit for bit in (a, b) if bit in HALVES[half]]
            if len(in_half) != 1:
                continue
            extra[in_half[0]] += (self.is_silent(a, b, pos, tuple(near))
                                  - self.is_silent(a, b, pos, (FAR, FAR)))
        return max(0, *extra.values())


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser = argparse.ArgumentParser(description="H matrix rules and error tables")
    parser.add_argument("--vh", default=os.path.join(root, "rtl", "include", "uod_hmatrix.vh"))
    parser.add_argument("--double", help="write the double-error table here")
    parser.add_argument("--single", help="write the single-error table here")
    args = parser.parse_args()

    columns, rows, marks, fill = parse_include(args.vh)
    matrix = to_matrix(columns)
    faults = check_rules(columns, rows, marks, matrix)
    if weight(fill) < 24 or weight(fill) > 40:
        faults.append("fill %016x has %d ones, not about 32" % (fill, weight(fill)))

    # Singles
    single_flips = single_table(matrix, columns)
    corrected = sum(1 for a, pos in enumerate(single_flips) if pos == a)
    if corrected != CW_W:
        faults.append("%d of 136 single-bit errors corrected" % corrected)

    # Doubles
    pairs, double_flips = double_table(matrix, columns)
    kinds = {"odd+even": 0, "odd+odd": 0, "even+even": 0}
    miscorrected = 0
    for (a, b), pos in zip(pairs, double_flips):
        if pos is None:
            continue
        if pos in (a, b):
            faults.append("double error %d,%d decodes as a single" % (a, b))
        miscorrected += 1
        odd_count = (weight(columns[a]) % 2) + (weight(columns[b]) % 2)
        kinds[{1: "odd+even", 2: "odd+odd", 0: "even+even"}[odd_count]] += 1
    flagged = len(pairs) - miscorrected
    if miscorrected != MISCORRECT_LIMIT or flagged != len(pairs) - MISCORRECT_LIMIT:
        faults.append("x8 reads: %d miscorrected and %d flagged, the code gives %d and %d"
                      % (miscorrected, flagged, MISCORRECT_LIMIT, len(pairs) - MISCORRECT_LIMIT))
    if miscorrected > MISCORRECT_LIMIT:
        faults.append("%d double-bit patterns miscorrected, limit %d" % (miscorrected, MISCORRECT_LIMIT))

    # x8 masked writes onto a flagged double error. The outcome of a write
    # depends only on whether it keeps the byte of each flipped bit and any
    # other byte, so the eight combinations cover every mask. The write-back
    # carries check bits of its own data XORed with the poison syndrome when
    # it keeps a byte, so a later read decodes that syndrome, and a kept
    # flipped bit is silent unless the read is flagged.
    poison = marks["UOD_POISON_SYN"]
    x8_silent_writes = 0
    for (a, b), pos in zip(pairs, double_flips):
        if pos is not None:
            continue
        for keep_a, keep_b, keep_other in itertools.product((False, True), repeat=3):
            kept = keep_a or keep_b or keep_other
            flipped_kept = (keep_a and a < DATA_W) or (keep_b and b < DATA_W)
            read_syndrome = poison if kept else 0
            read_flagged = read_syndrome != 0 and read_syndrome not in columns
            if flipped_kept and not read_flagged:
                x8_silent_writes += 1
    if x8_silent_writes:
        faults.append("%d x8 masked writes onto a double error write clean check bits over a"
                      " flipped bit" % x8_silent_writes)

    # x4 half reads and writes, by the distance of each half from the fill
    x4 = X4Code(columns, marks)
    spread = x4.silent_reads(pairs, double_flips, (FAR, FAR))
    spread_writes = x4.silent_writes(pairs, double_flips, (FAR, FAR))
    if spread > MISCORRECT_LIMIT:
        faults.append("%d double-bit patterns silent on x4 half reads of codewords whose halves"
                      " differ from the fill in two or more bits, limit %d"
                      % (spread, MISCORRECT_LIMIT))
    if spread_writes > miscorrected:
        faults.append("%d x4 writes of one half onto a double error leave the other half"
                      " silently wrong, more than the %d miscorrected patterns"
                      % (spread_writes, miscorrected))
    residual_equal = [x4.silent_reads(pairs, double_flips, distance) - spread
                      for distance in ((0, FAR), (FAR, 0))]
    residual_near = [x4.worst_near(pairs, double_flips, half) for half in range(2)]

    # Marked codeword with one more error
    alias = {name: sum(1 for c in columns if (mark ^ c) in columns) for name, mark in marks.items()}
    crossed = sum(1 for mark in marks.values() for c in columns
                  if mark ^ c in marks.values())

    print("single-bit errors: %d corrected of %d" % (corrected, CW_W))
    print("double-bit patterns: %d, miscorrected %d, flagged %d" % (len(pairs), miscorrected, flagged))
    for name, count in kinds.items():
        print("  miscorrected %-9s %d" % (name, count))
    print("poisoned codeword, single-bit errors that alias to a column: %d of %d"
          % (alias["UOD_POISON_SYN"], CW_W))
    for name in MARK_NAMES[:2]:
        print("%s codeword, single-bit errors that alias to a column: %d of %d"
              % (name, alias[name], CW_W))
    print("marked codeword, single-bit errors that turn one mark into another: %d" % crossed)
    print("x8 masked writes onto a flagged double error that write clean check bits over a"
          " flipped bit: %d" % x8_silent_writes)
    print("x4 half reads, codewords whose halves differ from the fill in two or more bits:"
          " %d double-bit patterns with wrong data and rue low (requirement at most %d)"
          % (spread, MISCORRECT_LIMIT))
    print("x4 write of one half onto a double error, other half then read wrong with rue low:"
          " %d patterns" % spread_writes)
    print("x4 limit of half marks, more silent patterns on a codeword whose low or high half"
          " equals the fill: %d and %d" % tuple(residual_equal))
    print("x4 limit of half marks, more silent patterns on a codeword whose low or high half"
          " is one bit from the fill: at most %d and %d" % tuple(residual_near))
    if crossed:
        faults.append("a single-bit error turns one mark into another")

    if args.single:
        with open(args.single, "w", encoding="ascii") as handle:
            for a, pos in enumerate(single_flips):
                handle.write("%02x %02x\n" % (a, NO_POS if pos is None else pos))
    if args.double:
        with open(args.double, "w", encoding="ascii") as handle:
            for (a, b), pos in zip(pairs, double_flips):
                if pos is None:
                    handle.write("%02x %02x %x %02x\n" % (a, b, FLAGGED, NO_POS))
                else:
                    handle.write("%02x %02x %x %02x\n" % (a, b, MISCORRECTED, pos))

    for fault in faults:
        print("FAIL: " + fault, file=sys.stderr)
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
