#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np
from scipy.ndimage import gaussian_filter

SAMPLE_MAX = 1023
OBJECT_STEP = (4, 2)


def write_sequence(path, frames):
    height, width = frames[0][0].shape
    with open(path, "wb") as handle:
        handle.write(b"FBDSEQ1\n")
        handle.write((json.dumps({"width": width, "height": height, "frames": len(frames)}) + "\n").encode())
        for luma, chroma in frames:
            handle.write(np.asarray(luma, dtype="<u2").tobytes())
            handle.write(np.asarray(chroma, dtype="<u2").tobytes())


def read_sequence(path):
    with open(path, "rb") as handle:
        if handle.readline() != b"FBDSEQ1\n":
            raise ValueError(f"{path}: not a sequence file")
        header = json.loads(handle.readline())
        width, height, count = header["width"], header["height"], header["frames"]
        samples = width * height
        data = np.frombuffer(handle.read(), dtype="<u2")
    if data.size != count * 2 * samples:
        raise ValueError(f"{path}: {data.size} samples, header asks for {count * 2 * samples}")
    frames = data.reshape(count, 2, height, width).astype(np.int32)
    return [(frame[0], frame[1]) for frame in frames]


def texture(rng, height, width, blur, mean, amplitude):
    field = gaussian_filter(rng.standard_normal((height, width)), blur, mode="wrap")
    field /= field.std()
    return mean + amplitude * field


def interleave(cb, cr):
    # pair k holds Cb at x = 2k and Cr at x = 2k + 1, both sampled at pixel 2k
    chroma = np.empty_like(cb)
    chroma[:, 0::2] = cb[:, 0::2]
    chroma[:, 1::2] = cr[:, 0::2]
    return chroma


def scene(kind, rng, width, height, frames, step):
    travel_x, travel_y = abs(step[0]) * frames, abs(step[1]) * frames
    big_height, big_width = height + travel_y + 1, width + travel_x + 1
    luma = texture(rng, big_height, big_width, 1.5, 512, 110)
    cb = texture(rng, big_height, big_width, 3.0, 480, 40)
    cr = texture(rng, big_height, big_width, 3.0, 560, 40)

    if kind == "object":
        size = (min(24, height // 2), min(32, width // 4))
        object_luma = texture(rng, *size, 1.0, 620, 150)
        object_cb = texture(rng, *size, 2.0, 400, 50)
        object_cr = texture(rng, *size, 2.0, 640, 50)

    clean = []
    for n in range(frames):
        # the picture at (x, y) shows the previous frame's (x + step x, y + step y)
        if kind == "pan":
            top = (travel_y if step[1] < 0 else 0) + step[1] * n
            left = (travel_x if step[0] < 0 else 0) + step[0] * n
        else:
            top, left = 0, 0
        window = np.s_[top : top + height, left : left + width]
        frame_luma, frame_cb, frame_cr = luma[window].copy(), cb[window].copy(), cr[window].copy()

        if kind == "object":
            y0 = (height // 4 + OBJECT_STEP[1] * n) % (height - size[0])
            x0 = (width // 8 + OBJECT_STEP[0] * n) % (width - size[1])
            area = np.s_[y0 : y0 + size[0], x0 : x0 + size[1]]
            frame_luma[area], frame_cb[area], frame_cr[area] = object_luma, object_cb, object_cr

        clean.append((frame_luma, interleave(frame_cb, frame_cr)))
    return clean


def quantize(plane):
    return np.clip(np.rint(plane), 0, SAMPLE_MAX).astype(np.int32)


def default_registers():
    index = np.arange(32)
    weight = np.where(index <= 6, 56, np.rint(56 * np.clip((20 - index) / 14, 0, 1))).astype(int)
    factor = np.where(index <= 12, 64, np.rint(64 * np.clip((24 - index) / 12, 0, 1))).astype(int)
    return {
        "luma_weight": weight.tolist(),
        "chroma_weight": weight.tolist(),
        "sad_factor": factor.tolist(),
        "sad_shift": 5,
        "activity_shift": 1,
        "penalty": [0, 4, 4, 16],
    }


def main():
    parser = argparse.ArgumentParser(description="noisy test sequences for the temporal denoiser")
    parser.add_argument("--kind", choices=["static", "pan", "object"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--width", type=int, default=256)
    parser.add_argument("--height", type=int, default=64)
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--step", default="3,1", help="pan in pixels a frame, as x,y")
    parser.add_argument("--sigma", type=float, default=8.0, help="noise in codes")
    parser.add_argument("--output", required=True, help="noisy sequence")
    parser.add_argument("--clean", required=True, help="clean sequence for PSNR")
    parser.add_argument("--registers", help="also write the default register set as JSON")
    args = parser.parse_args()

    if args.width % 8 or args.height % 4 or args.width < 64 or args.height < 16:
        sys.exit("width must be a multiple of 8 from 64, height a multiple of 4 from 16")

    step = tuple(int(value) for value in args.step.split(","))
    rng = np.random.default_rng(args.seed)
    clean = scene(args.kind, rng, args.width, args.height, args.frames, step)
    noisy = []
    for luma, chroma in clean:
        noisy_luma = quantize(luma + rng.normal(0, args.sigma, luma.shape))
        noisy_chroma = quantize(chroma + rng.normal(0, args.sigma, chroma.shape))
        noisy.append((noisy_luma, noisy_chroma))
    write_sequence(args.output, noisy)
    write_sequence(args.clean, [(quantize(luma), quantize(chroma)) for luma, chroma in clean])
    if args.registers:
        with open(args.registers, "w") as handle:
            json.dump(default_registers(), handle, indent=1)
            handle.write("\n")


if __name__ == "__main__":
    main()
