#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sgr_model.fft import fft  # noqa: E402

FULL_SCALE = 32767
SEED = 2026


RANGE_OVERFLOW_BIT = 3  # err_flags_t


def pack(re, im):
    im = (np.asarray(im, dtype=np.int64) & 0xFFFF).astype(np.uint64)
    re = (np.asarray(re, dtype=np.int64) & 0xFFFF).astype(np.uint64)
    return (im << np.uint64(16)) | re


def write_hex(path, words, digits):
    with open(path, "w") as out:
        for word in words:
            out.write(f"{int(word):0{digits}x}\n")


# SIGNALS

def tone(rng, n, amplitude):
    k = rng.integers(0, n)
    phase = rng.uniform(0, 2 * np.pi)
    t = np.arange(n)
    re = np.round(amplitude * np.cos(2 * np.pi * k * t / n + phase))
    im = np.round(amplitude * np.sin(2 * np.pi * k * t / n + phase))
    return re.astype(np.int64), im.astype(np.int64)


def noise(rng, n, amplitude):
    re = rng.integers(-amplitude, amplitude + 1, n)
    im = rng.integers(-amplitude, amplitude + 1, n)
    return re.astype(np.int64), im.astype(np.int64)


def full_scale(rng, n):
    re = np.where(rng.integers(0, 2, n) == 1, FULL_SCALE, -FULL_SCALE - 1)
    im = np.where(rng.integers(0, 2, n) == 1, FULL_SCALE, -FULL_SCALE - 1)
    return re.astype(np.int64), im.astype(np.int64)


def impulse(n, position, amplitude):
    re = np.zeros(n, dtype=np.int64)
    im = np.zeros(n, dtype=np.int64)
    re[position] = amplitude
    im[position] = -amplitude
    return re, im


# LANE VECTORS

def lane_cases(rng, nlog2):
    n = 1 << nlog2
    every = (1 << nlog2) - 1
    cases = [
        (tone(rng, n, 12000), every),
        (noise(rng, n, FULL_SCALE), every),
        (noise(rng, n, 3000), int(rng.integers(0, 1 << nlog2))),
        (full_scale(rng, n), 0),
        (impulse(n, int(rng.integers(0, n)), 20000), 0),
        (tone(rng, n, 200), 0),
    ]
    return cases


def write_lane(out_dir, max_log2):
    rng = np.random.default_rng(SEED)
    order = [10, 4, 7, 3, 9, 5, 8, 6, 10, 8, 3, 10]
    order = [n for n in order if n <= max_log2]
    config, inputs, outputs = [], [], []
    for nlog2 in order:
        for (re, im), scale in lane_cases(rng, nlog2):
            y_re, y_im, ovf = fft(re, im, nlog2, scale)
            config.append(nlog2 | (scale << 4) | (int(ovf) << 20))
            inputs.append(pack(re, im))
            outputs.append(pack(y_re, y_im))
    inputs = np.concatenate(inputs)
    outputs = np.concatenate(outputs)
    write_hex(out_dir / "lane_meta.hex", [len(config), len(inputs)], 8)
    write_hex(out_dir / "lane_cfg.hex", config, 8)
    write_hex(out_dir / "lane_in.hex", inputs, 8)
    write_hex(out_dir / "lane_out.hex", outputs, 8)
    overflows = sum((c >> 20) & 1 for c in config)
    print(f"lane: {len(config)} transforms, {len(inputs)} samples, {overflows} with overflow")


# RANGE FFT VECTORS

def range_frames(rng, range_max_log2):
    """(n_log2, range_scale, chirp kinds) per frame, slots alternating."""
    frames = [
        (9, 0x3FF, ["tone", "noise", "tone"]),
        (10, int(rng.integers(0, 1 << 10)), ["noise", "tone"]),
        (7, 0x000, ["quiet", "saturate", "saturate_first"]),
        (8, 0x0F5, ["tone", "noise"]),
        (7, 0x07F, ["noise", "tone"]),
        (10, 0x3FF, ["full", "tone"]),
        (9, 0x3FF, ["tone"] * 16),
    ]
    return [f for f in frames if f[0] <= range_max_log2]


def unscaled_frames(range_max_log2):
    """Frames with no scaling bit in the stages used, set bits above them only."""
    frames = [
        (8, 0x300, ["small", "quiet", "tone"]),
        (9, 0x200, ["small", "tone", "quiet"]),
        (10, 0x000, ["small", "tone", "small"]),
    ]
    return [f for f in frames if f[0] <= range_max_log2]


def chirp_signal(rng, kind, n, channels):
    re = np.zeros((channels, n), dtype=np.int64)
    im = np.zeros((channels, n), dtype=np.int64)
    for ch in range(channels):
        if kind == "tone":
            a_re, a_im = tone(rng, n, int(rng.integers(1000, 16000)))
            b_re, b_im = noise(rng, n, 200)
            re[ch], im[ch] = a_re + b_re, a_im + b_im
        elif kind == "noise":
            re[ch], im[ch] = noise(rng, n, 8000)
        elif kind == "quiet":
            re[ch], im[ch] = noise(rng, n, 40)
        elif kind == "small":
            # 20 * sqrt(2) * 1024 stays below full scale, so no stage can clip
            re[ch], im[ch] = noise(rng, n, 20)
        elif kind == "full":
            re[ch], im[ch] = full_scale(rng, n)
        elif kind == "saturate":
            # One channel alone saturates, so the flag must reach the whole chirp.
            re[ch], im[ch] = full_scale(rng, n) if ch == channels - 1 else noise(rng, n, 40)
        elif kind == "saturate_first":
            # Only the first pair clips, so the flag has to be held over the later pairs.
            re[ch], im[ch] = full_scale(rng, n) if ch == 0 else noise(rng, n, 40)
    return re, im


def write_range(out_dir, pairs, range_max_log2, unscaled):
    rng = np.random.default_rng(SEED + 1)
    channels = 2 * pairs
    chirps, beats_in, beats_out = [], [], []
    frames = unscaled_frames(range_max_log2) if unscaled else range_frames(rng, range_max_log2)
    for frame, (nlog2, scale, kinds) in enumerate(frames):
        for index, kind in enumerate(kinds):
            re, im = chirp_signal(rng, kind, 1 << nlog2, channels)
            y_re, y_im, ovf = fft(re, im, nlog2, scale)
            if kind == "small" and np.any(ovf):
                raise SystemExit(f"chirp {len(chirps)}: small noise clipped at N = {1 << nlog2}")
            err_in = int(rng.integers(0, 1 << 11)) & ~(1 << RANGE_OVERFLOW_BIT)
            if kind == "quiet" or (frame == 1 and index == 0):
                err_in |= 1 << RANGE_OVERFLOW_BIT
            last_chirp = index == len(kinds) - 1
            chirps.append(nlog2 | ((frame & 1) << 4) | (int(np.any(ovf)) << 5) | (int(last_chirp) << 6)
                          | (err_in << 16) | (scale << 32) | (frame << 48))
            x = pack(re, im)
            y = pack(y_re, y_im)
            for pair in range(pairs):
                beats_in.append(x[2 * pair] | (x[2 * pair + 1] << np.uint64(32)))
                beats_out.append(y[2 * pair] | (y[2 * pair + 1] << np.uint64(32)))
    beats_in = np.concatenate(beats_in)
    beats_out = np.concatenate(beats_out)
    write_hex(out_dir / "range_meta.hex", [len(chirps), len(beats_in), pairs, range_max_log2], 8)
    write_hex(out_dir / "range_chirp.hex", chirps, 16)
    write_hex(out_dir / "range_in.hex", beats_in, 16)
    write_hex(out_dir / "range_out.hex", beats_out, 16)
    overflows = sum((c >> 5) & 1 for c in chirps)
    print(f"range: {len(chirps)} chirps, {len(beats_in)} beats, {overflows} with overflow")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["lane", "range"])
    parser.add_argument("out_dir", type=pathlib.Path)
    parser.add_argument("--max-log2", type=int, default=10)
    parser.add_argument("--pairs", type=int, default=8)
    parser.add_argument("--unscaled", action="store_true", help="range frames with no scaling in the stages used")
    args = parser.parse_args()
    args.out_dir.mkdir(parents=True, exist_ok=True)
    if args.kind == "lane":
        write_lane(args.out_dir, args.max_log2)
    else:
        write_range(args.out_dir, args.pairs, args.max_log2, args.unscaled)


if __name__ == "__main__":
    main()
