#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np

from tnr_sequences import read_sequence

SAMPLE_MAX = 1023
BLOCK_WIDTH = 8
BLOCK_HEIGHT = 4
RANGE_X = 64


def read_vectors(path):
    with open(path, "rb") as handle:
        if handle.readline() != b"FBDVEC1\n":
            raise ValueError(f"{path}: not a vector file")
        header = json.loads(handle.readline())
        data = handle.read()
    wb, hb, count = header["wb"], header["hb"], header["frames"]
    frame_bytes = 2 * wb * hb + 4 * wb * hb + hb
    if len(data) != count * frame_bytes:
        raise ValueError(f"{path}: {len(data)} bytes, header asks for {count * frame_bytes}")
    frames = []
    for n in range(count):
        base = n * frame_bytes
        raw = np.frombuffer(data, dtype="<u2", count=wb * hb, offset=base).reshape(hb, wb)
        sads = np.frombuffer(data, dtype="<u4", count=wb * hb, offset=base + 2 * wb * hb).reshape(hb, wb)
        passed = np.frombuffer(data, dtype=np.uint8, count=hb, offset=base + 6 * wb * hb)
        vx = (raw & 0xFF).astype(np.int8).astype(np.int32)
        vy = (raw >> 8).astype(np.int8).astype(np.int32)
        frames.append((vx, vy, sads.astype(np.int64), passed.astype(bool)))
    return frames


def expand(block_values):
    return np.repeat(np.repeat(block_values, BLOCK_HEIGHT, axis=0), BLOCK_WIDTH, axis=1)


def neighbours(d, step):
    column = np.arange(d.shape[1]) % BLOCK_WIDTH
    left = np.where(column >= step, np.roll(d, step, axis=1), d)
    right = np.where(column + step < BLOCK_WIDTH, np.roll(d, -step, axis=1), d)
    return left, right


def blend(p, q, step, table, factor, activity_shift):
    d = q - p
    left, right = neighbours(d, step)
    activity = (np.abs(left) + 2 * np.abs(d) + np.abs(right)) >> 2
    weight = table[np.minimum(31, activity >> activity_shift)]
    k = (weight * factor + 32) >> 6
    return np.clip(p + ((k * d + 32) >> 6), 0, SAMPLE_MAX)


def compensate(reference_luma, reference_chroma, vx, vy):
    height, width = reference_luma.shape
    ys, xs = np.mgrid[0:height, 0:width]
    lines = np.clip(ys + vy, 0, height - 1)
    luma = reference_luma[lines, np.clip(xs + vx, 0, width - 1)]
    # chroma at x rounded down to even, clamped by Cb/Cr pairs
    column = xs + (vx & ~1)
    pair = np.clip(np.floor_divide(column, 2), 0, width // 2 - 1)
    chroma = reference_chroma[lines, 2 * pair + (column & 1)]
    return luma, chroma


def block_sums(values):
    height, width = values.shape
    return values.reshape(height // BLOCK_HEIGHT, BLOCK_HEIGHT, width // BLOCK_WIDTH, BLOCK_WIDTH).sum(axis=(1, 3))


def textured_blocks(clean_luma, true_x, true_y, least_deviation):
    # blocks with texture whose window at the true vector lies inside the frame, so the vector can be found
    height, width = clean_luma.shape
    rows, columns = height // BLOCK_HEIGHT, width // BLOCK_WIDTH
    blocks = clean_luma.reshape(rows, BLOCK_HEIGHT, columns, BLOCK_WIDTH).astype(np.float64)
    deviation = blocks.std(axis=(1, 3))
    x0 = np.arange(columns) * BLOCK_WIDTH + true_x
    y0 = np.arange(rows) * BLOCK_HEIGHT + true_y
    inside_x = (x0 >= 0) & (x0 + BLOCK_WIDTH <= width)
    inside_y = (y0 >= 0) & (y0 + BLOCK_HEIGHT <= height)
    return (deviation >= least_deviation) & inside_y[:, None] & inside_x[None, :]


def psnr(a, b):
    error = np.mean((a.astype(np.float64) - b.astype(np.float64)) ** 2)
    return float("inf") if error == 0 else 10 * np.log10(SAMPLE_MAX**2 / error)


def report(name, got, want, limit=5):
    wrong = np.argwhere(got != want)
    for y, x in wrong[:limit]:
        print(f"  {name} at x {x} y {y}: got {got[y, x]} want {want[y, x]}")
    return len(wrong)


def main():
    parser = argparse.ArgumentParser(description="blend and PSNR check of a temporal denoiser output")
    parser.add_argument("--input", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--registers", required=True)
    parser.add_argument("--clean", help="clean sequence, for luma PSNR")
    parser.add_argument("--range-y", type=int, default=4)
    parser.add_argument("--true-vector", help="x,y of a global motion, to report the share of blocks carrying it")
    parser.add_argument("--min-gain", type=float, help="least luma PSNR gain in dB of the last frame, needs --clean")
    parser.add_argument(
        "--min-true-share",
        type=float,
        help="least share in percent of textured blocks on the true vector in each frame from --true-from on",
    )
    parser.add_argument("--true-from", type=int, default=3, help="first frame held to --min-true-share")
    parser.add_argument(
        "--texture", type=float, default=8.0, help="least standard deviation in codes of a textured block's clean luma"
    )
    args = parser.parse_args()
    if args.min_gain is not None and not args.clean:
        sys.exit("--min-gain needs --clean")
    if args.min_true_share is not None and not (args.clean and args.true_vector):
        sys.exit("--min-true-share needs --clean and --true-vector")

    with open(args.registers) as handle:
        registers = json.load(handle)
    luma_table = np.array(registers["luma_weight"], dtype=np.int64)
    chroma_table = np.array(registers["chroma_weight"], dtype=np.int64)
    sad_table = np.array(registers["sad_factor"], dtype=np.int64)
    sad_shift = int(registers["sad_shift"])
    activity_shift = int(registers["activity_shift"])

    inputs = read_sequence(args.input)
    outputs = read_sequence(args.output)
    vectors = read_vectors(args.vectors)
    clean = read_sequence(args.clean) if args.clean else None
    if not (len(inputs) == len(outputs) == len(vectors)) or (clean is not None and len(clean) != len(inputs)):
        sys.exit("frame counts differ between the files")
    height, width = inputs[0][0].shape
    if outputs[0][0].shape != (height, width) or vectors[0][0].shape != (height // 4, width // 8):
        sys.exit("frame sizes differ between the files")

    failures = 0
    blended_blocks = 0
    gains = []
    textured_shares = []
    for n, ((p_luma, p_chroma), (out_luma, out_chroma), (vx, vy, sads, passed)) in enumerate(
        zip(inputs, outputs, vectors)
    ):
        rows = expand(np.repeat(passed[:, None], width // 8, axis=1))
        frame_failures = 0

        # passed rows carry the input and zero vectors
        frame_failures += int(np.count_nonzero(vx[passed]) + np.count_nonzero(vy[passed]))
        frame_failures += int(np.count_nonzero(sads[passed]))
        frame_failures += report("passed luma", np.where(rows, out_luma, p_luma), p_luma)
        frame_failures += report("passed chroma", np.where(rows, out_chroma, p_chroma), p_chroma)

        if not passed.all():
            if n == 0:
                sys.exit("frame 0 blended without a reference")
            if np.any(np.abs(vx) > RANGE_X) or np.any(np.abs(vy) > args.range_y):
                frame_failures += 1
                print(f"  frame {n}: vector out of range")
            reference_luma, reference_chroma = outputs[n - 1]
            q_luma, q_chroma = compensate(reference_luma, reference_chroma, expand(vx), expand(vy))

            sad = block_sums(np.abs(p_luma - q_luma))
            live = ~passed[:, None].repeat(width // 8, axis=1)
            wrong_sads = np.argwhere(live & (sad != sads))
            for r, b in wrong_sads[:5]:
                print(f"  SAD of block ({r}, {b}): got {sads[r, b]} want {sad[r, b]}")
            frame_failures += len(wrong_sads)

            factor = expand(sad_table[np.minimum(31, sad >> sad_shift)])
            want_luma = blend(p_luma, q_luma, 1, luma_table, factor, activity_shift)
            want_chroma = blend(p_chroma, q_chroma, 2, chroma_table, factor, activity_shift)
            frame_failures += report("luma", np.where(rows, want_luma, out_luma), want_luma)
            frame_failures += report("chroma", np.where(rows, want_chroma, out_chroma), want_chroma)
            blended_blocks += int(live.sum())

        line = f"frame {n}: rows passed {int(passed.sum())} of {len(passed)}, mismatches {frame_failures}"
        if args.true_vector and not passed.all():
            true_x, true_y = (int(value) for value in args.true_vector.split(","))
            on_true = (vx == true_x) & (vy == true_y)
            share = np.mean(on_true)
            line += f", true vector {100 * share:.1f}%"
            if clean is not None:
                textured = textured_blocks(clean[n][0], true_x, true_y, args.texture) & ~passed[:, None]
                if textured.any():
                    textured_share = 100 * float(np.mean(on_true[textured]))
                    line += f", {textured_share:.1f}% of {int(textured.sum())} textured blocks"
                    if n >= args.true_from:
                        textured_shares.append(textured_share)
        if clean is not None:
            before = psnr(p_luma, clean[n][0])
            after = psnr(out_luma, clean[n][0])
            gains.append(after - before)
            line += f", luma PSNR {before:.2f} dB in, {after:.2f} dB out, gain {after - before:+.2f} dB"
        print(line)
        failures += frame_failures

    print(f"tnr check: {blended_blocks} blended blocks, {failures} mismatches")

    missed = []
    if args.min_gain is not None:
        print(f"tnr target: luma PSNR gain {gains[-1]:.2f} dB in frame {len(gains) - 1}, target {args.min_gain:.2f} dB")
        if not gains[-1] >= args.min_gain:
            missed.append("PSNR gain")
    if args.min_true_share is not None:
        if len(textured_shares) != len(inputs) - args.true_from:
            sys.exit(f"the true vector share could not be measured in every frame from {args.true_from} on")
        share = min(textured_shares)
        print(f"tnr target: textured blocks on the true vector {share:.1f}% at least from frame {args.true_from}, "
              f"target {args.min_true_share:.1f}%")
        if not share >= args.min_true_share:
            missed.append("true vector share")
    for name in missed:
        print(f"tnr target missed: {name}")
    sys.exit(1 if failures or missed else 0)


if __name__ == "__main__":
    main()
