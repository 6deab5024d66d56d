#!/usr/bin/env python3
# =============================================================================
# summary.py : RTL line and branch figures from merged coverage
# =============================================================================

import argparse
import collections
import os
import re
import sys

# Verilator files case items and the arms of an if-else-if chain as line
# points, and plain if-else arms as branch points. Both are branch arms here.
# The statements of an arm are spanned by its own point only, so line figures
# take the spans of both kinds.
BRANCH_ARMS = {"if", "elsif", "else", "cond_then", "cond_else", "case"}
KINDS = {"line", "branch"} | BRANCH_ARMS


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def design_files(file_list, seen=None):
    seen = set() if seen is None else seen
    files = []
    with open(file_list) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                files += design_files(nested, seen)
            index += 2
            continue
        if word.endswith((".sv", ".v")):
            files.append(os.path.normpath(word))
        index += 1
    return [f for f in files
            if f.startswith("rtl/") and not f.startswith("rtl/sim/") and "checker" not in f]


def read_points(dat_file):
    points = collections.defaultdict(lambda: {"count": 0, "lines": set()})
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_file, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.startswith("C "):
                continue
            match = record.match(text)
            if not match:
                sys.exit(f"unparsed coverage record at {dat_file}:{number}")
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            if "t" not in fields and fields.get("page", "").startswith("v_user"):
                fields["t"] = "user"
            if "t" not in fields or "f" not in fields or "l" not in fields:
                sys.exit(f"coverage record without file, line or type at {dat_file}:{number}")
            key = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", "0"),
                   fields["t"], fields.get("o", ""))
            point = points[key]
            point["count"] += int(match.group(2))
            point["lines"] |= span(fields.get("S", ""))
    return points


def span(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines |= set(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not all(fields) or fields[2] not in KINDS:
                sys.exit(f"unparsed exclusion at {path}:{number}")
            rules.append({"file": fields[0], "text": fields[1], "kind": fields[2],
                          "reason": fields[3], "where": f"{path}:{number}", "used": 0, "hit": 0})
    return rules


# -----------------------------------------------------------------------------
# Classification
# -----------------------------------------------------------------------------
def arm(key):
    comment = key[4]
    return comment if comment in BRANCH_ARMS else None


def excluded(key, point, rules, sources):
    file = key[0]
    numbers = {key[1]} | point["lines"]
    texts = [sources[file][number - 1] for number in numbers if number <= len(sources[file])]
    for rule in rules:
        if rule["file"] != file or not any(rule["text"] in text for text in texts):
            continue
        branch = arm(key)
        if (rule["kind"] == "line" and not branch) \
                or (rule["kind"] == "branch" and branch) or rule["kind"] == branch:
            rule["used"] += 1
            if point["count"] > 0:
                rule["hit"] += 1
            return True
    return False


def unit_of(file):
    return file.split("/")[1]


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    if total == 0:
        return f"{'-':>15} {'-':>7}"
    return f"{hit:>7}/{total:<7} {percent(hit, total):>6.1f}%"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    files = design_files(args.design)
    points = read_points(args.dat)
    rules = read_exclusions(args.exclusions)
    sources = {}
    for file in files:
        with open(file, encoding="utf-8", errors="replace") as handle:
            sources[file] = handle.read().split("\n")

    missing = [rule["file"] for rule in rules if rule["file"] not in sources]
    if missing:
        sys.exit("exclusion names a file outside the design: " + ", ".join(missing))

    # Lines and branch arms per file
    line_hit = collections.defaultdict(dict)
    arms = collections.defaultdict(list)
    user_points = [0, 0]
    excluded_count = 0
    for key, point in points.items():
        file, line, _, kind, comment = key
        if kind == "user" or kind not in ("line", "branch"):
            user_points[0] += point["count"] > 0
            user_points[1] += 1
            continue
        if file not in sources:
            continue
        if excluded(key, point, rules, sources):
            excluded_count += 1
            continue
        for number in point["lines"]:
            line_hit[file][number] = line_hit[file].get(number, True) and point["count"] > 0
        if arm(key):
            arms[file].append((line, comment, point["count"] > 0))

    # An exclusion must still match, and what it calls unreachable must stay so
    unused = [rule["where"] for rule in rules if rule["used"] == 0]
    if unused:
        sys.exit("exclusion matches no coverage point: " + ", ".join(unused))
    reached = [rule["where"] for rule in rules if rule["hit"] > 0]
    if reached:
        sys.exit("excluded point was reached: " + ", ".join(reached))

    # Figures per unit
    units = collections.OrderedDict()
    for file in files:
        unit = units.setdefault(unit_of(file), [0, 0, 0, 0])
        unit[0] += sum(line_hit[file].values())
        unit[1] += len(line_hit[file])
        unit[2] += sum(hit for _, _, hit in arms[file])
        unit[3] += len(arms[file])

    print()
    print(f"{'unit':<10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    total = [0, 0, 0, 0]
    for unit, figures in units.items():
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:<10} {figure(figures[0], figures[1])} {figure(figures[2], figures[3])}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'overall':<10} {figure(total[0], total[1])} {figure(total[2], total[3])}")
    print(f"{excluded_count} points excluded by {len(rules)} rules")
    if user_points[1]:
        print(f"{user_points[0]} of {user_points[1]} cover points hit")
    else:
        print("no cover points in the builds")

    # Uncovered lines and arms
    with open(args.uncovered, "w") as report:
        for file in files:
            lines = [number for number, hit in line_hit[file].items() if not hit]
            branches = sorted((line, comment) for line, comment, hit in arms[file] if not hit)
            if not lines and not branches:
                continue
            report.write(f"== {file}\n")
            for first, last in ranges(lines):
                text = sources[file][first - 1].strip()
                report.write(f"  lines {first}-{last} ({last - first + 1}): {text}\n")
            for line, comment in branches:
                text = sources[file][line - 1].strip()
                report.write(f"  branch {line} {comment}: {text}\n")
    print(f"uncovered lines and branches listed in {args.uncovered}")

    if total[1] == 0 or total[3] == 0:
        print("no RTL coverage points found")
        return 1
    if line_percent < args.threshold or branch_percent < args.threshold:
        print(f"coverage under {args.threshold:g}%")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
