#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import ndimage

import gamma_tables


def curve(arguments):
    codes = np.arange(4096, dtype=np.int64)
    rows = [gamma_tables.target(gamma_tables.CURVES[name], codes << 4) / 8.0 for name in gamma_tables.TABLE_CURVES]
    np.savetxt(arguments.output, np.array(rows), fmt="%.9f")


def saturate(values):
    return np.clip(values, -32768, 32767)


def round_shift(total, shift):
    if shift > 0:
        total = total + (1 << (shift - 1))
    return total >> shift


def down(line, width, padded, taps, shift):
    extended = np.full(padded, line[width - 1], dtype=np.int64)
    extended[:width] = line[:width]
    weights = np.array([taps[3], taps[2], taps[1], taps[0], taps[1], taps[2], taps[3]], dtype=np.float64)
    # integer sums far below 2**53, so the float correlation is exact
    total = np.rint(ndimage.correlate1d(extended.astype(np.float64), weights, mode="nearest")).astype(np.int64)
    return saturate(round_shift(total, shift))[0::2]


def up(samples, width, padded, u0, u1, shift):
    count = (width + 1) // 2

    def sample(q):
        return samples[np.clip(q, 0, count - 1)]

    p = np.arange(padded, dtype=np.int64)
    q = (p - 1) // 2
    odd = saturate(round_shift(u0 * (sample(q) + sample(q + 1)) + u1 * (sample(q - 1) + sample(q + 2)), shift))
    return np.where(p % 2 == 0, sample(p // 2), odd)


def chroma(arguments):
    lanes = arguments.lanes
    half = lanes // 2
    data = np.fromfile(arguments.input, dtype="<i2").astype(np.int64)
    vectors = []
    offset = 0
    for text in arguments.line:
        width, c0, c1, c2, c3, down_shift, u0, u1, up_shift = (int(item) for item in text.split(","))
        cb = data[offset : offset + width]
        cr = data[offset + width : offset + 2 * width]
        offset += 2 * width
        words = -(-width // lanes)
        padded = words * lanes
        down_cb = down(cb, width, padded, (c0, c1, c2, c3), down_shift)
        down_cr = down(cr, width, padded, (c0, c1, c2, c3), down_shift)
        interleaved = np.empty(padded, dtype=np.int64)
        interleaved[0::2] = down_cb
        interleaved[1::2] = down_cr
        up_cb = up(down_cb, width, padded, u0, u1, up_shift)
        up_cr = up(down_cr, width, padded, u0, u1, up_shift)

        # push order of the program: D(k-1) for k = 1..N, then Cb, Cr, packlo, packhi, unpacky, unpackc of word k-2
        for k in range(1, words + 2):
            if k <= words:
                vectors.append(interleaved[(k - 1) * lanes : k * lanes])
            if k >= 2:
                w = k - 2
                ucb = up_cb[w * lanes : (w + 1) * lanes]
                ucr = up_cr[w * lanes : (w + 1) * lanes]
                low = np.empty(lanes, dtype=np.int64)
                high = np.empty(lanes, dtype=np.int64)
                low[0::2], low[1::2] = ucb[:half], ucr[:half]
                high[0::2], high[1::2] = ucb[half:], ucr[half:]
                vectors.extend([ucb, ucr, low, high, ucb, ucr])
    np.concatenate(vectors).astype("<i2").tofile(arguments.output)


def main():
    parser = argparse.ArgumentParser(description="NumPy gamma curves and SciPy chroma filters for the pixel tests")
    commands = parser.add_subparsers(dest="command", required=True)
    curve_parser = commands.add_parser("curve", help="double-precision curve of every 12-bit code, 12-bit units")
    curve_parser.add_argument("--output", required=True)
    chroma_parser = commands.add_parser("chroma", help="expected output vectors of the chroma program")
    chroma_parser.add_argument("--lanes", type=int, required=True)
    chroma_parser.add_argument("--input", required=True, help="raw little-endian int16, Cb then Cr of each line")
    chroma_parser.add_argument("--output", required=True)
    chroma_parser.add_argument("--line", action="append", required=True,
                               help="width,c0,c1,c2,c3,down shift,u0,u1,up shift")
    arguments = parser.parse_args()
    if arguments.command == "curve":
        curve(arguments)
    else:
        chroma(arguments)
    return 0


if __name__ == "__main__":
    sys.exit(main())
