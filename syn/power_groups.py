#!/usr/bin/env python3
# =============================================================================
# power_groups.py : largest power consumers of a unit in a window
# =============================================================================
"""Ten largest consumers of a routed unit over the idle power window.

Registers are grouped by the submodule instance or register they belong to,
and each gate goes to the group whose register inputs it feeds. Clock buffers
go to the clock gate above them, and each macro is its own group.
"""

import argparse
import gzip
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

POWER_RE = re.compile(r"^power (\S+) (\S+) (\d+) (\S+) (\S+)$")
CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)")
PIN_RE = re.compile(r"^\s*(?:pin|bus)\s*\(\s*\"?([\w]+)\"?\s*\)")
DIRECTION_RE = re.compile(r"^\s*direction\s*:\s*(\w+)")
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
PHYSICAL_RE = re.compile(r"^(FILLER_|PHY_EDGE_|TAP_)")
CLOCK_PINS = {"CLK", "clk"}
SHARED = "logic of several groups"
TOP = 10


class GroupError(Exception):
    pass


# ------------------------------------------------------------------------------
# Cell library
# ------------------------------------------------------------------------------
def read_library(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            cell = pin = None
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), {"outputs": set(), "kind": "logic"})
                    if match.group(1).startswith("fakeram"):
                        cell["kind"] = "macro"
                    continue
                if cell is None:
                    continue
                match = PIN_RE.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = DIRECTION_RE.match(line)
                if match and pin is not None and match.group(1) == "output":
                    cell["outputs"].add(pin)
                    continue
                stripped = line.strip()
                if stripped.startswith(("ff ", "ff(", "latch ", "latch(")) and cell["kind"] == "logic":
                    cell["kind"] = "register"
                elif stripped.startswith("clock_gating_integrated_cell"):
                    cell["kind"] = "clock gate"
    return cells


# ------------------------------------------------------------------------------
# Netlist
# ------------------------------------------------------------------------------
def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        text = text[1:].split()[0] + text[1:][len(text[1:].split()[0]):].strip()
    return text.replace(" ", "")


def split_items(expression):
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        expression = expression[1:-1]
    items = []
    current = ""
    escaped = False
    for char in expression:
        if escaped:
            current += char
            if char.isspace():
                escaped = False
            continue
        if char == "\\":
            escaped = True
            current += char
        elif char == ",":
            items.append(current)
            current = ""
        else:
            current += char
    items.append(current)
    return [net_name(item) for item in items if item.strip() and "'" not in item]


def parse_connections(text):
    pins = {}
    index = 0
    while True:
        index = text.find(".", index)
        if index < 0:
            return pins
        open_at = text.find("(", index)
        pin = text[index + 1:open_at].strip()
        depth = 0
        position = open_at
        escaped = False
        while position < len(text):
            char = text[position]
            if escaped:
                escaped = not char.isspace()
            elif char == "\\":
                escaped = True
            elif char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
                if depth == 0:
                    break
            position += 1
        pins[pin] = split_items(text[open_at + 1:position])
        index = position + 1


def read_netlist(path, cells):
    instances = {}
    outputs = []
    aliases = {}
    text = Path(path).read_text()
    body = text[text.index(";") + 1:]
    for statement in body.split(";"):
        words = statement.split()
        if not words:
            continue
        if words[0] in ("input", "output", "wire", "endmodule"):
            if words[0] == "output":
                match = PORT_RE.match(statement.strip() + ";")
                if match:
                    high, low, name = match.group(2), match.group(3), net_name(match.group(4))
                    if high is None:
                        outputs.append(name)
                    else:
                        outputs.extend(f"{name}[{bit}]" for bit in
                                       range(min(int(high), int(low)), max(int(high), int(low)) + 1))
            continue
        if words[0] == "assign":
            left, right = statement.split("assign", 1)[1].split("=", 1)
            for target, source in zip(split_items(left), split_items(right)):
                aliases[target] = source
            continue
        master = words[0]
        if master not in cells:
            continue
        rest = statement.strip()[len(master):].strip()
        if rest.startswith("\\"):
            name = rest[1:].split()[0]
            rest = rest[1 + len(name):]
        else:
            name = rest.split("(")[0].strip()
            rest = rest[len(name):]
        instances[name] = (master, parse_connections(rest))
    return instances, outputs, aliases


# ------------------------------------------------------------------------------
# Groups
# ------------------------------------------------------------------------------
def register_group(name):
    stem = name.split("$")[0]
    if "." in stem:
        return stem.split(".")[0]
    return re.sub(r"(\[\d+\])+$", "", stem)


def assign_groups(instances, outputs, aliases, cells):
    def resolve(net):
        seen = set()
        while net in aliases and net not in seen:
            seen.add(net)
            net = aliases[net]
        return net

    driver = {}
    loads = defaultdict(list)
    for name, (master, pins) in instances.items():
        for pin, nets in pins.items():
            for net in nets:
                net = resolve(net)
                if pin in cells[master]["outputs"]:
                    driver[net] = name
                else:
                    loads[net].append((name, pin))

    group = {}

    # clock network below the clk port
    pending = [(resolve("clk"), "clock tree")]
    while pending:
        net, label = pending.pop()
        for name, pin in loads[net]:
            master, pins = instances[name]
            kind = cells[master]["kind"]
            if name in group:
                continue
            if kind == "clock gate" and pin in CLOCK_PINS:
                branch = f"clock gate {register_group(name)}"
                group[name] = branch
                for out_pin in cells[master]["outputs"]:
                    pending.extend((resolve(out), branch) for out in pins.get(out_pin, []))
            elif kind == "logic" and len(cells[master]["outputs"]) == 1:
                group[name] = label
                for out_pin in cells[master]["outputs"]:
                    pending.extend((resolve(out), label) for out in pins.get(out_pin, []))

    # sequential cells and macros
    starts = defaultdict(list)
    for name, (master, pins) in instances.items():
        kind = cells[master]["kind"]
        if name in group and kind != "clock gate":
            continue
        if kind == "register":
            group[name] = register_group(name)
        elif kind == "macro":
            group[name] = f"macro {name}"
        elif kind != "clock gate":
            continue
        for pin, nets in pins.items():
            if pin not in CLOCK_PINS and pin not in cells[master]["outputs"]:
                starts[group[name]].extend(resolve(net) for net in nets)
    starts["output ports"] = [resolve(net) for net in outputs]

    # gates go to the groups whose inputs they feed
    reached = defaultdict(set)
    for label, nets in starts.items():
        visited = set()
        pending = list(nets)
        while pending:
            net = pending.pop()
            name = driver.get(net)
            if name is None or name in visited or name in group:
                continue
            visited.add(name)
            reached[name].add(label)
            master, pins = instances[name]
            for pin, pin_nets in pins.items():
                if pin not in cells[master]["outputs"]:
                    pending.extend(resolve(other) for other in pin_nets)
    for name in instances:
        if name not in group:
            labels = reached.get(name, set())
            group[name] = labels.pop() if len(labels) == 1 else (SHARED if labels else "unloaded")
    return group


# ------------------------------------------------------------------------------
# Window power
# ------------------------------------------------------------------------------
def read_runs(log):
    runs = {}
    for line in Path(log).read_text().splitlines():
        if line.startswith("power "):
            match = POWER_RE.match(line.strip())
            if not match:
                raise GroupError(f"{log}: cannot parse {line.strip()!r}")
            runs[match.group(1)] = (float(match.group(2)), int(match.group(3)))
    return runs


def read_instances(path):
    if not path.is_file():
        raise GroupError(f"missing {path}")
    data = json.loads(path.read_text())
    # The report escapes the brackets and dots of a flattened name.
    return {re.sub(r"\\(.)", r"\1", row["name"]): row for row in data}


def window_power(build, unit, test, period_s):
    runs = read_runs(build / "power" / f"{unit}.log")
    durations = {}
    for part in ("start", "end"):
        if f"{test}_{part}" not in runs:
            raise GroupError(f"{unit}.log: no power line for {test}_{part}")
        durations[part] = runs[f"{test}_{part}"][1] * period_s
    length = durations["end"] - durations["start"]
    before = read_instances(build / "power" / f"{unit}_{test}_start_instances.json")
    after = read_instances(build / "power" / f"{unit}_{test}_end_instances.json")
    power = {}
    for name, row in after.items():
        early = before.get(name)
        if early is None:
            raise GroupError(f"{unit}: {name} is missing from the window start")
        power[name] = {key: (row[key] * durations["end"] - early[key] * durations["start"]) / length
                       for key in ("internal", "switching", "leakage", "total")}
    return power


def table(title, rows, total):
    lines = [title, "",
             f"{'consumer':<72}{'cells':>7}{'total uW':>11}{'leakage uW':>12}{'share':>8}",
             "-" * 110]
    for label, cells_count, values in rows:
        lines.append(f"{label[:71]:<72}{cells_count:>7}{values['total'] * 1e6:>11.2f}"
                     f"{values['leakage'] * 1e6:>12.2f}{100 * values['total'] / total:>7.1f}%")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="build/pnr folder")
    parser.add_argument("unit")
    parser.add_argument("--test", default="idle", help="idle, or repeat_idle for the replays "
                        "played a second time")
    parser.add_argument("--libs", nargs="+", required=True, help="Liberty files")
    args = parser.parse_args()

    unit = args.unit
    try:
        window = json.loads((args.build / "activity" / "window.json").read_text())
        period_s = window["period_ps"] * 1e-12
        power = window_power(args.build, unit, args.test, period_s)
        cells = read_library(args.libs)
        netlist = args.build / "flow" / unit / "results" / "asap7" / unit / "base" / "6_final.v"
        instances, outputs, aliases = read_netlist(netlist, cells)
    except (GroupError, OSError, KeyError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    group = assign_groups(instances, outputs, aliases, cells)

    # Fill, tap and row-end cells are left out of the routed netlist.
    for name in power:
        if name not in group and PHYSICAL_RE.match(name):
            group[name] = "fill, tap and row-end cells"
            instances[name] = ("physical", {})
    missing = [name for name in power if name not in group]
    if missing:
        print(f"error: {unit}: {len(missing)} instances of the power report are not in "
              f"the netlist, such as {missing[0]}", file=sys.stderr)
        return 1

    sums = defaultdict(lambda: {"internal": 0.0, "switching": 0.0, "leakage": 0.0, "total": 0.0})
    counts = defaultdict(int)
    for name, values in power.items():
        label = group[name]
        counts[label] += 1
        for key, value in values.items():
            sums[label][key] += value
    total = sum(values["total"] for values in power.values())
    if total <= 0:
        print(f"error: {unit}: window power is not positive", file=sys.stderr)
        return 1

    part = window[args.test.removeprefix("repeat_")]
    heading = (f"{unit}, {args.test} window: clocks {part['start_clock']} to "
               f"{part['end_clock']} of the test, {total * 1e3:.4f} mW at WC")
    largest_groups = sorted(sums.items(), key=lambda item: -item[1]["total"])[:TOP]
    largest_cells = sorted(power.items(), key=lambda item: -item[1]["total"])[:TOP]
    lines = [heading, ""]
    lines += table("Groups", [(label, counts[label], values) for label, values in largest_groups],
                   total)
    lines.append("")
    lines += table("Instances", [(f"{name} ({instances[name][0]})", 1, values)
                                 for name, values in largest_cells], total)
    out = args.build / "power" / f"{unit}_{args.test}_top.txt"
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
