#!/usr/bin/env python3
"""Expected chamber efficiency from the two senders' measured efficiencies and the correlator window.

A track gives an LCT at the right BX when its CLCT leaves at the right BX and an ALCT within one wire
group leaves in one of the 2h + 1 aligned BX around it. The cathode figure is taken as measured. The
anode figure is the measured one plus the share of tracks whose only ALCT within one wire group
comes one BX late, which a Monte Carlo calculation of the anode chamber law gives (the law and rules
of efficiency_expectation.py, with the pre-trigger allowed in the crossing BX or the next).

Usage: chamber_efficiency_expectation.py [seed] [tracks], defaults 1 and 60000.
"""
import random
import sys

import efficiency_expectation as anode

# measured by make targets, doc/efficiency.rst and doc/clct_efficiency.rst
ANODE_MEASURED = 0.9907
CATHODE_MEASURED = 0.9964
GHOST_DISTANCE = 2


def survivors(candidates):
    return [k for k, layers in candidates.items()
            if not any(j != k and abs(j - k) <= GHOST_DISTANCE and
                       (candidates[j] > layers or (candidates[j] == layers and j > k))
                       for j in candidates)]


def one_track(num_keys, dead_layer):
    key = random.randint(0, num_keys - 1)
    slope = random.randint(0, 660) / 1000.0
    if random.randint(0, 1):
        slope *= 0.5
    n = 20
    hits = {}
    live = 0
    for layer in range(6):
        wire_group = key + anode.wire_offset(slope, layer)
        if wire_group < 0 or wire_group >= num_keys or layer == dead_layer:
            continue
        if random.random() < anode.MISSING:
            continue
        live += 1
        hits.setdefault((wire_group, layer), []).append(n + anode.arrival_sample() // 8)
    for layer in range(6):
        for wire_group in range(key - 6, key + 7):
            if 0 <= wire_group < num_keys:
                for bx in range(n - 8, n + anode.DRIFT_DELAY + 2):
                    if random.random() < anode.NOISE:
                        hits.setdefault((wire_group, layer), []).append(bx)

    def present(wire_group, layer, bx):
        return any(start <= bx < start + anode.STRETCH for start in hits.get((wire_group, layer), ()))

    def count(k, bx):
        return max(sum(any(present(k + o, layer, bx) for o in envelope[layer]) for layer in range(6))
                   for envelope in (anode.COLLISION, anode.ACCEL))

    # pre-trigger BX n, else n + 1, each judged with the ghost rule of its own BX
    keys = range(max(0, key - 5), min(num_keys, key + 6))
    found = []
    for pretrig_bx in (n, n + 1):
        candidates = {}
        for k in keys:
            if count(k, pretrig_bx) >= 2 and count(k, pretrig_bx - 1) < 2:
                layers = count(k, pretrig_bx + anode.DRIFT_DELAY)
                if layers >= 4:
                    candidates[k] = layers
        found.append(any(abs(k - key) <= 1 for k in survivors(candidates)))
    return live, found[0], found[0] or found[1]


def main():
    random.seed(int(sys.argv[1]) if len(sys.argv) > 1 else 1)
    trials = int(sys.argv[2]) if len(sys.argv) > 2 else 60000
    counted = in_bx = in_window = 0
    for trial in range(trials):
        live, right_bx, window = one_track(112, trial % 6)
        if live < 4:
            continue
        counted += 1
        in_bx += right_bx
        in_window += window
    late_share = (in_window - in_bx) / counted
    anode_window = min(ANODE_MEASURED + late_share, 1.0)
    print(f"anode tracks {counted}: right BX {in_bx / counted:.4f}, right or next BX {in_window / counted:.4f}")
    print(f"anode measured {ANODE_MEASURED:.4f}, with the window {anode_window:.4f}")
    print(f"cathode measured {CATHODE_MEASURED:.4f}")
    print(f"product of the measured figures {ANODE_MEASURED * CATHODE_MEASURED:.4f}")
    print(f"expected chamber efficiency {anode_window * CATHODE_MEASURED:.4f}")


if __name__ == "__main__":
    main()
