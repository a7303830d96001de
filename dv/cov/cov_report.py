#!/usr/bin/env python3
# Per-file RTL coverage and cover bins from a merged verilator_coverage data file, judged against
# the uncovered points that the test plan lists with their reasons

import argparse
import collections
import re
import sys

GOAL = 90.0
SECTION = "Uncovered points"
KEY = re.compile(r"``((?:rtl/[^`:]+:\d+(?:-\d+)?)|(?:cg_[^`]+))``")


def points(path):
    with open(path) as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield fields, int(count)


# Rows of the simple tables in one section of the test plan: the keys of the first column and
# the text of the last. A row goes on over the lines whose first column is blank.
def waivers(plan):
    lines = open(plan).read().splitlines()
    start = next((i for i, text in enumerate(lines) if text.strip() == SECTION), None)
    if start is None:
        sys.exit(f"{plan}: no section '{SECTION}'")
    heading = re.compile(r"([=~^-])\1+")
    end = next((i for i in range(start + 2, len(lines) - 1)
                if lines[i].strip() and heading.fullmatch(lines[i + 1])), len(lines))
    found = []
    columns = None
    borders = 0
    row = None
    for text in lines[start + 2:end]:
        if re.fullmatch(r"=+( +=+)+ *", text):
            columns = [match.span() for match in re.finditer(r"=+", text)]
            borders += 1
            if borders % 3 == 0 and row:
                found.append(row)
            row = None
            continue
        if not columns or borders % 3 != 2 or not text.strip():
            continue
        cells = [text[a:b if i + 1 < len(columns) else None].strip()
                 for i, (a, b) in enumerate(columns)]
        if cells[0] and row:
            found.append(row)
            row = None
        if row is None:
            row = [[], ""]
        row[0] += KEY.findall(cells[0])
        row[1] = (row[1] + " " + cells[-1]).strip()
    table = []
    for keys, reason in found:
        if not keys or not reason:
            sys.exit(f"{plan}: a row of '{SECTION}' has no key or no reason: {keys} {reason!r}")
        table += [(key, reason) for key in keys]
    return table


# A bin key matches with ``*`` for any text. Brackets are literal, because array bins are named
# like ``line[5]``.
def pattern(key):
    return ".*".join(re.escape(part) for part in key.split("*"))


def waived_by(table, name, line=None):
    for number, (key, _) in enumerate(table):
        if line is None:
            if not key.startswith("rtl/") and re.fullmatch(pattern(key), name):
                return number
        elif key.startswith(name + ":"):
            first, _, last = key.split(":")[1].partition("-")
            if int(first) <= line <= int(last or first):
                return number
    return None


def spans(numbers):
    numbers = sorted(numbers)
    out = []
    for n in numbers:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


# A point counts as covered when any run or instance covered it. The exit status is non-zero
# when a file is below the goal, an uncovered line, branch or bin is not listed, or the data
# holds no RTL point or no bin.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("plan")
    args = parser.parse_args()
    table = waivers(args.plan)
    used = set()

    hits = {}
    bins = {}
    for fields, count in points(args.data):
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields["h"].replace("__vlAnonCG_", "")
            bins[name] = bins.get(name, 0) + count
        elif fields.get("f", "").startswith("rtl/") and kind in ("line", "branch", "toggle"):
            where = (fields["f"], kind, fields["l"], fields.get("n"), fields.get("o"))
            hits[where] = hits.get(where, 0) + count
            # source lines of the block or branch arm, each covered when any of its points is
            if kind != "toggle":
                for span in fields.get("S", fields["l"]).split(","):
                    first, _, last = span.partition("-")
                    for number in range(int(first), int(last or first) + 1):
                        where = (fields["f"], "source", str(number))
                        hits[where] = hits.get(where, 0) + count

    totals = collections.defaultdict(lambda: [0, 0])
    open_points = collections.defaultdict(lambda: collections.defaultdict(set))
    for (name, kind, number, *_), count in hits.items():
        totals[(name, kind)][0] += count > 0
        totals[(name, kind)][1] += 1
        if count == 0 and kind in ("source", "branch"):
            open_points[name][kind].add(int(number))

    def figure(name, kind):
        covered, total = totals.get((name, kind), (0, 0))
        return (100.0 * covered / total, f"{100.0 * covered / total:5.1f}% {covered}/{total}") if total else (None, "-")

    below = 0
    print(f"{'file':40} {'line':>16} {'branch':>16} {'toggle':>20}")
    for name in sorted({name for name, _ in totals}):
        line, branch, toggle = (figure(name, kind) for kind in ("source", "branch", "toggle"))
        short = any(value is not None and value < GOAL for value, _ in (line, branch))
        below += short
        print(f"{name:40} {line[1]:>16} {branch[1]:>16} {toggle[1]:>20}{'  below goal' if short else ''}")

    # uncovered source lines and branch points, each listed or not
    unlisted = 0
    print("\nuncovered lines and branches (file, kind, lines)")
    for name in sorted(open_points):
        for kind in ("source", "branch"):
            listed, other = set(), set()
            for number in open_points[name][kind]:
                row = waived_by(table, name, number)
                (other if row is None else listed).add(number)
                if row is not None:
                    used.add(row)
            unlisted += len(other)
            if listed:
                print(f"  listed     {name} {'line' if kind == 'source' else kind} {spans(listed)}")
            if other:
                print(f"  NOT LISTED {name} {'line' if kind == 'source' else kind} {spans(other)}")

    missed = 0
    missed_unlisted = 0
    print()
    for name in sorted(bins):
        row = waived_by(table, name) if bins[name] == 0 else None
        if row is not None:
            used.add(row)
        state = "hit " if bins[name] else ("MISS listed" if row is not None else "MISS NOT LISTED")
        print(f"{state:15} {bins[name]:>9} {name}")
        missed += bins[name] == 0
        missed_unlisted += bins[name] == 0 and row is None

    for number, (key, _) in enumerate(table):
        if number not in used:
            print(f"listed point now covered or gone: {key}")

    print(f"\n{below} files below {GOAL:.0f}% line or branch, {unlisted} uncovered lines or branch "
          f"points not listed, {missed} of {len(bins)} bins missed ({missed_unlisted} not listed)")
    return 1 if below or unlisted or missed_unlisted or not totals or not bins else 0


if __name__ == "__main__":
    sys.exit(main())
