#!/usr/bin/env python3
# =============================================================================
# brg_dead_strobes.py : dead-amount rule against dead strobes counted directly
# =============================================================================
"""Checks the ingest's dead-amount rule against its definition.

A strobe seen with RUN set is dead for a block when a pulse arriving at it would
not become a single: with keep-first when the previous trigger lies fewer than
PILEUP_LEN strobes before it, and with reject-both also when a trigger follows
within PILEUP_LEN - 1 strobes of the same RUN stretch. The amounts that the rule
reports per strobe must add up to the strobes so counted.

usage: brg_dead_strobes.py [SEEDS]
"""

import sys

import numpy as np

GAP_MAX = 255
STROBES = 3000


def rule_total(fire, running, p, reject_both):
    gap, r, last_close, total = GAP_MAX, 0, False, 0
    for s in range(len(fire)):
        gap = min(gap + 1, GAP_MAX)
        g = gap
        if running[s]:
            r = min(r + 1, GAP_MAX)
            keep = 1 if g < p else 0
            look = 0
            if reject_both and fire[s]:
                if g < p:
                    look = 1 if (not last_close and g < r) else 0
                else:
                    look = max(0, min(p - 1, g - p, r - 1))
            total += keep + look
        else:
            r = 0
        if fire[s]:
            last_close = g < p
            gap = 0
    return total


def direct_total(fire, running, p, reject_both):
    triggers = np.flatnonzero(fire)
    stretch = np.cumsum(np.r_[0, running[1:] != running[:-1]])
    total = 0
    for s in np.flatnonzero(running):
        before = triggers[triggers < s]
        dead = before.size > 0 and s - before[-1] < p
        if reject_both and not dead:
            after = triggers[(triggers > s) & (triggers <= s + p - 1)]
            dead = any(stretch[t] == stretch[s] for t in after)
        total += bool(dead)
    return total


def main():
    seeds = int(sys.argv[1]) if len(sys.argv) > 1 else 100
    failures = 0
    for seed in range(seeds):
        rng = np.random.default_rng(seed)
        p = int(rng.choice([1, 2, 3, 8, 32, 64, 100, 128]))
        rate = float(rng.choice([0.005, 0.02, 0.1, 0.3]))
        fire = rng.random(STROBES) < rate
        running = (np.cumsum(rng.random(STROBES) < 0.003) % 2 == 0)
        for reject_both in (False, True):
            rule = rule_total(fire, running, p, reject_both)
            direct = direct_total(fire, running, p, reject_both)
            if rule != direct:
                failures += 1
                print(f"seed {seed}: PILEUP_LEN {p}, reject-both {reject_both}, "
                      f"rule {rule}, counted {direct}")
    print(f"{2 * seeds - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
