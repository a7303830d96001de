#!/usr/bin/env python3
# Per-file RTL coverage and covergroup bins from a merged verilator_coverage data file

import collections
import sys

GOAL = 90.0


def points(path):
    with open(path) as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield fields, int(count)


# A point counts as covered when any run or instance covered it. The exit status is non-zero
# when a file is below the goal, a bin is missed or the data holds no RTL point.
def main(path):
    hits = {}
    bins = {}
    for fields, count in points(path):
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
    for (name, kind, *_), count in hits.items():
        totals[(name, kind)][0] += count > 0
        totals[(name, kind)][1] += 1

    def figure(name, kind):
        covered, total = totals.get((name, kind), (0, 0))
        return (100.0 * covered / total, f"{100.0 * covered / total:5.1f}% {covered}/{total}") if total else (None, "-")

    below = 0
    print(f"{'file':36} {'line':>16} {'branch':>16} {'toggle':>18}")
    for name in sorted({name for name, _ in totals}):
        line, branch, toggle = (figure(name, kind) for kind in ("source", "branch", "toggle"))
        short = any(value is not None and value < GOAL for value, _ in (line, branch))
        below += short
        print(f"{name:36} {line[1]:>16} {branch[1]:>16} {toggle[1]:>18}{'  below goal' if short else ''}")

    missed = 0
    print()
    for name in sorted(bins):
        print(f"{'hit ' if bins[name] else 'MISS'} {bins[name]:>9} {name}")
        missed += bins[name] == 0
    print(f"\n{below} files below {GOAL:.0f}% line or branch, {missed} of {len(bins)} bins missed")
    return 1 if below or missed or not totals or not bins else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
