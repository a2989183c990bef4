#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import ndimage

import gamma_tables


def integers(text):
    return [int(item) for item in text.split(",")]


def round_shift(total, shift):
    if shift > 0:
        total = total + (1 << (shift - 1))
    return total >> shift


def main():
    parser = argparse.ArgumentParser(description="gamma, matrix, window filter and 4:2:2 chroma of the line program")
    parser.add_argument("--input", required=True, help="raw little-endian uint16 codes, frames x lines x width x 3")
    parser.add_argument("--observed", required=True, help="raw little-endian uint16 output containers")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--lines", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--matrix", type=integers, action="append", required=True, help="c0,c1,c2,bias")
    parser.add_argument("--matrix-shift", type=int, required=True)
    parser.add_argument("--kernel", type=integers, required=True)
    parser.add_argument("--filter-shift", type=int, required=True)
    parser.add_argument("--chroma", type=integers, required=True, help="c0,c1,c2,c3,shift")
    args = parser.parse_args()

    bases, slopes, zero = gamma_tables.build_all()[0]
    width, lines, frames, lanes = args.width, args.lines, args.frames, args.lanes
    codes = np.fromfile(args.input, dtype="<u2").astype(np.int64).reshape(frames, lines, width, 3)
    light = gamma_tables.evaluate(codes << 4, bases, slopes, zero)

    planes = []
    for c0, c1, c2, bias in args.matrix:
        total = c0 * light[..., 0] + c1 * light[..., 1] + c2 * light[..., 2] + bias
        planes.append(np.clip(round_shift(total, args.matrix_shift), 0, 1023))
    luma, blue, red = planes

    kernel = np.array(args.kernel, dtype=np.int64)
    taps = len(kernel)
    words = -(-width // lanes)
    padded = words * lanes
    c0, c1, c2, c3, chroma_shift = args.chroma
    chroma_weights = np.array([c3, c2, c1, c0, c1, c2, c3], dtype=np.float64)
    half = (width + 1) // 2

    # the window filter takes its rows from the incoming line and the ones before it
    expected = []
    for frame in range(frames):
        # float sums stay far below 2**53, so the correlations are exact
        across = np.rint(ndimage.correlate1d(luma[frame].astype(np.float64), kernel.astype(np.float64), axis=1,
                                             mode="nearest")).astype(np.int64)
        for line in range(lines):
            total = np.zeros(width, dtype=np.int64)
            for row in range(taps):
                total += kernel[row] * across[max(line - (taps - 1) + row, 0)]
            filtered = np.clip(round_shift(total, args.filter_shift), 0, 1023)

            cosited = []
            for plane in (blue, red):
                extended = np.full(padded, plane[frame, line, width - 1], dtype=np.int64)
                extended[:width] = plane[frame, line]
                total = np.rint(ndimage.correlate1d(extended.astype(np.float64), chroma_weights,
                                                    mode="nearest")).astype(np.int64)
                cosited.append(np.clip(round_shift(total, chroma_shift), -32768, 32767)[0::2])
            chroma = np.empty(width, dtype=np.int64)
            chroma[0::2] = cosited[0][:half]
            chroma[1::2] = cosited[1][: width // 2]
            out = np.empty(2 * width, dtype=np.int64)
            out[0::2] = filtered
            out[1::2] = chroma
            expected.append(out)
    expected = np.array(expected)

    per_line = -(-2 * width // 8) * 8
    observed = np.fromfile(args.observed, dtype="<u2").astype(np.int64)
    if observed.size != frames * lines * per_line:
        print(f"line_gamma_422 reference: {observed.size} output values, expected {frames * lines * per_line}")
        return 1
    observed = observed.reshape(frames * lines, per_line)[:, : 2 * width]
    wrong = np.argwhere(observed != expected)
    print(f"line_gamma_422 reference: {expected.size} values, {len(wrong)} differ")
    for line, index in wrong[:8]:
        kind = "Y" if index % 2 == 0 else ("Cb" if (index // 2) % 2 == 0 else "Cr")
        print(f"  line {line} pixel {index // 2} {kind}: expected {expected[line, index]}, seen {observed[line, index]}")
    return 1 if len(wrong) else 0


if __name__ == "__main__":
    sys.exit(main())
