#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import ndimage


def integers(text):
    return [int(item) for item in text.split(",")]


def round_shift_clamp(total, shift, low, high):
    if shift > 0:
        total = (total + (1 << (shift - 1))) >> shift
    return np.clip(total, low, high)


def colour_matrix(rgb, coefficients, bias, shift, low, high):
    red, green, blue = (rgb[..., k] for k in range(3))
    total = coefficients[0] * red + coefficients[1] * green + coefficients[2] * blue + bias
    return round_shift_clamp(total, shift, low, high)


def window_filter(luma, kernel, shift, low, high, halo):
    # output line y covers input lines y - m .. y + m clamped to the frame, for y from -halo to lines - 1
    lines, width = luma.shape
    taps = len(kernel)
    margin = taps // 2
    weights = np.outer(kernel, kernel)
    padded = np.pad(luma, ((halo + margin, margin), (margin, margin)), mode="edge")
    total = np.zeros((lines + halo, width), dtype=np.int64)
    for row in range(taps):
        for column in range(taps):
            total += weights[row, column] * padded[row : row + lines + halo, column : column + width]
    explicit = round_shift_clamp(total, shift, low, high)

    # independent check of the frame lines with scipy; sums stay far below 2**53, so float64 is exact
    correlated = ndimage.correlate(luma.astype(np.float64), weights.astype(np.float64), mode="nearest")
    from_scipy = round_shift_clamp(np.rint(correlated).astype(np.int64), shift, low, high)
    if not np.array_equal(from_scipy, explicit[halo:]):
        raise SystemExit("line reference: scipy and explicit filter disagree")
    return explicit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--input", required=True, help="raw little-endian uint16, lines x width x 3")
    parser.add_argument("--observed", required=True, help="raw little-endian uint16, output lines x padded width")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--lines", type=int, required=True)
    parser.add_argument("--frames", type=int, default=1)
    parser.add_argument("--halo", type=int, required=True)
    parser.add_argument("--padded-width", type=int, required=True)
    parser.add_argument("--matrix", type=integers, required=True, help="c0,c1,c2 of the luma row")
    parser.add_argument("--matrix-bias", type=int, required=True)
    parser.add_argument("--matrix-shift", type=int, required=True)
    parser.add_argument("--kernel", type=integers, required=True)
    parser.add_argument("--filter-shift", type=int, required=True)
    parser.add_argument("--clamp", type=integers, default=[0, 4095])
    args = parser.parse_args()

    rgb = np.fromfile(args.input, dtype="<u2").astype(np.int64)
    rgb = rgb.reshape(args.frames, args.lines, args.width, 3)
    observed = np.fromfile(args.observed, dtype="<u2").astype(np.int64)
    output_lines = args.frames * (args.lines + args.halo)
    if observed.size != output_lines * args.padded_width:
        print(f"line reference: {observed.size} output pixels, expected {output_lines * args.padded_width}")
        return 1
    observed = observed.reshape(output_lines, args.padded_width)[:, : args.width]

    low, high = args.clamp
    expected = []
    for frame in rgb:
        luma = colour_matrix(frame, args.matrix, args.matrix_bias, args.matrix_shift, low, high)
        expected.append(window_filter(luma, args.kernel, args.filter_shift, low, high, args.halo))
    expected = np.concatenate(expected)

    wrong = np.argwhere(observed != expected)
    print(
        f"line reference: {args.frames} frames of {args.width} x {args.lines}, {expected.size} pixels compared, "
        f"{len(wrong)} differ"
    )
    if len(wrong):
        line, pixel = wrong[0]
        frame, line = divmod(int(line), args.lines + args.halo)
        print(
            f"  first difference in frame {frame} at output line {line - args.halo} pixel {pixel}: "
            f"expected {expected[wrong[0][0], pixel]}, seen {observed[wrong[0][0], pixel]}"
        )
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
