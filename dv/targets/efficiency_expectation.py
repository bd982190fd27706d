#!/usr/bin/env python3
"""Expected trigger efficiency of the efficiency target run, worked out before any run.

Computes, from the chamber model's arrival-time law, the probability that one layer is accepted in
the crossing BX, the timing-only efficiency for 4, 5 and 6 live layers, and a Monte Carlo estimate
of the efficiency with the chamber geometry, power-up envelopes, pre-trigger, validation and ghost
rules, without and with 0.1% channel noise, one dead layer rotating from track to track.

Usage: efficiency_expectation.py [seed] [tracks per column], defaults 1 and 60000.
"""
import math
import random
import sys

SAMPLE_NS = 3.125
DRIFT_NS = 60.0
CLUSTER_MEAN = 3.0
MISSING = 0.02
NOISE = 0.001
STRETCH = 6
DRIFT_DELAY = 3
COLLISION = [(-2, -1, 0), (-1, 0), (0,), (0, 1), (0, 1, 2), (0, 1, 2)]
ACCEL = [(0,)] * 6


def early_probability():
    # earliest of 1+Poisson(3) uniform drifts, accepted in the crossing BX when
    # floor(t/3.125) + j <= 7 with j uniform in {0, 1}
    total = 0.0
    for jitter in (0, 1):
        limit = (8 - jitter) * SAMPLE_NS
        q = limit / DRIFT_NS
        total += 0.5 * (1.0 - (1.0 - q) * math.exp(-CLUSTER_MEAN * q))
    return total


def timing_efficiency(layers, p):
    late = 1.0 - p
    return 1.0 - late ** layers - layers * p * late ** (layers - 1)


def poisson(mean):
    limit = math.exp(-mean)
    product = 1.0
    count = -1
    while True:
        product *= random.randint(1, 1_000_000) / 1_000_000.0
        count += 1
        if product <= limit:
            return count


def arrival_sample():
    clusters = 1 + poisson(CLUSTER_MEAN)
    earliest = min(DRIFT_NS * random.randint(0, 1_000_000) / 1_000_000.0 for _ in range(clusters))
    return int(earliest / SAMPLE_NS) + random.randint(0, 1)


def wire_offset(slope, layer):
    value = slope * (layer - 2) + (0.5 if layer >= 2 else -0.5)
    return int(value)  # truncation toward zero, as $rtoi


def one_track(num_keys, dead_layer, noise):
    key = random.randint(0, num_keys - 1)
    slope = random.randint(0, 660) / 1000.0
    if random.randint(0, 1):
        slope *= 0.5
    n = 20
    hits = {}  # (wire group, layer) -> list of BX with a hit starting
    live = 0
    for layer in range(6):
        wire_group = key + wire_offset(slope, layer)
        if wire_group < 0 or wire_group >= num_keys or layer == dead_layer:
            continue
        if random.random() < MISSING:
            continue
        live += 1
        hits.setdefault((wire_group, layer), []).append(n + arrival_sample() // 8)
    if noise:
        for layer in range(6):
            for wire_group in range(key - 6, key + 7):
                if 0 <= wire_group < num_keys:
                    for bx in range(n - 8, n + DRIFT_DELAY + 1):
                        if random.random() < NOISE:
                            hits.setdefault((wire_group, layer), []).append(bx)

    def present(wire_group, layer, bx):
        return any(start <= bx < start + STRETCH for start in hits.get((wire_group, layer), ()))

    def count(k, bx, envelope):
        return sum(any(present(k + o, layer, bx) for o in envelope[layer]) for layer in range(6))

    keys = range(max(0, key - 5), min(num_keys, key + 6))
    candidates = {}
    for k in keys:
        previous = max(count(k, n - 1, COLLISION), count(k, n - 1, ACCEL))
        now = max(count(k, n, COLLISION), count(k, n, ACCEL))
        if now >= 2 and previous < 2:
            v = n + DRIFT_DELAY
            layers = max(count(k, v, COLLISION), count(k, v, ACCEL))
            if layers >= 4:
                candidates[k] = layers
    survivors = [k for k, layers in candidates.items()
                 if not any(j != k and abs(j - k) <= 2 and
                            (candidates[j] > layers or (candidates[j] == layers and j > k))
                            for j in candidates)]
    found = any(abs(k - key) <= 1 for k in survivors)
    return live, found


def main():
    random.seed(int(sys.argv[1]) if len(sys.argv) > 1 else 1)
    trials = int(sys.argv[2]) if len(sys.argv) > 2 else 60000
    p = early_probability()
    print(f"p_early {p:.5f}")
    for layers in (4, 5, 6):
        print(f"timing N={layers} {timing_efficiency(layers, p):.5f}")
    mix = {4: 5 * MISSING * (1 - MISSING) ** 4, 5: (1 - MISSING) ** 5}
    total = sum(mix.values())
    print(f"timing dead-layer mix {sum(mix[n] * timing_efficiency(n, p) for n in mix) / total:.5f}")
    for noise in (False, True):
        tally = {}
        for trial in range(trials):
            live, found = one_track(112, trial % 6, noise)
            entry = tally.setdefault(live, [0, 0])
            entry[0] += 1
            entry[1] += found
        good = sum(tally[n][1] for n in tally if n >= 4)
        all_tracks = sum(tally[n][0] for n in tally if n >= 4)
        for n in sorted(tally):
            print(f"mc noise={int(noise)} N={n} tracks {tally[n][0]} efficiency {tally[n][1] / tally[n][0]:.4f}")
        print(f"mc noise={int(noise)} N>=4 efficiency {good / all_tracks:.4f} of {all_tracks}")


if __name__ == "__main__":
    main()
