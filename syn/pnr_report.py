#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : table of the layouts, block timing, equivalence and power
# =============================================================================
"""Table of the routed units, their equivalence, the assembled block's timing
and the idle power ratio."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
POWER_LIMIT = 0.25
SIGNOFF_RE = re.compile(r"^signoff (\S+) (\S+)(?: (\S+))?$")
POWER_RE = re.compile(r"^power (\S+) ([-+0-9.eE]+) (\d+) ([-+0-9.eE]+) ([-+0-9.eE]+)$")
TESTS = {"idle": "top_idle", "rated": "top_rated_load"}
DURATION_TOLERANCE = 1e-4
REPEAT_TOLERANCE = 1e-6
GROUP_RE = re.compile(r"^(.+?)\s+(\d+)\s+([-0-9.]+)\s+([-0-9.]+)\s+([-0-9.]+)%$")
VERDICT_RE = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")
BLOCK_RE = re.compile(r"^block (\S+) (\S+) (\S+)(?: (\S+) (\S+))?$")
BLOCK_CLASSES = {"units": "between units", "ports": "to or from a port of brg_top"}
BORDER_KEYS = tuple(f"{group}_{kind}_wns" for group in BLOCK_CLASSES for kind in ("setup", "hold"))
BLOCK_KEYS = ("setup_wns", "hold_wns") + BORDER_KEYS


class ReportError(Exception):
    pass


def load_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"{path}: no {key}")
    try:
        return float(data[key])
    except (TypeError, ValueError) as error:
        raise ReportError(f"{path}: {key} is {data[key]!r}") from error


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        if not line.startswith("signoff "):
            continue
        match = SIGNOFF_RE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}")
        first, second, third = match.groups()
        try:
            if third is None:
                values[first] = float(second)
            else:
                values[(first, second)] = float(third)
        except ValueError as error:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}") from error
    return values


def read_power(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        if not line.startswith("power "):
            continue
        match = POWER_RE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}")
        name, watts, cycles, seconds, _ = match.groups()
        values[name] = (float(watts), int(cycles), float(seconds))
    return values


# Each port file starts at time 0, so the window energy is the difference of
# the file that ends at the window end and the one that ends at its start.
def window_power(path, window, test, prefix=""):
    runs = read_power(path)
    period = window["period_ps"] * 1e-12
    energy = {}
    for part in ("start", "end"):
        name = f"{prefix}{test}_{part}"
        if name not in runs:
            raise ReportError(f"{path}: no power line for {name}")
        watts, cycles, seconds = runs[name]
        if cycles != window[test][f"{part}_clock"]:
            raise ReportError(f"{path}: {name} ran {cycles} clocks, the window file says "
                              f"{window[test][f'{part}_clock']}")
        if abs(seconds - cycles * period) > DURATION_TOLERANCE * seconds:
            raise ReportError(f"{path}: {name} lasted {seconds} s, not {cycles} clocks")
        energy[part] = watts * cycles * period
    return (energy["end"] - energy["start"]) / (window["length_clocks"] * period)


def read_window(build):
    path = build / "activity" / "window.json"
    window = load_json(path)
    for key in ("period_ps", "offset_clocks", "length_clocks", "idle", "rated"):
        if key not in window:
            raise ReportError(f"{path}: no {key}")
    return window


def read_groups(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    groups = {}
    lines = path.read_text().splitlines()
    if "Groups" not in lines:
        raise ReportError(f"{path}: no group table")
    for line in lines[lines.index("Groups") + 4:]:
        if not line.strip():
            break
        match = GROUP_RE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse {line!r}")
        groups[match.group(1).strip()] = float(match.group(3))
    if not groups:
        raise ReportError(f"{path}: empty group table")
    return groups


# A replay played a second time, after the unit's other replays, must give the
# same total, or the difference of two prefixes is not the window's energy.
def repeat_lines(build, unit, window):
    path = build / "power" / f"{unit}.log"
    runs = read_power(path)
    names = [name.removeprefix("repeat_") for name in runs if name.startswith("repeat_")]
    if not names:
        raise ReportError(f"{path}: no repeated replay")
    lines = []
    failures = []
    for name in names:
        if name not in runs:
            raise ReportError(f"{path}: {name} was repeated but has no first replay")
        first, first_cycles, _ = runs[name]
        again, again_cycles, _ = runs[f"repeat_{name}"]
        if first_cycles != again_cycles:
            failures.append(f"{name} played {first_cycles} and {again_cycles} clocks")
        change = abs(again - first) / abs(first) if first else float("inf")
        if change > REPEAT_TOLERANCE:
            failures.append(f"{name} changed by {change:.1e}")
        lines.append(f"  {name:<14}{first:>16.9e} W{again:>16.9e} W   "
                     f"change {change:.1e} of the total")
    for test in TESTS:
        if f"{test}_start" in names and f"{test}_end" in names:
            first = window_power(path, window, test)
            again = window_power(path, window, test, "repeat_")
            change = abs(again - first) / abs(first) if first else float("inf")
            if change > REPEAT_TOLERANCE:
                failures.append(f"{test} window changed by {change:.1e}")
            lines.append(f"  {test + ' window':<14}{first * 1e3:>14.6f} mW{again * 1e3:>14.6f} mW   "
                         f"change {change:.1e}")
    if "idle_start" in names and "idle_end" in names:
        first = read_groups(build / "power" / f"{unit}_idle_top.txt")
        again = read_groups(build / "power" / f"{unit}_repeat_idle_top.txt")
        if first.keys() != again.keys():
            failures.append("the ten largest idle groups differ")
        else:
            largest = max(abs(again[label] - first[label]) for label in first)
            lines.append(f"  idle groups   largest change {largest:.2f} uW over the ten largest")
            if largest > 0:
                failures.append(f"an idle group changed by {largest:.2f} uW")
    return lines, failures


def read_verdict(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    verdicts = VERDICT_RE.findall(path.read_text())
    if not verdicts:
        raise ReportError(f"{path}: no verdict")
    word, code = verdicts[-1]
    return word, int(code)


def read_block(path, corner):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {"paths": {}}
    for line in path.read_text().splitlines():
        if not line.startswith("block "):
            continue
        match = BLOCK_RE.match(line.strip())
        if not match or match.group(1) != corner:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}")
        _, key, value, start, end = match.groups()
        try:
            slack = float(value)
        except ValueError as error:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}") from error
        if not math.isfinite(slack):
            raise ReportError(f"{path}: no finite figure in {line.strip()!r}")
        kind = re.fullmatch(r"(units|ports)_(setup|hold)_path", key)
        if kind and start:
            values["paths"].setdefault(kind.groups(), []).append((slack, start, end))
        elif key in BLOCK_KEYS + ("border_pins",) and not start:
            values[key] = slack
        else:
            raise ReportError(f"{path}: cannot parse {line.strip()!r}")
    for key in BLOCK_KEYS + ("border_pins",):
        if key not in values:
            raise ReportError(f"{path}: no line for {key}")
    for group in BLOCK_CLASSES:
        for kind in ("setup", "hold"):
            if (group, kind) not in values["paths"]:
                raise ReportError(f"{path}: no {kind} path {BLOCK_CLASSES[group]}")
    return values


# brg_top timed as a whole from the routed units, so that a path between two
# units is held to the period and not to the two units' port budgets. Paths
# between units and paths to or from a port of brg_top must both meet setup and
# hold at each corner.
def block_lines(build):
    blocks = {corner: read_block(build / "block" / f"{corner}.log", corner)
              for corner in CORNERS}
    lines = ["Assembled block from the routed units at 360 MHz, slack in ps, with ideal "
             "top-level wires and no top-level clock tree.",
             "Border paths pass through a unit port, between units or to or from a port "
             "of brg_top.",
             f"{'corner':<8}{'setup':>9}{'hold':>9}{'units setup':>14}{'units hold':>12}"
             f"{'ports setup':>14}{'ports hold':>12}"]
    failures = []
    for corner, values in blocks.items():
        lines.append(f"{corner:<8}" + "".join(
            f"{values[key]:>{width}.1f}" for key, width in zip(BLOCK_KEYS, (9, 9, 14, 12, 14, 12))))
        for key in BORDER_KEYS:
            if values[key] < 0:
                failures.append(f"{key.removesuffix('_wns').replace('_', ' ')} {corner}")
    for group, label in BLOCK_CLASSES.items():
        for kind in ("setup", "hold"):
            corner = min(CORNERS, key=lambda c: blocks[c][f"{group}_{kind}_wns"])
            lines.append("")
            lines.append(f"Worst {kind} paths {label} at {corner}, one for each endpoint:")
            for slack, start, end in blocks[corner]["paths"][(group, kind)]:
                lines.append(f"  {slack:>9.1f}  {start}  ->  {end}")
    lines.append("")
    lines.append("assembled block: " + ("pass" if not failures else
                                        "FAIL: " + ", ".join(failures)))
    return lines, failures


def unit_row(build, unit, window):
    base = f"asap7/{unit}/base"
    logs = build / "flow" / unit / "logs" / base
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    signoff_paths = [build / "signoff" / f"{unit}_{corner}.log" for corner in CORNERS]

    finish = load_json(finish_path)
    route = load_json(route_path)
    signoff = {}
    for path in signoff_paths:
        values = read_signoff(path)
        if "unrouted" not in values:
            raise ReportError(f"{path}: no line for unrouted")
        signoff["unrouted"] = max(signoff.get("unrouted", 0), values.pop("unrouted"))
        signoff.update(values)
    signoff_path = build / "signoff" / f"{unit}_*.log"

    row = {"unit": unit}
    total = metric(finish, "finish__design__instance__count", finish_path)
    fill = metric(finish, "finish__design__instance__count__class:fill_cell", finish_path)
    taps = metric(finish, "finish__design__instance__count__class:tap_cell", finish_path)
    row["macros"] = int(finish.get("finish__design__instance__count__class:macro", 0))
    row["cells"] = int(total - fill - taps - row["macros"])
    row["area"] = metric(finish, "finish__design__die__area", finish_path)
    row["drc"] = int(metric(route, "detailedroute__route__drc_errors", route_path))

    required = ["unrouted"] + [(c, k) for c in CORNERS for k in ("setup_wns", "hold_wns")]
    for key in required:
        if key not in signoff:
            raise ReportError(f"{signoff_path}: no line for {key}")
    row["unrouted"] = int(signoff["unrouted"])
    for corner in CORNERS:
        row[f"setup_{corner}"] = signoff[(corner, "setup_wns")]
        row[f"hold_{corner}"] = signoff[(corner, "hold_wns")]

    word, code = read_verdict(build / "eq" / unit / "eq.log")
    row["equivalence"] = "proved" if code == 0 else f"{word.lower()} ({code})"

    if window is not None:
        for test in TESTS:
            row[f"power_{test}"] = window_power(build / "power" / f"{unit}.log", window, test)
        top = build / "power" / f"{unit}_idle_top.txt"
        if not top.is_file():
            raise ReportError(f"missing {top}")
        row["idle_top"] = top.read_text()

    failures = []
    if row["drc"]:
        failures.append(f"{row['drc']} DRC")
    if row["unrouted"]:
        failures.append(f"{row['unrouted']} unrouted")
    for corner in CORNERS:
        if row[f"setup_{corner}"] < 0:
            failures.append(f"setup {corner}")
        if row[f"hold_{corner}"] < 0:
            failures.append(f"hold {corner}")
    if code != 0:
        failures.append("equivalence")
    row["result"] = "pass" if not failures else "FAIL: " + ", ".join(failures)
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="build/pnr folder")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--power", action="store_true", help="require power lines")
    parser.add_argument("--block", action="store_true",
                        help="require the timing of the assembled block")
    parser.add_argument("--repeat", metavar="UNIT",
                        help="unit whose log holds replays played twice (with --power)")
    args = parser.parse_args()

    rows = []
    errors = []
    window = None
    if args.power:
        try:
            window = read_window(args.build)
        except ReportError as error:
            errors.append(str(error))
    for unit in args.units:
        if args.power and window is None:
            break
        try:
            rows.append(unit_row(args.build, unit, window))
        except ReportError as error:
            errors.append(str(error))

    header = (f"{'unit':<16}{'cells':>8}{'macros':>8}{'WNS WC':>9}{'WNS BC':>9}"
              f"{'hold WC':>9}{'hold BC':>9}{'DRC':>6}{'unrouted':>10}{'area um2':>11}"
              f"  {'equivalence':<14}result")
    print(header)
    print("-" * len(header))
    for row in rows:
        print(f"{row['unit']:<16}{row['cells']:>8}{row['macros']:>8}"
              f"{row['setup_WC']:>9.1f}{row['setup_BC']:>9.1f}"
              f"{row['hold_WC']:>9.1f}{row['hold_BC']:>9.1f}"
              f"{row['drc']:>6}{row['unrouted']:>10}{row['area']:>11.0f}"
              f"  {row['equivalence']:<14}{row['result']}")

    status = 0
    if args.block:
        try:
            lines, failures = block_lines(args.build)
            print()
            print("\n".join(lines))
            if failures:
                status = 1
        except ReportError as error:
            errors.append(str(error))
    if args.power and rows and len(rows) == len(args.units):
        period_us = window["period_ps"] * 1e-6
        print()
        print(f"Power at WC from the routed units, over a window of {window['length_clocks']} "
              f"clocks ({window['length_clocks'] * period_us:.1f} us).")
        print("The rated-load window starts at the first list-mode handshake after the clock "
              f"that sets RUN, {window['offset_clocks']} clocks")
        print(f"({window['offset_clocks'] * period_us:.2f} us) after it. The idle window starts "
              "the same number of clocks after its own RUN clock.")
        print("Each unit replays its input ports from time 0 twice, up to the window start and "
              "up to its end,")
        print("and the window power is the difference of the two energies over the window "
              "length.")
        for test, name in TESTS.items():
            part = window[test]
            print(f"  {name:<16}RUN clock {part['run_clock']:>8}   window clocks "
                  f"{part['start_clock']:>8} to {part['end_clock']:>8}   "
                  f"({part['start_clock'] * period_us:.2f} us to "
                  f"{part['end_clock'] * period_us:.2f} us)")
        idle = sum(row["power_idle"] for row in rows)
        rated = sum(row["power_rated"] for row in rows)
        print()
        for row in rows:
            print(f"{row['unit']:<16}idle {row['power_idle'] * 1e3:8.3f} mW   "
                  f"rated {row['power_rated'] * 1e3:8.3f} mW")
        if rated <= 0:
            errors.append("rated-load power is not positive")
        else:
            ratio = idle / rated
            verdict = "pass" if ratio < POWER_LIMIT else "FAIL"
            print(f"\nidle power {idle * 1e3:.3f} mW, rated-load power {rated * 1e3:.3f} mW, "
                  f"ratio {100 * ratio:.1f}% (limit {100 * POWER_LIMIT:.0f}%): {verdict}")
            if ratio >= POWER_LIMIT:
                status = 1
        if args.repeat:
            try:
                lines, failures = repeat_lines(args.build, args.repeat, window)
                print(f"\nReplays of {args.repeat} played again after its others "
                      f"(tolerance {REPEAT_TOLERANCE:.0e} of the total):")
                print("\n".join(lines))
                print("repeated replays: " + ("pass" if not failures else
                                              "FAIL: " + ", ".join(failures)))
                if failures:
                    status = 1
            except ReportError as error:
                errors.append(str(error))
        for row in rows:
            print()
            print(row["idle_top"].rstrip())

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors or any(row["result"] != "pass" for row in rows):
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
