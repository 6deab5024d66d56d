#!/usr/bin/env python3
# =============================================================================
# unit_netlists.py : split a hierarchical netlist into unit netlists
# =============================================================================

import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\\?\S+?)\s*\(")
INSTANCE_RE = re.compile(r"^\s*(brg_\w+)\s+(\S+)\s*\($")
PIN_RE = re.compile(r"^\s*\.(\\?\S+?)\s*\((.*)\),?$")
BIT_RE = re.compile(r"^(\w+)(\[\d+\])?$")


def read_modules(netlist):
    modules = {}
    name = None
    lines = []
    with open(netlist) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
                continue
            if name is None:
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                name = None
    return modules


def top_ports(lines):
    header = []
    for line in lines:
        header.append(line)
        if ");" in line:
            break
    text = " ".join(header)
    inside = text[text.index("(") + 1:text.index(");")]
    return {port.strip() for port in inside.split(",") if port.strip()}


# syn/brg_unit.sdc gives a unit port that is a top-level port the top's budget
# by name, so such a port must carry the name of the top-level port.
def check_port_names(top_lines, units):
    ports = top_ports(top_lines)
    errors = []
    unit = None
    for line in top_lines:
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in units:
            unit = match.group(1)
            continue
        if unit is None:
            continue
        if line.strip() == ");":
            unit = None
            continue
        match = PIN_RE.match(line)
        if not match:
            errors.append(f"{unit}: unparsed pin line {line.strip()[:80]}")
            continue
        pin = match.group(1).strip()
        signals = [s.strip() for s in match.group(2).strip("{} ").split(",")]
        names = set()
        for signal in signals:
            bit = BIT_RE.match(signal)
            names.add(bit.group(1) if bit else signal)
        tied = names & ports
        if tied and names != {pin}:
            errors.append(f"{unit}: pin {pin} carries top port(s) {sorted(tied)}")
    return errors


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: unit_netlists.py NETLIST OUT_DIR UNIT...")
    netlist, out_dir, units = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    modules = read_modules(netlist)

    if "brg_top" not in modules:
        sys.exit(f"{netlist}: no module brg_top")
    errors = check_port_names(modules["brg_top"], set(units))
    missing = [unit for unit in units if unit not in modules]
    errors += [f"{unit}: not a module of {netlist}" for unit in missing]
    if errors:
        sys.exit("\n".join(errors))

    for unit in units:
        path = out_dir / unit / f"{unit}.v"
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text("".join(modules[unit]))
        print(f"{path}: {len(modules[unit])} lines")

    # top module alone, for the timing of the assembled block
    path = out_dir / "brg_top.v"
    path.write_text("".join(modules["brg_top"]))
    print(f"{path}: {len(modules['brg_top'])} lines")


if __name__ == "__main__":
    main()
