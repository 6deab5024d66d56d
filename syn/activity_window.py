#!/usr/bin/env python3
# =============================================================================
# activity_window.py : power window of the idle and rated-load dumps
# =============================================================================
"""Find the power window in the rated-load and idle activity dumps.

The window of the rated-load test starts at the first handshake of a
coincidence word (kind 00 or 01) after the clock that sets RUN, so the format
word written at the rise does not move it. The idle window starts the same number of
clocks after its own RUN clock, and both are equally long.
"""

import argparse
import json
import sys
from pathlib import Path

from unit_port_vcd import read_header

CLOCK = "brg_tb_top/clk"
RUN = "brg_tb_top/tb_if/run"
VALID = "brg_tb_top/tb_if/m_lm_tvalid"
READY = "brg_tb_top/tb_if/m_lm_tready"
DATA = "brg_tb_top/u_dut/u_lm/m_lm_tdata"
CLOCKS_PER_US = 360


class WindowError(Exception):
    pass


def header_codes(handle, path):
    _, variables = read_header(handle)
    codes = {name: code for name, (code, _) in variables.items()}
    missing = [name for name in (CLOCK, RUN, VALID, READY, DATA) if name not in codes]
    if missing:
        raise WindowError(f"{path}: no signal {', '.join(missing)}")
    return codes


def scan(path):
    """Rising clock edges with RUN, the handshake and the word kind before each."""
    with open(path) as handle:
        codes = header_codes(handle, path)
        watched = {codes[name]: name for name in (CLOCK, RUN, VALID, READY)}
        data_code = codes[DATA]
        values = {name: "x" for name in watched.values()}
        values[DATA] = "xx"
        sampled = dict(values)
        time = None
        edges = []
        dump_end = None
        for line in handle:
            if line[0] == "#":
                time = int(line[1:])
                sampled = dict(values)
                continue
            if line.startswith("$dumpoff"):
                dump_end = time
                break
            if line[0] in "01xXzZ":
                code = line[1:].strip()
                if code in watched:
                    name = watched[code]
                    if name == CLOCK and line[0] == "1" and values[CLOCK] != "1":
                        edges.append((time, sampled[RUN], sampled[VALID] + sampled[READY],
                                      sampled[DATA]))
                    values[name] = line[0]
            elif line[0] in "bB":
                bits, code = line[1:].split()
                if code == data_code:
                    # kind bits [63:62], with the leading zeros that the dump leaves out
                    values[DATA] = bits.rjust(64, "0")[:2]
        if time is None:
            raise WindowError(f"{path}: no value section")
        if dump_end is None:
            dump_end = time
    return edges, dump_end


def run_edge(edges, path):
    # The clock that sets RUN is the first edge after which RUN reads 1.
    for index in range(len(edges) - 1):
        if edges[index][1] != "1" and edges[index + 1][1] == "1":
            return index
    raise WindowError(f"{path}: RUN is never set")


def clock_period(edges, path):
    periods = {edges[index + 1][0] - edges[index][0] for index in range(min(len(edges) - 1, 1000))}
    if len(periods) != 1:
        raise WindowError(f"{path}: clock period not constant ({sorted(periods)[:4]} ps)")
    return periods.pop()


def window(edges, dump_end, path, run_index, offset, length):
    start_index = run_index + offset
    end_index = start_index + length
    if end_index >= len(edges) or edges[end_index][0] > dump_end:
        raise WindowError(f"{path}: the dump ends before the window end, "
                          f"{offset + length} clocks after RUN")
    for index in range(run_index + 1, end_index + 1):
        if edges[index][1] != "1":
            raise WindowError(f"{path}: RUN clears {index - run_index} clocks after it is set, "
                              f"inside the window")
    return {
        "run_clock": run_index,
        "run_ps": edges[run_index][0],
        "start_clock": start_index,
        "start_ps": edges[start_index][0],
        "end_clock": end_index,
        "end_ps": edges[end_index][0],
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rated", type=Path, help="activity dump of top_rated_load")
    parser.add_argument("idle", type=Path, help="activity dump of top_idle")
    parser.add_argument("length_us", type=float, help="window length in microseconds")
    parser.add_argument("out", type=Path, help="window file (JSON)")
    args = parser.parse_args()

    try:
        rated_edges, rated_end = scan(args.rated)
        idle_edges, idle_end = scan(args.idle)
        period = clock_period(rated_edges, args.rated)
        if clock_period(idle_edges, args.idle) != period:
            raise WindowError("the two dumps have different clock periods")

        rated_run = run_edge(rated_edges, args.rated)
        offset = None
        for index in range(rated_run + 1, len(rated_edges)):
            if (rated_edges[index][1] == "1" and rated_edges[index][2] == "11"
                    and rated_edges[index][3] in ("00", "01")):
                offset = index - rated_run
                break
        if offset is None:
            raise WindowError(f"{args.rated}: no coincidence word after RUN is set")

        length = round(args.length_us * CLOCKS_PER_US)
        result = {
            "period_ps": period,
            "offset_clocks": offset,
            "length_clocks": length,
            "rated": window(rated_edges, rated_end, args.rated, rated_run, offset, length),
            "idle": window(idle_edges, idle_end, args.idle, run_edge(idle_edges, args.idle),
                           offset, length),
        }
    except WindowError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    args.out.write_text(json.dumps(result, indent=2) + "\n")
    for test in ("rated", "idle"):
        part = result[test]
        print(f"{test}: RUN set at clock {part['run_clock']}, window clocks "
              f"{part['start_clock']} to {part['end_clock']} "
              f"({offset} clocks after RUN, {length} clocks long)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
