#!/usr/bin/env python3
import argparse
import sys

import numpy as np

SEGMENTS = 128
FRACTION_BITS = 12
OUTPUT_SCALE = 8 * 4095
INPUT_FULL_SCALE = 4095 << 4
BASE_SEARCH = 2
SLOPE_SEARCH = 3


def bt709_oetf(linear):
    linear = np.asarray(linear, dtype=np.float64)
    return np.where(linear < 0.018, 4.5 * linear, 1.099 * np.power(linear, 0.45) - 0.099)


def power_curve(exponent):
    def curve(linear):
        return np.power(np.asarray(linear, dtype=np.float64), exponent)

    return curve


def linear_curve(linear):
    return np.asarray(linear, dtype=np.float64)


CURVES = {
    "bt709": bt709_oetf,
    "power_2.4": power_curve(1.0 / 2.4),
    "power_2.2": power_curve(1.0 / 2.2),
    "linear": linear_curve,
}
TABLE_CURVES = ["bt709", "power_2.4", "power_2.2", "linear"]


def target(curve, x):
    # 12.3 fixed point of the curve at a 16-bit input, 12-bit code n sitting at x = n << 4
    linear = np.minimum(np.asarray(x, dtype=np.float64) / INPUT_FULL_SCALE, 1.0)
    return OUTPUT_SCALE * curve(linear)


def evaluate(x, bases, slopes, zero):
    # the gamma formula of the reference manual, on unsigned 16-bit inputs
    x = np.asarray(x, dtype=np.int64)
    position = np.zeros_like(x)
    nonzero = x > 0
    position[nonzero] = np.floor(np.log2(x[nonzero])).astype(np.int64)
    normalised = (x << (15 - position)) & 0xFFFF
    segment = 8 * position + ((normalised >> 12) & 7)
    fraction = normalised & 0xFFF
    base = np.asarray(bases, dtype=np.int64)[segment]
    slope = np.asarray(slopes, dtype=np.int64)[segment]
    total = base + ((slope * fraction + 2048) >> 12)
    return np.where(nonzero, np.clip(total, 0, 65535), zero)


def segment_inputs(segment):
    # 16-bit inputs of a segment, or an empty range where the index is never formed
    position, leading = divmod(segment, 8)
    if position >= 3:
        start = (8 + leading) << (position - 3)
        return np.arange(start, start + (1 << (position - 3)), dtype=np.int64)
    shift = 3 - position
    if leading & ((1 << shift) - 1):
        return np.zeros(0, dtype=np.int64)
    return np.array([(8 + leading) >> shift], dtype=np.int64)


def fit_segment(curve, segment):
    inputs = segment_inputs(segment)
    if inputs.size == 0:
        position, leading = divmod(segment, 8)
        return int(np.rint(target(curve, (8 + leading) >> (3 - position)))), 0
    inputs = inputs[inputs <= INPUT_FULL_SCALE] if inputs[0] <= INPUT_FULL_SCALE else inputs[:1]
    values = target(curve, inputs)
    span = 1 << max(segment // 8 - 3, 0)
    offset = (inputs - inputs[0]).astype(np.float64)
    if inputs.size == 1:
        return int(np.rint(values[0])), 0

    # minimax line through the chord, then a small search on the quantised pair
    slope = (values[-1] - values[0]) / offset[-1] * span
    residual = values - slope * offset / span
    base = 0.5 * (residual.max() + residual.min())
    best = None
    for base_try in range(int(np.rint(base)) - BASE_SEARCH, int(np.rint(base)) + BASE_SEARCH + 1):
        for slope_try in range(int(np.rint(slope)) - SLOPE_SEARCH, int(np.rint(slope)) + SLOPE_SEARCH + 1):
            if not (0 <= base_try <= 65535 and -32768 <= slope_try <= 32767):
                continue
            fraction = (inputs - inputs[0]) << (FRACTION_BITS - segment_bits(segment))
            output = base_try + ((slope_try * fraction + 2048) >> 12)
            error = np.max(np.abs(output - values))
            if best is None or error < best[0]:
                best = (error, base_try, slope_try)
    return best[1], best[2]


def segment_bits(segment):
    return max(segment // 8 - 3, 0)


def build_table(curve):
    bases = np.zeros(SEGMENTS, dtype=np.int64)
    slopes = np.zeros(SEGMENTS, dtype=np.int64)
    for segment in range(SEGMENTS):
        bases[segment], slopes[segment] = fit_segment(curve, segment)
    zero = int(np.rint(target(curve, 0)))
    return bases, slopes, zero


def build_all():
    return [build_table(CURVES[name]) for name in TABLE_CURVES]


def write_tables(path, tables):
    with open(path, "w", encoding="utf-8") as handle:
        for index, (bases, slopes, zero) in enumerate(tables):
            handle.write(f"table {index} {TABLE_CURVES[index]} zero {zero}\n")
            for segment in range(SEGMENTS):
                handle.write(f"{segment} {bases[segment]} {slopes[segment]}\n")


def write_expected(path, tables):
    # every 12-bit code placed at the top of the 16-bit input, evaluated by the formula
    codes = np.arange(4096, dtype=np.int64)
    with open(path, "w", encoding="utf-8") as handle:
        for index, (bases, slopes, zero) in enumerate(tables):
            outputs = evaluate(codes << 4, bases, slopes, zero)
            handle.write(f"table {index}\n")
            handle.write(" ".join(str(int(value)) for value in outputs) + "\n")


def main():
    parser = argparse.ArgumentParser(description="fit the reference gamma tables")
    parser.add_argument("--tables", required=True, help="output table file")
    parser.add_argument("--expected", help="output of the formula for every 12-bit code")
    arguments = parser.parse_args()
    tables = build_all()
    write_tables(arguments.tables, tables)
    if arguments.expected:
        write_expected(arguments.expected, tables)
    return 0


if __name__ == "__main__":
    sys.exit(main())
