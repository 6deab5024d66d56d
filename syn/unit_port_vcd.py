#!/usr/bin/env python3
# =============================================================================
# unit_port_vcd.py : unit input ports from a top-level VCD
# =============================================================================
"""Cut the input ports of each unit out of a testbench dump.

Each unit gets two port dumps that start at time 0: one that ends at the
window start and one that ends at the window end. The first is a byte prefix
of the second, so that the energy of the window is the difference of the two.
"""

import argparse
import json
import re
import sys
from pathlib import Path

INSTANCE_RE = re.compile(r"^\s*(brg_\w+)\s+(u_\w+)\s*\(")
CONNECT_RE = re.compile(r"^\s*\.(\w+)\s*\(\s*(\w+)\.\w+\s*\)")
INPUT_RE = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
DESIGN_SCOPE = "brg_tb_top/u_dut"
TOP_SOURCE = "rtl/top/brg_top.sv"


class CutError(Exception):
    pass


# An interface port (events.valid) is found in the scope of the interface
# instance that brg_top connects to it, a plain port in the unit's own scope.
def interface_links(top_source, unit):
    links = {}
    inside = False
    instance = None
    for line in Path(top_source).read_text().splitlines():
        match = INSTANCE_RE.match(line)
        if match:
            inside = match.group(1) == unit
            instance = match.group(2)
            continue
        if inside:
            if line.strip().startswith(");"):
                return instance, links
            match = CONNECT_RE.match(line)
            if match:
                links[match.group(1)] = match.group(2)
    raise CutError(f"{top_source}: no instance of {unit}")


def netlist_inputs(netlist, unit):
    inputs = []
    with open(netlist) as handle:
        for line in handle:
            if line.startswith("endmodule"):
                break
            match = INPUT_RE.match(line)
            if match:
                high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high is not None else 1
                inputs.append((name.lstrip("\\"), width))
    if not inputs:
        raise CutError(f"{netlist}: no input ports of {unit}")
    return inputs


def read_header(handle):
    variables = {}
    scopes = []
    preamble = []
    for line in handle:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scopes.append(words[2])
        elif words[0] == "$upscope":
            scopes.pop()
        elif words[0] == "$var":
            width, code, name = int(words[2]), words[3], words[4]
            variables["/".join(scopes + [name])] = (code, width)
        elif words[0] == "$enddefinitions":
            break
        elif not scopes and words[0] != "$date":
            preamble.append(line)
    return preamble, variables


def unit_ports(unit, netlist, variables, vcd):
    instance, links = interface_links(TOP_SOURCE, unit)
    chosen = []
    missing = []
    for name, width in netlist_inputs(netlist, unit):
        if "." in name:
            port, member = name.split(".", 1)
            path = f"{DESIGN_SCOPE}/{links.get(port, '?')}/{member}"
        else:
            path = f"{DESIGN_SCOPE}/{instance}/{name}"
        if path not in variables:
            missing.append(f"{name} ({path})")
            continue
        code, vcd_width = variables[path]
        if vcd_width != width:
            missing.append(f"{name} is {width} bits, {path} is {vcd_width}")
            continue
        chosen.append((name, code, width))
    if missing:
        raise CutError(f"{vcd}: inputs of {unit} not found: " + ", ".join(missing))
    if not any(name == "clk" for name, _, _ in chosen):
        raise CutError(f"{vcd}: {unit} has no clk input")
    return chosen


class PortFile:
    def __init__(self, path, unit, preamble, chosen):
        self.path = path
        self.handle = open(path, "w")
        self.codes = {code for _, code, _ in chosen}
        self.pending = None
        self.start_bytes = None
        self.handle.writelines(preamble)
        self.handle.write(f"$scope module {unit} $end\n")
        for name, code, width in chosen:
            suffix = f" [{width - 1}:0]" if width > 1 else ""
            self.handle.write(f"$var wire {width} {code} {name}{suffix} $end\n")
        self.handle.write("$upscope $end\n$enddefinitions $end\n")

    def change(self, code, line):
        if code in self.codes:
            if self.pending is not None:
                self.handle.write(self.pending)
                self.pending = None
            self.handle.write(line)

    def mark(self, line):
        self.handle.write(line)
        self.pending = None
        self.handle.flush()
        return self.handle.tell()


def cut(vcd, window, units, netlists, out_dir, test):
    start_ps = window["start_ps"]
    end_ps = window["end_ps"]
    with open(vcd) as handle:
        preamble, variables = read_header(handle)
        files = {}
        for unit in units:
            chosen = unit_ports(unit, netlists / unit / f"{unit}.v", variables, vcd)
            files[unit] = PortFile(out_dir / f"{unit}_{test}_end.vcd", unit, preamble, chosen)

        # Timestamps without a change of the unit's inputs are left out, but
        # the window start and end are written to every file.
        reached = None
        started = False
        for line in handle:
            first = line[0]
            if first == "#":
                time = int(line[1:])
                if time >= start_ps and not started:
                    if time != start_ps:
                        raise CutError(f"{vcd}: no value change at the window start {start_ps}")
                    for part in files.values():
                        part.start_bytes = part.mark(line)
                    started = True
                    continue
                if time >= end_ps:
                    reached = time
                    break
                for part in files.values():
                    part.pending = line
                continue
            if first in "01xXzZ":
                code = line[1:].strip()
            elif first in "bBrR":
                code = line.split()[1]
            elif line.startswith("$dumpoff"):
                break
            else:
                continue
            for part in files.values():
                part.change(code, line)

        if reached != end_ps:
            raise CutError(f"{vcd}: the dump ends before the window end {end_ps}")
        for unit, part in files.items():
            part.mark(f"#{end_ps}\n")
            part.handle.close()
            with open(part.path, "rb") as whole:
                prefix = whole.read(part.start_bytes)
            (out_dir / f"{unit}_{test}_start.vcd").write_bytes(prefix)
            print(f"{unit} {test}: {part.path} and {unit}_{test}_start.vcd, "
                  f"{len(part.codes)} input signals")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vcd", type=Path, help="testbench dump")
    parser.add_argument("window", type=Path, help="window file of activity_window.py")
    parser.add_argument("test", choices=("idle", "rated"))
    parser.add_argument("netlists", type=Path, help="folder with UNIT/UNIT.v")
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        window = json.loads(args.window.read_text())[args.test]
        args.out_dir.mkdir(parents=True, exist_ok=True)
        cut(args.vcd, window, args.units, args.netlists, args.out_dir, args.test)
    except (CutError, OSError, KeyError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
