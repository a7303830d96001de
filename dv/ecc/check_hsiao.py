#!/usr/bin/env python3
"""Checks the committed Hsiao tables over GF(2): the (42,35) tag code and the (72,64) data code."""
import itertools
import pathlib
import re
import sys

import galois
import numpy as np

DATA_BITS = 35
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS

WORD_BITS = 64
WORD_CHECK_BITS = 8
WORD_CODE_BITS = WORD_BITS + WORD_CHECK_BITS
FOLD_BITS = 12
FOLD_LINE_BITS = 7
FOLD_GEN_BITS = (8, 11)
GRAY = (0b00, 0b01, 0b11, 0b10)
POISON = 0x05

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


def check_tag(header, tally):
    try:
        row_masks, col_defines = parse_header(header)
    except (OSError, ValueError) as err:
        tally.check(False, f"cannot parse {header}: {err}")
        return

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


def parse_header72(path):
    text = path.read_text()

    def table(name, width):
        return {int(m.group(1)): int(m.group(2), 16)
                for m in re.finditer(rf"`define\s+CHX_HSIAO72_{name}(\d+)\s+{width}'h([0-9a-fA-F_]+)", text)}

    rows = table("ROW", WORD_BITS)
    fold_rows = table("FROW", FOLD_BITS)
    cols = table("COL", WORD_CHECK_BITS)
    fold_cols = table("FCOL", WORD_CHECK_BITS)
    expected = [(rows, WORD_CHECK_BITS, "ROW"), (fold_rows, WORD_CHECK_BITS, "FROW"),
                (cols, WORD_BITS, "COL"), (fold_cols, FOLD_BITS, "FCOL")]
    for found, count, name in expected:
        if sorted(found) != list(range(count)):
            raise ValueError(f"expected {name}0..{name}{count - 1}, found {len(found)}")
    return ([rows[r] for r in range(WORD_CHECK_BITS)], [fold_rows[r] for r in range(WORD_CHECK_BITS)],
            [cols[c] for c in range(WORD_BITS)], [fold_cols[c] for c in range(FOLD_BITS)])


def weight(value):
    return bin(value).count("1")


def check_word(header, tally):
    try:
        row_masks, fold_masks, col_defines, fold_defines = parse_header72(header)
    except (OSError, ValueError) as err:
        tally.check(False, f"cannot parse {header}: {err}")
        return

    # H of the stored bits (data, then check bits as unit columns) and of the folded bits
    data_part = np.array([bits(mask, WORD_BITS) for mask in row_masks], dtype=int)
    H = GF2(np.hstack([data_part, np.eye(WORD_CHECK_BITS, dtype=int)]))
    H_fold = GF2(np.array([bits(mask, FOLD_BITS) for mask in fold_masks], dtype=int))
    stored = [column_value(H[:, j]) for j in range(WORD_CODE_BITS)]
    folded = [column_value(H_fold[:, j]) for j in range(FOLD_BITS)]

    # stored columns
    for bit in range(WORD_BITS):
        tally.check(stored[bit] == col_defines[bit],
                    f"COL{bit} 8'h{col_defines[bit]:02x} disagrees with the row masks (8'h{stored[bit]:02x})")
    tally.check(len(set(stored)) == WORD_CODE_BITS, "stored columns are not distinct")
    for bit, col in enumerate(stored):
        tally.check(col != 0 and weight(col) % 2 == 1, f"stored column {bit} 8'h{col:02x} is zero or even")
    weight3 = [sum(1 << r for r in rows) for rows in itertools.combinations(range(WORD_CHECK_BITS), 3)]
    tally.check(stored[:len(weight3)] == weight3, "data columns 55:0 are not the weight-3 columns in order")
    tally.check(all(weight(col) == 5 for col in stored[len(weight3):WORD_BITS]),
                "data columns 63:56 are not of weight 5")
    tally.check(stored[WORD_BITS:] == [1 << r for r in range(WORD_CHECK_BITS)],
                "check columns are not the unit columns in row order")
    tally.check(np.linalg.matrix_rank(H) == WORD_CHECK_BITS, "H does not have full rank")

    # row balance
    loads = [weight(mask) for mask in row_masks]
    tally.check(len(set(loads)) == 1, f"data rows are not balanced: {loads}")
    fold_loads = [weight(mask) for mask in fold_masks]
    tally.check(max(fold_loads) - min(fold_loads) <= 1, f"folded rows differ by more than one: {fold_loads}")

    # folded columns
    for bit in range(FOLD_BITS):
        tally.check(folded[bit] == fold_defines[bit],
                    f"FCOL{bit} 8'h{fold_defines[bit]:02x} disagrees with the folded row masks "
                    f"(8'h{folded[bit]:02x})")
    tally.check(len(set(folded)) == FOLD_BITS, "folded columns are not distinct")
    for bit, col in enumerate(folded):
        tally.check(weight(col) in (5, 7), f"folded column {bit} 8'h{col:02x} is not of weight 5 or 7")
        tally.check(col not in stored, f"folded column {bit} 8'h{col:02x} is also a stored column")
    line_gen = list(range(FOLD_LINE_BITS)) + [FOLD_GEN_BITS[0]]
    tally.check(np.linalg.matrix_rank(H_fold[:, line_gen]) == len(line_gen),
                "line and generation bit 0 columns are linearly dependent")

    # decoder model
    stored_index = {col: j for j, col in enumerate(stored)}
    folded_set = set(folded)

    def classify(syndrome):
        if syndrome == 0:
            return "clean"
        if syndrome in stored_index:
            return "corrected"
        if syndrome in folded_set:
            return "mismatch"
        return "uncorrectable"

    def decode(received, fold):
        syndrome = column_value(H @ received + H_fold @ fold)
        status = classify(syndrome)
        fixed = received.copy()
        if status == "corrected":
            fixed[stored_index[syndrome]] += GF2(1)
        return status, fixed

    # codewords, with the fold as known at the write
    rng = np.random.default_rng(1)
    words = [(0, 0), ((1 << WORD_BITS) - 1, (1 << FOLD_BITS) - 1)]
    words += [(int(rng.integers(0, 1 << 62)) << 2 | int(rng.integers(0, 4)), int(rng.integers(0, 1 << FOLD_BITS)))
              for _ in range(6)]
    codewords = []
    for word, fold_value in words:
        fold = GF2(bits(fold_value, FOLD_BITS))
        check = [(weight(word & mask) + weight(fold_value & fmask)) & 1
                 for mask, fmask in zip(row_masks, fold_masks)]
        codeword = GF2(bits(word, WORD_BITS) + check)
        status, _ = decode(codeword, fold)
        tally.check(status == "clean", f"data 64'h{word:016x} with fold 12'h{fold_value:03x} is not clean")
        codewords.append((codeword, fold))

    def flipped(vector, *positions):
        out = vector.copy()
        for position in positions:
            out[position] += GF2(1)
        return out

    # single stored-bit errors
    for bit in range(WORD_CODE_BITS):
        ok = True
        for codeword, fold in codewords:
            status, fixed = decode(flipped(codeword, bit), fold)
            ok &= status == "corrected" and np.array_equal(fixed, codeword)
        tally.check(ok, f"single error in stored bit {bit} is not corrected")

    # double stored-bit errors
    for first, second in itertools.combinations(range(WORD_CODE_BITS), 2):
        ok = True
        for codeword, fold in codewords[:2]:
            status, _ = decode(flipped(codeword, first, second), fold)
            ok &= status == "uncorrectable"
        tally.check(ok, f"double error in stored bits {first} and {second} is not flagged")

    # single folded-bit difference, alone and with a single stored-bit error
    for fold_bit in range(FOLD_BITS):
        ok = True
        for codeword, fold in codewords:
            status, fixed = decode(codeword, flipped(fold, fold_bit))
            ok &= status == "mismatch" and np.array_equal(fixed, codeword)
        tally.check(ok, f"difference in folded bit {fold_bit} is not a mismatch")
        for bit in range(WORD_CODE_BITS):
            codeword, fold = codewords[2]
            status, _ = decode(flipped(codeword, bit), flipped(fold, fold_bit))
            tally.check(status not in ("clean", "corrected"),
                        f"difference in folded bit {fold_bit} with an error in stored bit {bit} is {status}")

    # two folded bits differ
    for first, second in itertools.combinations(range(FOLD_BITS), 2):
        codeword, fold = codewords[2]
        status, _ = decode(codeword, flipped(fold, first, second))
        tally.check(status == "uncorrectable", f"difference in folded bits {first} and {second} is {status}")

    # Reset poison: data zero, check bits the fold of its own place at generation 00 with POISON
    # inverted. Every generation or lap a reader can expect must find it uncorrectable.
    places = [0, (1 << FOLD_BITS) - 1] + [int(rng.integers(0, 1 << FOLD_BITS)) for _ in range(30)]
    for place in places:
        written = place & ~sum(1 << b for b in FOLD_GEN_BITS)
        check = [(weight(written & fmask) & 1) ^ (POISON >> row & 1) for row, fmask in enumerate(fold_masks)]
        poison = GF2([0] * WORD_BITS + check)
        for gen in GRAY:
            expected = written | sum((gen >> k & 1) << b for k, b in enumerate(FOLD_GEN_BITS))
            status, _ = decode(poison, GF2(bits(expected, FOLD_BITS)))
            tally.check(status == "uncorrectable",
                        f"poison at place 12'h{written:03x} read at generation {gen:02b} is {status}")

    # Differences confined to the line and generation bits, as a row-address fault gives. With eight
    # check bits some of them must alias a stored column, so we count them rather than fail them.
    outcome = {"clean": 0, "corrected": 0, "mismatch": 0, "uncorrectable": 0}
    for pattern in range(1, 1 << len(line_gen)):
        difference = GF2([0] * FOLD_BITS)
        for k, fold_bit in enumerate(line_gen):
            if pattern >> k & 1:
                difference[fold_bit] = 1
        outcome[classify(column_value(H_fold @ difference))] += 1
    tally.check(outcome["clean"] == 0, f"{outcome['clean']} line or generation bit 0 differences look clean")
    print("line and generation bit 0 differences: " + ", ".join(f"{n} {name}" for name, n in outcome.items()))


def main():
    tag_header = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "rtl/chx_hsiao.vh")
    word_header = pathlib.Path(sys.argv[2] if len(sys.argv) > 2 else "rtl/chx_hsiao72.vh")
    failed = 0
    for title, check, header in (("Hsiao (42,35) tag code", check_tag, tag_header),
                                 ("Hsiao (72,64) line-data code", check_word, word_header)):
        tally = Tally()
        check(header, tally)
        print(f"{title}: {tally.passed} passed, {tally.failed} failed")
        failed += tally.failed
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
