#!/usr/bin/env python3
"""Angles for the channel estimator's rotation CORDIC and their exact outputs."""
import argparse
import math
import pathlib

import numpy as np

ANGLE_W = 20
TRIG_W = 18
ITERATIONS = 18
GUARD_W = 3
XY_W = TRIG_W + GUARD_W + 1
TRIG_MAX = (1 << (TRIG_W - 1)) - 1


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cordic(angle):
    """Rotation-mode CORDIC on integers, angle in 2^-20 of a turn."""
    gain = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(ITERATIONS))
    start = round((1 << (XY_W - 3)) / gain)
    quarter = 1 << (ANGLE_W - 2)
    half = 1 << (ANGLE_W - 1)
    if angle > quarter:
        x, z = -start, angle - half
    elif angle < -quarter:
        x, z = -start, angle + half
    else:
        x, z = start, angle
    y = 0
    z = wrap(z, ANGLE_W)
    for i in range(ITERATIONS):
        step = round(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ANGLE_W))
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        x, y, z = wrap(x, XY_W), wrap(y, XY_W), wrap(z, ANGLE_W)

    def out(value):
        value = (value + (1 << (GUARD_W - 1))) >> GUARD_W
        return max(-TRIG_MAX, min(TRIG_MAX, value))

    return out(x), out(y)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Quadrant edges and their neighbours, then random angles
    edges = [0, 1, -1, 1 << 18, (1 << 18) + 1, -(1 << 18), -(1 << 18) - 1, (1 << 19) - 1, -(1 << 19),
             1 << 17, -(1 << 17), 3 << 17, -(3 << 17)]
    angles = edges + [int(a) for a in rng.integers(-(1 << 19), 1 << 19, size=args.count)]

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "rotate_vectors.txt", "w") as handle:
        handle.write(f"{len(angles)}\n")
        for angle in angles:
            cos, sin = cordic(angle)
            handle.write(f"{angle} {cos} {sin}\n")


if __name__ == "__main__":
    main()
