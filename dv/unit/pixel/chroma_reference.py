#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import ndimage

WIDTHS = [77, 100, 1000, 33, 130, 4096]
DOWN_FILTERS = [
    (68, 44, 0, -14, 7),
    (2, 1, 0, 0, 2),
    (1, 0, 0, 0, 0),
    (127, 63, -64, 63, 3),
]
UP_FILTERS = [
    (9, -1, 4),
    (36, -4, 6),
    (1, 0, 1),
    (127, -128, 2),
]


def round_shift_saturate(total, shift):
    total = np.asarray(total, dtype=np.int64)
    if shift > 0:
        total = (total + (1 << (shift - 1))) >> shift
    return np.clip(total, -32768, 32767)


def downsample(line, taps, shift):
    c0, c1, c2, c3 = taps
    weights = np.array([c3, c2, c1, c0, c1, c2, c3], dtype=np.int64)
    total = ndimage.correlate1d(line.astype(np.int64), weights, mode="nearest")
    return round_shift_saturate(total, shift)[0::2]


def upsample(samples, inner, outer, shift, width):
    weights = np.array([outer, inner, inner, outer], dtype=np.int64)
    odd = round_shift_saturate(
        ndimage.correlate1d(samples.astype(np.int64), weights, mode="nearest", origin=-1), shift)
    planar = np.zeros(width, dtype=np.int64)
    planar[0::2] = samples[: (width + 1) // 2]
    planar[1::2] = odd[: width // 2]
    return planar


def line_values(generator, width, strong):
    if strong:
        return generator.choice([-32768, 32767, -30000, 30000], size=width)
    return generator.integers(-2048, 4096, size=width)


def write_numbers(handle, values):
    handle.write(" ".join(str(int(value)) for value in values) + "\n")


def main():
    parser = argparse.ArgumentParser(description="chroma resampling references for the pixel testbench")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    arguments = parser.parse_args()

    generator = np.random.default_rng(arguments.seed)
    with open(arguments.out, "w", encoding="utf-8") as handle:
        for index, width in enumerate(WIDTHS):
            taps = DOWN_FILTERS[index % len(DOWN_FILTERS)]
            strong = taps == DOWN_FILTERS[3]
            blue = line_values(generator, width, strong)
            red = line_values(generator, width, strong)
            handle.write(f"down {width} {' '.join(str(value) for value in taps)}\n")
            write_numbers(handle, blue)
            write_numbers(handle, red)
            write_numbers(handle, downsample(blue, taps[:4], taps[4]))
            write_numbers(handle, downsample(red, taps[:4], taps[4]))

        for index, width in enumerate(WIDTHS):
            inner, outer, shift = UP_FILTERS[index % len(UP_FILTERS)]
            strong = (inner, outer, shift) == UP_FILTERS[3]
            count = (width + 1) // 2
            blue = line_values(generator, count, strong)
            red = line_values(generator, count, strong)
            handle.write(f"up {width} {inner} {outer} {shift}\n")
            write_numbers(handle, blue)
            write_numbers(handle, red)
            write_numbers(handle, upsample(blue, inner, outer, shift, width))
            write_numbers(handle, upsample(red, inner, outer, shift, width))
    return 0


if __name__ == "__main__":
    sys.exit(main())
