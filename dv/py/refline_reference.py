#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gamma_tables  # noqa: E402


def integers(text):
    return [int(item) for item in text.split(",")]


def round_shift(total, shift):
    if shift > 0:
        total = total + (1 << (shift - 1))
    return total >> shift


def gamma(x, bases, slopes, zero):
    # segment from the leading-one position and the three bits below it, slope over a 12-bit fraction
    x = np.asarray(x, dtype=np.int64)
    position = np.zeros_like(x)
    for bit in range(16):
        position[(x >> bit) > 0] = bit
    normalised = (x << (15 - position)) & 0xFFFF
    segment = 8 * position + ((normalised >> 12) & 7)
    fraction = normalised & 0xFFF
    total = bases[segment] + np.floor_divide(slopes[segment] * fraction + 2048, 4096)
    return np.where(x == 0, zero, np.clip(total, 0, 65535))


def correlate_nearest(plane, weights, axis):
    # sums stay far below 2**53, so float64 is exact
    total = ndimage.correlate1d(plane.astype(np.float64), np.asarray(weights, dtype=np.float64), axis=axis,
                                mode="nearest")
    return np.rint(total).astype(np.int64)


def expected_frames(codes, args):
    bases, slopes, zero = gamma_tables.build_all()[args.table]
    bases = np.asarray(bases, dtype=np.int64)
    slopes = np.asarray(slopes, dtype=np.int64)
    light = gamma(codes << 4, bases, slopes, zero)

    planes = []
    for c0, c1, c2, bias in args.matrix:
        total = c0 * light[..., 0] + c1 * light[..., 1] + c2 * light[..., 2] + bias
        planes.append(np.clip(round_shift(total, args.matrix_shift), args.low, args.high))
    luma, blue, red = planes

    # separable luma filter, lines and pixels past the frame replicate its edges
    kernel = args.kernel
    across = correlate_nearest(luma, kernel, axis=2)
    total = correlate_nearest(across, kernel, axis=1)
    filtered = np.clip(round_shift(total, args.filter_shift), args.low, args.high)

    # co-sited seven-tap chroma low-pass on even pixels, edge pixels replicated, signed 16-bit saturation
    c0, c1, c2, c3, chroma_shift = args.chroma
    weights = [c3, c2, c1, c0, c1, c2, c3]
    cosited = []
    for plane in (blue, red):
        total = correlate_nearest(plane, weights, axis=2)
        cosited.append(np.clip(round_shift(total, chroma_shift), -32768, 32767)[..., 0::2])

    width = codes.shape[2]
    out = np.empty(codes.shape[:2] + (2 * width,), dtype=np.int64)
    out[..., 0::2] = filtered
    chroma = np.empty(codes.shape[:3], dtype=np.int64)
    chroma[..., 0::2] = cosited[0][..., : (width + 1) // 2]
    chroma[..., 1::2] = cosited[1][..., : width // 2]
    out[..., 1::2] = chroma
    return out


def main():
    parser = argparse.ArgumentParser(description="expected 4:2:2 output of the reference line program")
    parser.add_argument("--input", required=True, help="12-bit RGB codes, little-endian 16-bit, frame-major")
    parser.add_argument("--observed", required=True, help="output stream containers, little-endian 16-bit")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--lines", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--table", type=int, default=0)
    parser.add_argument("--matrix", type=integers, action="append", required=True, help="c0,c1,c2,bias per row")
    parser.add_argument("--matrix-shift", type=int, required=True)
    parser.add_argument("--kernel", type=integers, required=True)
    parser.add_argument("--filter-shift", type=int, required=True)
    parser.add_argument("--chroma", type=integers, required=True, help="c0,c1,c2,c3,shift")
    parser.add_argument("--clamp", type=integers, required=True, help="low,high")
    args = parser.parse_args()
    args.low, args.high = args.clamp
    if len(args.matrix) != 3:
        print("refline reference: three matrix rows are needed")
        return 2

    width, lines, frames = args.width, args.lines, args.frames
    codes = np.fromfile(args.input, dtype="<u2").astype(np.int64)
    if codes.size != frames * lines * width * 3:
        print(f"refline reference: {codes.size} input codes, expected {frames * lines * width * 3}")
        return 1
    expected = expected_frames(codes.reshape(frames, lines, width, 3), args).reshape(frames * lines, 2 * width)

    per_line = -(-2 * width // 8) * 8
    observed = np.fromfile(args.observed, dtype="<u2").astype(np.int64)
    if observed.size != frames * lines * per_line:
        print(f"refline reference: {observed.size} output containers, expected {frames * lines * per_line}")
        return 1
    observed = observed.reshape(frames * lines, per_line)[:, : 2 * width]

    wrong = np.argwhere(observed != expected)
    print(f"refline reference: {expected.size} values in {frames * lines} lines, {len(wrong)} differ")
    for line, index in wrong[:8]:
        kind = "Y" if index % 2 == 0 else ("Cb" if (index // 2) % 2 == 0 else "Cr")
        print(f"  frame {line // lines} line {line % lines} pixel {index // 2} {kind}: "
              f"expected {expected[line, index]}, seen {observed[line, index]}")
    return 1 if len(wrong) else 0


if __name__ == "__main__":
    sys.exit(main())
