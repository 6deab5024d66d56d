#!/usr/bin/env python3
# =============================================================================
# brg_accuracy.py : double-precision model and accuracy targets
# =============================================================================
"""Checks singles written by the top testbench against double-precision arithmetic.

usage: brg_accuracy.py VECTOR_FILE...
"""

import os
import sys

import numpy as np

TIME_BITS = 56
ENERGY_TOLERANCE = 0.0025
TIME_TOLERANCE = 1.0
PHOTOPEAK_FRACTION = 0.8
WALK_SEGMENTS = 16
FLAT_SLOPE = 0.25


def wrap_signed(value, bits=TIME_BITS):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_vectors(paths):
    singles = {}
    pairs = []
    fine = {}
    posmaps = {}
    for path in paths:
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                kind, values = fields[0], [int(v) if kind_is_int(v) else float(v)
                                           for v in fields[1:]]
                if kind == "single":
                    singles[(path, values[0])] = parse_single(values)
                elif kind == "tof":
                    pairs.append((path, values))
                elif kind == "fine":
                    fine[(path, values[0], values[1])] = float(values[2])
                elif kind == "posmap":
                    posmaps[path] = np.array(values, dtype=np.int64).reshape(64, 64)
    return singles, pairs, fine, posmaps


def kind_is_int(text):
    return text.lstrip("-").isdigit()


def parse_single(values):
    names = ["id", "block", "ix", "iy", "crystal", "sum", "energy", "gain", "ts",
             "hit_coarse", "code", "skew", "taps", "shift", "sumh", "ok", "layer"]
    single = dict(zip(names, values[:17]))
    rest = values[17:]
    m = single["taps"]
    single["baseline"] = np.array(rest[0:4], dtype=np.float64)
    single["lane"] = np.array(rest[4:8], dtype=np.int64)
    single["h"] = np.array(rest[8:8 + m], dtype=np.float64)
    single["x"] = np.array(rest[8 + m:8 + 5 * m], dtype=np.float64).reshape(4, m)
    walk = rest[8 + 5 * m:]
    if len(walk) != 3 + 2 * WALK_SEGMENTS:
        raise ValueError(f"single {single['id']}: {len(walk)} walk fields, "
                         f"{3 + 2 * WALK_SEGMENTS} expected")
    single["walk_en"], single["walk_base"], single["walk_shift"] = walk[:3]
    single["walk_start"] = np.array(walk[3::2], dtype=np.float64)
    single["walk_rise"] = np.array(walk[4::2], dtype=np.float64)
    return single


# -----------------------------------------------------------------------------
# Double-precision algorithm
# -----------------------------------------------------------------------------
def double_single(single):
    # samples run oldest first, so the newest meets tap 0
    acc = single["x"] @ single["h"][::-1]
    lane = (acc * 16.0 - (single["baseline"] - 32768.0) * single["sumh"]) / 2.0 ** (4 + single["shift"])
    total = lane.sum()
    a, b, c, d = lane
    x = (b + d - a - c) / total
    y = (a + b - c - d) / total
    energy = total * single["gain"] / 16384.0
    return energy, x, y, total


# Time-walk correction from the exact sum: the same segments and clamps as the block,
# with the position in the segment kept as a real number and no rounding.
def double_walk(single, total):
    if not single["walk_en"]:
        return 0.0
    width = 2.0 ** single["walk_shift"]
    u = total - single["walk_base"]
    if u < 0:
        k, f = 0, 0.0
    elif u >= WALK_SEGMENTS * width:
        k, f = WALK_SEGMENTS - 1, width - 1.0
    else:
        k = int(np.floor(u / width))
        f = u - k * width
    walk = single["walk_start"][k] + single["walk_rise"][k] * f / width
    return min(max(walk, -32768.0), 32767.0)


def map_bin(ratio):
    return int(min(max(np.floor(32.0 * (ratio + 1.0)), 0), 63))


# A map entry holds the layer in bit 8 and the crystal in bits 7:0.
def map_entry(layer, crystal):
    return (layer << 8) | crystal


def near_boundary(posmap, ix, iy, entry):
    low_x, high_x = max(ix - 1, 0), min(ix + 1, 63)
    low_y, high_y = max(iy - 1, 0), min(iy + 1, 63)
    return entry in posmap[low_y:high_y + 1, low_x:high_x + 1]


def walk_slope(single):
    """Rise of the correction per unit of S in the segment of the single's own sum."""
    width = 2.0 ** single["walk_shift"]
    u = single["sum"] - single["walk_base"]
    k = 0 if u < 0 else min(WALK_SEGMENTS - 1, int(u // width))
    return abs(single["walk_rise"][k]) / width


def check_file(path, singles, pairs, fine, posmap):
    """Prints the figures of one vector file and returns (missed, summary)."""
    # energy, position and time of every single
    energy_double = {}
    time_double = {}
    crystal_miss = 0
    crystal_boundary = 0
    layer_miss = 0
    layer_boundary = 0
    layers_seen = [0, 0]
    time_error = 0.0
    walked = 0
    walk_error = 0.0
    flat_walked = 0
    flat_error = 0.0
    for key, single in singles.items():
        energy, x, y, total = double_single(single)
        energy_double[key] = energy
        ix, iy = map_bin(x), map_bin(y)
        entry = map_entry(single["layer"], single["crystal"])
        layers_seen[single["layer"] & 1] += 1
        expected = int(posmap[iy, ix])
        if expected != entry:
            crystal_wrong = (expected & 255) != single["crystal"]
            layer_wrong = (expected >> 8) != single["layer"]
            if near_boundary(posmap, ix, iy, entry):
                crystal_boundary += crystal_wrong
                layer_boundary += layer_wrong
            else:
                crystal_miss += crystal_wrong
                layer_miss += layer_wrong
                print(f"layer {single['layer']} crystal {single['crystal']} against layer "
                      f"{expected >> 8} crystal {expected & 255} at bins ({ix}, {iy}), "
                      f"single {key[1]}")
        fraction = fine.get((key[0], single["block"], single["code"]))
        if fraction is None:
            print(f"no fine value for block {single['block']} code {single['code']}")
            return True, "fine value missing"
        # exact time less the block's timestamp, kept small to hold double precision
        walk = double_walk(single, total)
        offset = wrap_signed(single["hit_coarse"] * 4096 - single["skew"] - single["ts"]) + fraction - walk
        if single["walk_en"]:
            walked += 1
            walk_error = max(walk_error, abs(offset))
            if walk_slope(single) <= FLAT_SLOPE:
                flat_walked += 1
                flat_error = max(flat_error, abs(offset))
        time_double[key] = offset
        time_error = max(time_error, abs(offset))

    # photopeak energies
    values = np.array(list(energy_double.values()))
    peak_floor = PHOTOPEAK_FRACTION * np.percentile(values, 95)
    energy_error = 0.0
    photopeak = 0
    for key, single in singles.items():
        if energy_double[key] >= peak_floor:
            photopeak += 1
            energy_error = max(energy_error,
                               abs(single["energy"] - energy_double[key]) / energy_double[key])

    # TOF of pairs with a local member
    tof_error = 0.0
    tof_count = 0
    for values in pairs:
        tof, ts_a, ts_b, id_a, id_b = values[:5]
        diff = float(wrap_signed(ts_a - ts_b))
        if id_a >= 0:
            diff += time_double.get((path, id_a), 0.0)
        if id_b >= 0:
            diff -= time_double.get((path, id_b), 0.0)
        tof_error = max(tof_error, abs(tof - diff / 2.0))
        tof_count += 1

    over = sum(1 for key, single in singles.items()
               if single["walk_en"] and abs(time_double[key]) > TIME_TOLERANCE)
    print(f"singles {len(singles)}, photopeak {photopeak}, pairs {tof_count}")
    print(f"photopeak energy error max {100.0 * energy_error:.4f}% (target 0.25%)")
    print(f"crystal identity: {crystal_miss} misses, "
          f"{crystal_boundary} within one bin of a boundary")
    print(f"layer identity: {layer_miss} misses, {layer_boundary} within one bin of a boundary "
          f"({layers_seen[0]} singles in layer 0, {layers_seen[1]} in layer 1)")
    print(f"timestamp error max {time_error:.3f} LSB, TOF error max {tof_error:.3f} LSB (target 1)")
    summary = f"timestamp error max {time_error:.3f} LSB, TOF error max {tof_error:.3f} LSB"
    if walked:
        print(f"time-walk correction on for {walked} singles, {over} of them over 1 LSB, "
              f"timestamp error max {walk_error:.3f} LSB")
        if flat_walked:
            print(f"walk singles in segments rising at most {FLAT_SLOPE} LSB per unit of S: "
                  f"{flat_walked}, timestamp error max {flat_error:.3f} LSB")
        else:
            print(f"walk singles in segments rising at most {FLAT_SLOPE} LSB per unit of S: none")
        summary += f", {over} of {walked} walk singles over 1 LSB"

    missed = (energy_error > ENERGY_TOLERANCE or crystal_miss > 0 or layer_miss > 0 or
              time_error > TIME_TOLERANCE or tof_error > TIME_TOLERANCE or photopeak == 0)
    return missed, summary


def known_failures():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_failures.list")
    with open(path) as handle:
        return {line.strip() for line in handle if line.strip() and not line.startswith("#")}


def main(paths):
    singles, pairs, fine, posmaps = read_vectors(paths)
    known = known_failures()
    status = 0
    for path in paths:
        # a vector file is listed by its file name, apart from the test that wrote it
        name = os.path.basename(path)
        print(f"== {path}")
        file_singles = {key: single for key, single in singles.items() if key[0] == path}
        if not file_singles:
            print("no singles in the vectors")
            status = 1
            continue
        if path not in posmaps:
            print("no position map in the vectors")
            status = 1
            continue
        file_pairs = [values for pair_path, values in pairs if pair_path == path]
        missed, summary = check_file(path, file_singles, file_pairs, fine, posmaps[path])
        if missed and name in known:
            print(f"KNOWN FAILURE {name}: {summary}")
        elif missed:
            print("accuracy targets missed")
            status = 1
        elif name in known:
            print(f"accuracy targets met; {name} is listed in dv/known_failures.list and now passes")
        else:
            print("accuracy targets met")
    return status


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print(__doc__)
        sys.exit(2)
    sys.exit(main(sys.argv[1:]))
