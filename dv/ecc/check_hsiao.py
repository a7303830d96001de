#!/usr/bin/env python3
"""Checks the committed Hsiao (42,35) table in rtl/chx_hsiao.vh over GF(2)."""
import itertools
import pathlib
import re
import sys

import galois
import numpy as np

DATA_BITS = 35
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS

GF2 = galois.GF(2)


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {what}")


def parse_header(path):
    text = path.read_text()
    rows = {int(m.group(1)): int(m.group(2), 16)
            for m in re.finditer(r"`define\s+CHX_HSIAO_ROW(\d+)\s+35'h([0-9a-fA-F_]+)", text)}
    cols = {int(m.group(1)): int(m.group(2), 16)
            for m in re.finditer(r"`define\s+CHX_HSIAO_COL(\d+)\s+7'h([0-9a-fA-F_]+)", text)}
    if sorted(rows) != list(range(CHECK_BITS)) or sorted(cols) != list(range(DATA_BITS)):
        raise ValueError(f"expected ROW0..ROW{CHECK_BITS - 1} and COL0..COL{DATA_BITS - 1}, "
                         f"found {len(rows)} rows and {len(cols)} columns")
    return [rows[r] for r in range(CHECK_BITS)], [cols[c] for c in range(DATA_BITS)]


def bits(value, width):
    return [(value >> i) & 1 for i in range(width)]


def column_value(column):
    return sum(int(b) << r for r, b in enumerate(column))


def main():
    header = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "rtl/chx_hsiao.vh")
    try:
        row_masks, col_defines = parse_header(header)
    except (OSError, ValueError) as err:
        print(f"cannot parse {header}: {err}")
        print("0 passed, 1 failed")
        return 1

    tally = Tally()

    # H from the row masks, check bits as unit columns
    data_part = np.array([bits(mask, DATA_BITS) for mask in row_masks], dtype=int)
    H = GF2(np.hstack([data_part, np.eye(CHECK_BITS, dtype=int)]))
    columns = [column_value(H[:, j]) for j in range(CODE_BITS)]

    # structure
    for bit in range(DATA_BITS):
        tally.check(columns[bit] == col_defines[bit],
                    f"COL{bit} 7'h{col_defines[bit]:02x} disagrees with the row masks (7'h{columns[bit]:02x})")
    tally.check(len(set(columns)) == CODE_BITS, "columns are not distinct")
    for bit, col in enumerate(columns):
        tally.check(bin(col).count("1") % 2 == 1, f"column {bit} 7'h{col:02x} has even weight")
    weight3 = {sum(1 << r for r in rows) for rows in itertools.combinations(range(CHECK_BITS), 3)}
    tally.check(set(columns[:DATA_BITS]) == weight3 and len(weight3) == DATA_BITS,
                "data columns are not exactly the weight-3 columns")
    tally.check(columns[DATA_BITS:] == [1 << r for r in range(CHECK_BITS)],
                "check columns are not the unit columns in row order")
    tally.check(np.linalg.matrix_rank(H) == CHECK_BITS, "H does not have full rank")

    # codewords from the encoder masks
    rng = np.random.default_rng(1)
    data_words = [0, (1 << DATA_BITS) - 1] + [int(x) for x in rng.integers(0, 1 << DATA_BITS, 6)]
    codewords = []
    for word in data_words:
        check = [bin(word & mask).count("1") & 1 for mask in row_masks]
        codeword = GF2(bits(word, DATA_BITS) + check)
        tally.check(not np.any(H @ codeword), f"codeword of data 35'h{word:09x} has a nonzero syndrome")
        codewords.append((word, codeword))

    column_index = {col: j for j, col in enumerate(columns)}

    def decode(received):
        syndrome = column_value(H @ received)
        if syndrome == 0:
            return "clean", received
        if syndrome in column_index:
            fixed = received.copy()
            fixed[column_index[syndrome]] += GF2(1)
            return "corrected", fixed
        return "uncorrectable", received

    # single errors
    for bit in range(CODE_BITS):
        ok = True
        for word, codeword in codewords:
            received = codeword.copy()
            received[bit] += GF2(1)
            syndrome = column_value(H @ received)
            status, fixed = decode(received)
            ok &= syndrome == columns[bit] and status == "corrected" and np.array_equal(fixed, codeword)
        tally.check(ok, f"single error in bit {bit} is not corrected")

    # double errors
    for first, second in itertools.combinations(range(CODE_BITS), 2):
        ok = True
        for word, codeword in codewords:
            received = codeword.copy()
            received[first] += GF2(1)
            received[second] += GF2(1)
            syndrome = column_value(H @ received)
            status, _ = decode(received)
            ok &= syndrome != 0 and bin(syndrome).count("1") % 2 == 0 and status == "uncorrectable"
        tally.check(ok, f"double error in bits {first} and {second} is not detected")

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
