#!/usr/bin/env python3
"""Expected cathode efficiency from the chamber model's law, by exact enumeration of layer states."""

import argparse
import itertools

KEY_LAYER = 2
LAYERS = 6


def layer_states(present, on_time, neighbour):
    # None is a missing layer, otherwise (on time, half-strip offset from the track)
    states = [(None, 1.0 - present)]
    for on in (1, 0):
        for offset, weight in ((0, 1.0 - neighbour), (1, neighbour / 2), (-1, neighbour / 2)):
            states.append(((on, offset), present * (on_time if on else 1.0 - on_time) * weight))
    return states


def found(layers, pretrig, valid):
    # some key within one half-strip pre-triggers in the track's BX and validates
    for key in (-1, 0, 1):
        count = on_count = 0
        for layer, state in layers.items():
            if state is None:
                continue
            on, offset = state
            relative = offset - key
            inside = relative == 0 if layer == KEY_LAYER else abs(relative) <= 1
            if inside:
                count += 1
                on_count += on
        if on_count >= pretrig and count >= valid:
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--present", type=float, default=0.98)
    parser.add_argument("--on-time", type=float, default=0.95)
    parser.add_argument("--neighbour", type=float, default=0.10)
    parser.add_argument("--pretrig", type=int, default=3)
    parser.add_argument("--valid", type=int, default=4)
    options = parser.parse_args()

    states = layer_states(options.present, options.on_time, options.neighbour)
    total = hits = timing = 0.0
    for dead in range(LAYERS):
        live = [layer for layer in range(LAYERS) if layer != dead]
        for combination in itertools.product(states, repeat=len(live)):
            weight = 1.0 / LAYERS
            for _, probability in combination:
                weight *= probability
            layers = {layer: state for layer, (state, _) in zip(live, combination)}
            present = [state for state in layers.values() if state is not None]
            if len(present) < options.valid:
                continue
            total += weight
            if found(layers, options.pretrig, options.valid):
                hits += weight
            if sum(on for on, _ in present) >= options.pretrig:
                timing += weight
    print(f"tracks with {options.valid} or more layers: {total:.5f}")
    print(f"arrival time only: {timing / total:.5f}")
    print(f"expected efficiency: {hits / total:.5f}")


if __name__ == "__main__":
    main()
