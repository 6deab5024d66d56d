#!/usr/bin/env python3
# =============================================================================
# unit_port_vcd.py : one unit's input ports from a top-level VCD
# =============================================================================

import re
import sys
from pathlib import Path

INSTANCE_RE = re.compile(r"^\s*(brg_\w+)\s+(u_\w+)\s*\(")
CONNECT_RE = re.compile(r"^\s*\.(\w+)\s*\(\s*(\w+)\.\w+\s*\)")
CLOCK_HALF_PS = 1389
RESET_CYCLES = 16
INPUT_RE = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


# An interface port (events.valid) is found in the scope of the interface
# instance that brg_top connects to it, a plain port in the unit's own scope.
def interface_links(top_source, unit):
    links = {}
    inside = False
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
    raise SystemExit(f"{top_source}: no instance of {unit}")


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
        raise SystemExit(f"{netlist}: no input ports of {unit}")
    return inputs


def read_header(vcd):
    variables = {}
    scopes = []
    preamble = []
    handle = open(vcd)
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
        elif not scopes:
            preamble.append(line)
    return handle, preamble, variables


def main():
    if len(sys.argv) != 6:
        raise SystemExit("usage: unit_port_vcd.py IN.vcd DESIGN_SCOPE UNIT NETLIST OUT.vcd")
    vcd, design, unit, netlist, out = sys.argv[1:]
    instance, links = interface_links("rtl/top/brg_top.sv", unit)
    handle, preamble, variables = read_header(vcd)

    chosen = []
    missing = []
    for name, width in netlist_inputs(netlist, unit):
        if "." in name:
            port, member = name.split(".", 1)
            path = f"{design}/{links.get(port, '?')}/{member}"
        else:
            path = f"{design}/{instance}/{name}"
        if path not in variables:
            missing.append(f"{name} ({path})")
            continue
        code, vcd_width = variables[path]
        if vcd_width != width:
            missing.append(f"{name} is {width} bits, {path} is {vcd_width}")
            continue
        chosen.append((name, code, width))
    if missing:
        raise SystemExit(f"{vcd}: inputs of {unit} not found: " + ", ".join(missing))

    codes = {code for _, code, _ in chosen}
    clock = next(code for name, code, _ in chosen if name == "clk")
    reset = next(code for name, code, _ in chosen if name == "rst_n")

    with open(out, "w") as target:
        target.writelines(line for line in preamble if not line.startswith("$date"))
        target.write(f"$scope module {unit} $end\n")
        for name, code, width in chosen:
            suffix = f" [{width - 1}:0]" if width > 1 else ""
            target.write(f"$var wire {width} {code} {name}{suffix} $end\n")
        target.write("$upscope $end\n$enddefinitions $end\n")

        start = None
        first_values = []
        in_first = True
        body = []
        for line in handle:
            # $dumpoff sets every signal to x, which is no activity of the test
            if line.startswith("$dumpoff"):
                break
            if not line.strip() or line.startswith("$"):
                continue
            if line[0] == "#":
                if start is None:
                    start = int(line[1:])
                elif in_first:
                    in_first = False
                body.append(line)
                continue
            code = line.split()[1] if line[0] in "bBrR" else line[1:].strip()
            if code not in codes:
                continue
            if in_first:
                first_values.append((code, line))
            body.append(line)
        if start is None:
            raise SystemExit(f"{vcd}: no value section")

        # The dump starts at the RUN edge, long after reset. Reset clocks with
        # the first input values are put in front, so that a replay of the
        # netlist starts from the reset state and not from an arbitrary one.
        begin = start - 2 * RESET_CYCLES * CLOCK_HALF_PS
        target.write(f"#{begin}\n")
        for code, line in first_values:
            if code == clock:
                target.write(f"1{clock}\n")
            elif code == reset:
                target.write(f"0{reset}\n")
            else:
                target.write(line)
        for half in range(1, 2 * RESET_CYCLES):
            target.write(f"#{begin + half * CLOCK_HALF_PS}\n{half % 2 ^ 1}{clock}\n")
        target.writelines(body)
    handle.close()
    print(f"{out}: {len(chosen)} inputs of {unit}")


if __name__ == "__main__":
    main()
