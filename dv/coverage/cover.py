#!/usr/bin/env python3
# =============================================================================
# cover.py : hit counts of the test-plan cover points
# =============================================================================

import argparse
import collections
import re
import sys


def read_counts(dat_file):
    counts = collections.Counter()
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_file, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = record.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            kind = fields.get("t", "")
            if kind == "user":
                name = fields.get("o", "") or fields.get("h", "").split(".")[-1]
            elif kind == "covergroup":
                name = fields.get("h", "").replace("__vlAnonCG_", "")
            else:
                continue
            counts[name] += int(match.group(2))
    return counts


def read_points(path):
    points = []
    with open(path) as handle:
        for text in handle:
            text = text.split("#", 1)[0].strip()
            if text:
                points.append(text)
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--points", required=True)
    args = parser.parse_args()

    counts = read_counts(args.dat)
    points = read_points(args.points)

    # A point missing from the data cannot be counted, so it fails like a miss.
    failed = 0
    print()
    print(f"{'cover point':<40} {'hits':>10}")
    for name in points:
        if name not in counts:
            print(f"{name:<40} {'missing':>10}")
            failed += 1
        else:
            print(f"{name:<40} {counts[name]:>10}")
            failed += counts[name] == 0
    others = sorted(set(counts) - set(points))
    for name in others:
        print(f"{name:<40} {counts[name]:>10}  (not in the plan)")
    print(f"{len(points) - failed} of {len(points)} cover points hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
