#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sgr_model.fft import fft, fft_masks  # noqa: E402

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


# Beat files are binary for $fread. $readmemh took 4.7 s of CPU for each
# beat file of the every-pattern list, and $fread takes about 0.5 s.
def write_beats(path, words):
    np.asarray(words, dtype=np.uint64).astype(">u8").tofile(path)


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


def every_scale_frames(rng, range_max_log2):
    """One single-chirp frame for every pattern of the used stages at each size.

    Bits above the used stages are drawn at random, and every one of them must
    come up both set and clear at each size.
    """
    frames = []
    for nlog2 in range(7, range_max_log2 + 1):
        above = 10 - nlog2
        uppers = rng.integers(0, 1 << above, 1 << nlog2)
        for bit in range(above):
            if len({(int(u) >> bit) & 1 for u in uppers}) != 2:
                raise SystemExit(f"N = {1 << nlog2}: bit {nlog2 + bit} above the used stages is constant")
        for pattern, upper in zip(rng.permutation(1 << nlog2), uppers):
            frames.append((nlog2, int(pattern) | (int(upper) << nlog2), ["fitted"]))
    return frames


def fitted_signal(rng, n, scale, channels):
    """Channels sized to the scaling pattern, so that rounding shows in every stage.

    A tone grows by two per unscaled stage and noise by the square root of two,
    and each scaled stage halves both. Channel 0 is a tone whose bin ends at 0.2
    to 0.6 of full scale, channel 1 noise whose output rms ends at 0.05 to 0.15
    of it. Channels 2 and 3 are noise and a tone of random amplitude that may clip.
    """
    nlog2 = n.bit_length() - 1
    scaled = bin(scale & (n - 1)).count("1")
    tone_gain = 2.0 ** (nlog2 - scaled)
    noise_gain = 2.0 ** (nlog2 / 2 - scaled)
    re = np.zeros((channels, n), dtype=np.int64)
    im = np.zeros((channels, n), dtype=np.int64)
    for ch in range(channels):
        kind = ch % 4
        if kind == 0:
            amplitude = rng.uniform(0.2, 0.6) * FULL_SCALE / tone_gain
            a_re, a_im = tone(rng, n, max(1.0, min(amplitude, 16000.0)))
            b_re, b_im = noise(rng, n, 2)
            re[ch], im[ch] = a_re + b_re, a_im + b_im
        elif kind == 1:
            amplitude = rng.uniform(0.05, 0.15) * FULL_SCALE * math.sqrt(3) / noise_gain
            re[ch], im[ch] = noise(rng, n, int(max(2, min(amplitude, FULL_SCALE))))
        elif kind == 2:
            re[ch], im[ch] = noise(rng, n, int(np.exp(rng.uniform(np.log(4), np.log(FULL_SCALE)))))
        else:
            a_re, a_im = tone(rng, n, float(np.exp(rng.uniform(np.log(4), np.log(20000)))))
            b_re, b_im = noise(rng, n, 100)
            re[ch] = np.clip(a_re + b_re, -FULL_SCALE - 1, FULL_SCALE)
            im[ch] = np.clip(a_im + b_im, -FULL_SCALE - 1, FULL_SCALE)
    return re, im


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


def chirp_beats(re, im):
    """A chirp's beats, pair after pair, from its (channel, sample) arrays."""
    x = pack(re, im)
    return (x[0::2] | (x[1::2] << np.uint64(32))).reshape(-1)


def write_range(out_dir, pairs, range_max_log2, frame_list):
    rng = np.random.default_rng(SEED + 1)
    channels = 2 * pairs
    if frame_list == "unscaled":
        frames = unscaled_frames(range_max_log2)
    elif frame_list == "every_scale":
        frames = every_scale_frames(rng, range_max_log2)
    else:
        frames = range_frames(rng, range_max_log2)

    # STIMULUS
    chirps = []
    for frame, (nlog2, scale, kinds) in enumerate(frames):
        for index, kind in enumerate(kinds):
            if kind == "fitted":
                re, im = fitted_signal(rng, 1 << nlog2, scale, channels)
            else:
                re, im = chirp_signal(rng, kind, 1 << nlog2, channels)
            err_in = int(rng.integers(0, 1 << 11)) & ~(1 << RANGE_OVERFLOW_BIT)
            if kind == "quiet" or (frame == 1 and index == 0):
                err_in |= 1 << RANGE_OVERFLOW_BIT
            last_chirp = index == len(kinds) - 1
            word = (nlog2 | ((frame & 1) << 4) | (int(last_chirp) << 6) | (err_in << 16) | (scale << 32)
                    | (frame << 48))
            chirps.append({"nlog2": nlog2, "scale": scale, "kind": kind, "word": word, "re": re, "im": im})

    # MODEL
    # Chirps of one size go through the model together, each with its own mask.
    # That took the every-pattern list from 11 to 7 s of CPU.
    for nlog2 in sorted({chirp["nlog2"] for chirp in chirps}):
        members = [chirp for chirp in chirps if chirp["nlog2"] == nlog2]
        batch = max(1, (1 << 16) // (channels << nlog2))
        for first in range(0, len(members), batch):
            group = members[first:first + batch]
            re = np.stack([chirp["re"] for chirp in group])
            im = np.stack([chirp["im"] for chirp in group])
            masks = np.repeat(np.array([[chirp["scale"]] for chirp in group]), channels, axis=1)
            y_re, y_im, ovf = fft_masks(re, im, nlog2, masks)
            for position, chirp in enumerate(group):
                chirp["y_re"], chirp["y_im"] = y_re[position], y_im[position]
                chirp["clipped"] = bool(np.any(ovf[position]))

    # FILES
    words, beats_in, beats_out = [], [], []
    for number, chirp in enumerate(chirps):
        if chirp["kind"] == "small" and chirp["clipped"]:
            raise SystemExit(f"chirp {number}: small noise clipped at N = {1 << chirp['nlog2']}")
        words.append(chirp["word"] | (int(chirp["clipped"]) << 5))
        beats_in.append(chirp_beats(chirp["re"], chirp["im"]))
        beats_out.append(chirp_beats(chirp["y_re"], chirp["y_im"]))
    beats_in = np.concatenate(beats_in)
    beats_out = np.concatenate(beats_out)
    write_hex(out_dir / "range_meta.hex", [len(words), len(beats_in), pairs, range_max_log2], 8)
    write_hex(out_dir / "range_chirp.hex", words, 16)
    write_beats(out_dir / "range_in.bin", beats_in)
    write_beats(out_dir / "range_out.bin", beats_out)
    overflows = sum((word >> 5) & 1 for word in words)
    print(f"range: {len(words)} chirps, {len(beats_in)} beats, {overflows} with overflow")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["lane", "range"])
    parser.add_argument("out_dir", type=pathlib.Path)
    parser.add_argument("--max-log2", type=int, default=10)
    parser.add_argument("--pairs", type=int, default=8)
    frame_lists = parser.add_mutually_exclusive_group()
    frame_lists.add_argument("--unscaled", action="store_const", dest="frames", const="unscaled",
                             help="range frames with no scaling in the stages used")
    frame_lists.add_argument("--every-scale", action="store_const", dest="frames", const="every_scale",
                             help="one range chirp for every scaling pattern at each size from 128 points")
    args = parser.parse_args()
    args.out_dir.mkdir(parents=True, exist_ok=True)
    if args.kind == "lane":
        write_lane(args.out_dir, args.max_log2)
    else:
        write_range(args.out_dir, args.pairs, args.max_log2, args.frames)


if __name__ == "__main__":
    main()
