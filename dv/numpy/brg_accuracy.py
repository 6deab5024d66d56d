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
MEAN_TOLERANCE = 0.1
PHOTOPEAK_FRACTION = 0.8
WALK_SEGMENTS = 16
LANE_MAX = 65535.0
LANE_FRACTION_STEPS = 256.0
FINE_STEPS = 16.0

# timestamp bound with WALK_EN set, less the slope term R / 128: final rounding,
# fine table and rounding of WALK16
WALK_BOUND_FIXED = 0.5 + 1.0 / 16.0 + 1.0 / 32.0
WALK_SUM_BOUND = 1.0 / 128.0
FINE_BOUND = 1.0 / 16.0
PLAIN_BOUND = 9.0 / 16.0
WALK16_LOW = -32768.0
WALK16_HIGH = 32767.0 + 15.0 / 16.0
ROUNDING_SLACK = 1e-9
STEEP_SLOPE = 7.0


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
    if len(walk) != 6 + 2 * WALK_SEGMENTS:
        raise ValueError(f"single {single['id']}: {len(walk)} walk fields, "
                         f"{6 + 2 * WALK_SEGMENTS} expected")
    single["walk_en"], single["walk_base"], single["walk_shift"] = walk[:3]
    segments = walk[3:3 + 2 * WALK_SEGMENTS]
    single["walk_start"] = np.array(segments[0::2], dtype=np.float64)
    single["walk_rise"] = np.array(segments[1::2], dtype=np.float64)
    single["walk_sum"], single["fine16"], single["walk16"] = walk[3 + 2 * WALK_SEGMENTS:]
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


# Sum of the four corrected lanes, each limited as the block limits its lane value.
def exact_walk_sum(single):
    acc = single["x"] @ single["h"][::-1]
    lane = (acc * 16.0 - (single["baseline"] - 32768.0) * single["sumh"]) / 2.0 ** (4 + single["shift"])
    return np.clip(lane, 0.0, LANE_MAX).sum()


# Time-walk correction from the exact sum: the same segments and clamps as the block,
# with the position in the segment kept as a real number and no rounding. Past the
# last segment the block holds f one step of its walk sum short of the segment's end.
def walk_segment(single, total):
    width = 2.0 ** single["walk_shift"]
    u = total - single["walk_base"]
    if u < 0:
        return 0, 0.0
    if u >= WALK_SEGMENTS * width:
        return WALK_SEGMENTS - 1, width - 1.0 / LANE_FRACTION_STEPS
    k = int(np.floor(u / width))
    return k, u - k * width


def double_walk(single, total):
    if not single["walk_en"]:
        return 0.0
    width = 2.0 ** single["walk_shift"]
    k, f = walk_segment(single, total)
    walk = single["walk_start"][k] + single["walk_rise"][k] * f / width
    return min(max(walk, WALK16_LOW), WALK16_HIGH)


def map_bin(ratio):
    return int(min(max(np.floor(32.0 * (ratio + 1.0)), 0), 63))


# A map entry holds the layer in bit 8 and the crystal in bits 7:0.
def map_entry(layer, crystal):
    return (layer << 8) | crystal


def near_boundary(posmap, ix, iy, entry):
    low_x, high_x = max(ix - 1, 0), min(ix + 1, 63)
    low_y, high_y = max(iy - 1, 0), min(iy + 1, 63)
    return entry in posmap[low_y:high_y + 1, low_x:high_x + 1]


# Rise in LSB per unit of S of the segment that holds the exact sum. Below the first
# and past the last segment the correction is flat.
def walk_slope(single, total):
    width = 2.0 ** single["walk_shift"]
    u = total - single["walk_base"]
    if u < 0 or u >= WALK_SEGMENTS * width:
        return 0.0
    k, _ = walk_segment(single, total)
    return abs(single["walk_rise"][k]) / width


# A segment edge lies between the exact sum and the block's walk sum when the two
# fall in different segments, so the steeper of the two slopes applies there.
def walk_bound(single, total):
    block_sum = single["walk_sum"] / LANE_FRACTION_STEPS
    slope = max(walk_slope(single, total), walk_slope(single, block_sum))
    return WALK_BOUND_FIXED + slope * WALK_SUM_BOUND


def check_file(path, singles, pairs, fine, posmap):
    """Prints the figures of one vector file and returns (missed, summary)."""
    # energy, position and time of every single
    energy_double = {}
    time_error = {}
    crystal_miss = 0
    crystal_boundary = 0
    layer_miss = 0
    layer_boundary = 0
    layers_seen = [0, 0]
    sum_error = 0.0
    fine_error = 0.0
    over_bound = []
    steep = []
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
        fine_error = max(fine_error, abs(single["fine16"] / FINE_STEPS - fraction))

        # signed error of the block's timestamp against the exact time, kept small to
        # hold double precision
        lane_sum = exact_walk_sum(single)
        walk = double_walk(single, lane_sum)
        error = wrap_signed(single["ts"] - single["hit_coarse"] * 4096 + single["skew"]) - fraction + walk
        time_error[key] = error
        if single["walk_en"]:
            sum_error = max(sum_error, abs(single["walk_sum"] / LANE_FRACTION_STEPS - lane_sum))
            bound = walk_bound(single, lane_sum)
            if walk_slope(single, lane_sum) >= STEEP_SLOPE:
                steep.append(abs(error))
        else:
            bound = PLAIN_BOUND
        if abs(error) > bound + ROUNDING_SLACK:
            over_bound.append((key[1], error, bound))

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

    # TOF of pairs with a local member, against the exact times
    tof_error = 0.0
    tof_over = []
    for values in pairs:
        tof, ts_a, ts_b, id_a, id_b = values[:5]
        error_a = time_error.get((path, id_a), 0.0) if id_a >= 0 else 0.0
        error_b = time_error.get((path, id_b), 0.0) if id_b >= 0 else 0.0
        diff = float(wrap_signed(ts_a - ts_b)) - error_a + error_b
        error = abs(tof - diff / 2.0)
        tof_error = max(tof_error, error)
        if error > TIME_TOLERANCE:
            tof_over.append((id_a, id_b, error, error_a, error_b))

    walk_keys = [key for key, single in singles.items() if single["walk_en"]]
    plain_keys = [key for key, single in singles.items() if not single["walk_en"]]
    walk_errors = np.array([time_error[key] for key in walk_keys])
    plain_errors = np.array([time_error[key] for key in plain_keys])
    all_errors = np.abs(np.array(list(time_error.values())))
    max_error = float(all_errors.max())
    over = int(np.sum(np.abs(walk_errors) > TIME_TOLERANCE)) if walk_keys else 0

    print(f"singles {len(singles)}, photopeak {photopeak}, pairs {len(pairs)}")
    print(f"photopeak energy error max {100.0 * energy_error:.4f}% (target 0.25%)")
    print(f"crystal identity: {crystal_miss} misses, "
          f"{crystal_boundary} within one bin of a boundary")
    print(f"layer identity: {layer_miss} misses, {layer_boundary} within one bin of a boundary "
          f"({layers_seen[0]} singles in layer 0, {layers_seen[1]} in layer 1)")
    print(f"fine entries within {fine_error:.4f} LSB of the calibrated fraction "
          f"(bound {FINE_BOUND:.4f})")
    print(f"timestamp error max {max_error:.3f} LSB, TOF error max {tof_error:.3f} LSB (target 1)")
    summary = f"timestamp error max {max_error:.3f} LSB, TOF error max {tof_error:.3f} LSB"
    mean_missed = False
    if plain_keys:
        print(f"WALK_EN clear: {len(plain_keys)} singles, timestamp error max "
              f"{np.abs(plain_errors).max():.3f} LSB, mean signed {plain_errors.mean():+.4f} LSB")
    if walk_keys:
        mean = float(walk_errors.mean())
        mean_missed = abs(mean) > MEAN_TOLERANCE
        print(f"WALK_EN set: {len(walk_keys)} singles, {over} over 1 LSB, timestamp error max "
              f"{np.abs(walk_errors).max():.3f} LSB, mean signed {mean:+.4f} LSB "
              f"(target within {MEAN_TOLERANCE})")
        print(f"walk sum within {sum_error:.5f} of the exact lane sum (bound {WALK_SUM_BOUND:.5f})")
        if steep:
            print(f"walk singles in segments rising at least {STEEP_SLOPE:.0f} LSB per unit of S: "
                  f"{len(steep)}, timestamp error max {max(steep):.3f} LSB")
        else:
            print(f"walk singles in segments rising at least {STEEP_SLOPE:.0f} LSB per unit of S: none")
        summary += f", {over} of {len(walk_keys)} walk singles over 1 LSB, mean signed {mean:+.4f} LSB"
    print(f"singles over their timestamp bound: {len(over_bound)}")
    for single_id, error, bound in over_bound[:20]:
        print(f"  single {single_id}: error {error:+.3f} LSB, bound {bound:.3f}")
    print(f"TOF over 1 LSB: {len(tof_over)}")
    for id_a, id_b, error, error_a, error_b in tof_over[:20]:
        print(f"  pair {id_a} {id_b}: TOF error {error:.3f} LSB, timestamp errors "
              f"{error_a:+.3f} and {error_b:+.3f} LSB")

    missed = (energy_error > ENERGY_TOLERANCE or crystal_miss > 0 or layer_miss > 0 or
              max_error > TIME_TOLERANCE or tof_error > TIME_TOLERANCE or photopeak == 0 or
              mean_missed or len(over_bound) > 0 or sum_error > WALK_SUM_BOUND + ROUNDING_SLACK or
              fine_error > FINE_BOUND + ROUNDING_SLACK)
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
