#!/usr/bin/env python3
"""Writes Doppler engine test vectors, expected values from sgr_model."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sgr_model.bfp import CHANNELS, decode_row, encode_row  # noqa: E402
from sgr_model.params import Profile, hann_window  # noqa: E402
from sgr_model.stages import doppler, power_map  # noqa: E402

LOOPS_MAX = 256
NUM_TX = 12
BEAT_BYTES = 32
CUBE_BASE = (0x10000000, 0x30000000)
POWER_BASE = (0x50000000, 0x58000000)
SLOT_STRIDE = 0x01000000  # later frames of a slot move up, so stale data is caught


def frame_spec(text):
    """n_log2,l_log2,doppler_scale,power_shift,dwin_bank,amplitude[,tdm_step]"""
    fields = [int(f, 0) for f in text.split(",")]
    if len(fields) not in (6, 7):
        raise argparse.ArgumentTypeError(f"frame needs 6 or 7 fields: {text}")
    return fields


def window_tables(rng, frames, rectangular):
    """Bank 0 is a Hann window for the first frame that uses it, or a gain of
    one throughout, bank 1 is random and goes above a gain of one, so the
    window can clip."""
    bank0 = np.full(LOOPS_MAX, 32768, dtype=np.int64)
    hann_loops = [1 << f[1] for f in frames if f[4] == 0]
    if hann_loops and not rectangular:
        bank0[:hann_loops[0]] = hann_window(hann_loops[0])
    bank1 = rng.integers(0, 65536, LOOPS_MAX)
    return bank0, bank1


def samples(rng, n, loops, vch, amplitude):
    """Noise plus a few moving targets, each channel with its own phase."""
    shape = (n, loops, vch)
    re = rng.normal(0.0, amplitude / 4, shape)
    im = rng.normal(0.0, amplitude / 4, shape)
    loop = np.arange(loops)[None, :, None]
    for _ in range(3):
        r = rng.integers(0, n)
        velocity = rng.uniform(-0.5, 0.5)
        phase = rng.uniform(0, 2 * np.pi, vch)[None, None, :]
        arg = 2 * np.pi * velocity * loop + phase
        re[r] += amplitude / 2 * np.cos(arg[0])
        im[r] += amplitude / 2 * np.sin(arg[0])
    re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(im), -32768, 32767).astype(np.int64)
    return re, im


def tone(n, loops, vch, amplitude, bin_index):
    """One noise-free tone in Doppler bin bin_index at 45 degrees, every channel."""
    loop = np.arange(loops)[None, :, None]
    arg = 2 * np.pi * bin_index * loop / loops + np.pi / 4
    re = np.broadcast_to(np.round(amplitude * np.cos(arg)), (n, loops, vch))
    im = np.broadcast_to(np.round(amplitude * np.sin(arg)), (n, loops, vch))
    return re.astype(np.int64), im.astype(np.int64)


def band_tones(rng, n, loops, rx, bands, amplitude):
    """One tone in every band at the same fold cell of each range bin, random
    phase per channel and band, so every folded cell of a row sums M strong
    bins."""
    fold = loops // bands
    loop = np.arange(loops)[None, :, None]
    re = np.zeros((n, loops, rx))
    im = np.zeros((n, loops, rx))
    for r in range(n):
        cell = int(rng.integers(0, fold))
        for band in range(bands):
            phase = rng.uniform(0, 2 * np.pi, rx)[None, None, :]
            arg = 2 * np.pi * (band * fold + cell) * loop / loops + phase
            re[r] += amplitude / bands * np.cos(arg[0])
            im[r] += amplitude / bands * np.sin(arg[0])
    re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(im), -32768, 32767).astype(np.int64)
    return re, im


def beats(re, im):
    """Cube samples to 256-bit beat values, sample order as in DRAM."""
    words = ((np.asarray(im, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(re, dtype=np.int64) & 0xFFFF)
    words = words.reshape(-1, 8)
    out = []
    for row in words:
        value = 0
        for k, w in enumerate(row):
            value |= int(w) << (32 * k)
        out.append(value)
    return out


def power_beats(power):
    cells = np.asarray(power, dtype=np.int64).reshape(-1, 8)
    out = []
    for row in cells:
        value = 0
        for k, w in enumerate(row):
            value |= int(w) << (32 * k)
        out.append(value)
    return out


def compressed_beats(re, im):
    """Cube samples to block words, one per 16 samples in memory order, and the clip count."""
    n = re.shape[0]
    out = []
    clips = 0
    for r in range(n):
        words, row_clips = encode_row(re[r].reshape(-1), im[r].reshape(-1))
        out.extend(words)
        clips += row_clips
    return out, clips


def decoded(words, shape):
    """Block words back to samples, and whether an exponent was out of range."""
    re, im, error = decode_row(words)
    return re.reshape(shape), im.reshape(shape), error


def plant_exponent(rng, words, exponent):
    """Give one random block of the cube this exponent, keeping its mantissas."""
    k = int(rng.integers(0, len(words)))
    words[k] = (words[k] & ~0xF) | exponent
    return k


def frame_list(text):
    return [int(f) for f in text.split(",")] if text else []


def ddm_list(text):
    """frame:ddm_bands pairs, comma separated"""
    pairs = {}
    for item in text.split(","):
        frame, _, bands = item.partition(":")
        pairs[int(frame)] = int(bands)
    return pairs


def write_region(out, base, values):
    for k, value in enumerate(values):
        out.write(f"{(base // BEAT_BYTES) + k:x} {value:064x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--vch", type=int, default=192)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frame", type=frame_spec, action="append", required=True,
                        help="n_log2,l_log2,doppler_scale,power_shift,dwin_bank,amplitude"
                             "[,tdm_step], the last field turning TDM-MIMO correction on")
    parser.add_argument("--tone", type=int,
                        help="a single tone in this Doppler bin instead of targets and noise, "
                             "with a rectangular window in bank 0")
    parser.add_argument("--correction-clips", action="store_true",
                        help="fail unless the TDM-MIMO correction clips and the transform does not")
    parser.add_argument("--compressed", type=frame_list, default=[],
                        help="numbers of the frames whose cube is in block floating point")
    parser.add_argument("--bad-exponent", type=frame_list, default=[],
                        help="compressed frames that get one input block with exponent 12")
    parser.add_argument("--encoder-clips", type=frame_list, default=[],
                        help="compressed frames that must clip in the write-back encoder")
    parser.add_argument("--ddm", type=ddm_list, default={},
                        help="Doppler-division frames as frame:ddm_bands, their cube NUM_RX "
                             "channels per chirp")
    parser.add_argument("--band-tones", action="store_true",
                        help="DDM frames get a tone in every band at one fold cell instead of "
                             "targets and noise, with a rectangular window in bank 0")
    parser.add_argument("--saturated", type=frame_list, default=[],
                        help="frames whose power map must reach 2^32 - 1")
    args = parser.parse_args()
    if args.vch % CHANNELS:
        sys.exit(f"{args.vch} channels are not a whole number of blocks")
    if not set(args.bad_exponent) <= set(args.compressed):
        sys.exit("an exponent can only be planted in a compressed frame")

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    rx = args.vch // NUM_TX
    for number, bands in args.ddm.items():
        spec = args.frame[number]
        if spec[0] < 3 or spec[1] - bands < 3 or len(spec) == 7:
            sys.exit(f"frame {number}: a DDM frame needs N >= 8, F >= 8 and no TDM correction")
    tables = window_tables(rng, args.frame, args.tone is not None or args.band_tones)
    slot_frames = [0, 0]

    with open(args.out / "frames.txt", "w") as frames, \
         open(args.out / "mem_in.txt", "w") as mem_in, \
         open(args.out / "mem_exp.txt", "w") as mem_exp:
        for number, spec in enumerate(args.frame):
            n_log2, l_log2, scale, shift, bank, amplitude = spec[:6]
            tdm_en = int(len(spec) == 7)
            tdm_step = spec[6] if tdm_en else 0
            slot = number % 2
            n, loops = 1 << n_log2, 1 << l_log2
            cube_base = CUBE_BASE[slot] + slot_frames[slot] * SLOT_STRIDE
            power_base = POWER_BASE[slot] + slot_frames[slot] * SLOT_STRIDE
            slot_frames[slot] += 1

            ddm = number in args.ddm
            bands = 1 << args.ddm[number] if ddm else None
            channels = rx if ddm else args.vch
            if ddm and args.band_tones:
                re, im = band_tones(rng, n, loops, channels, bands, amplitude)
            elif args.tone is None:
                re, im = samples(rng, n, loops, channels, amplitude)
            else:
                re, im = tone(n, loops, channels, amplitude, args.tone)
            compress = int(number in args.compressed)
            format_error = False
            if compress:
                cube_in, _ = compressed_beats(re, im)
                if number in args.bad_exponent:
                    block = plant_exponent(rng, cube_in, 12)
                    print(f"frame {number}: block {block} has exponent 12")
                re, im, format_error = decoded(cube_in, re.shape)
            else:
                cube_in = beats(re, im)
            dop_re, dop_im, overflow = doppler(re, im, l_log2, scale, tables[bank], bands)
            clipped = False
            if tdm_en:
                from sgr_model.stages import tdm_correct
                profile = Profile(l_log2=l_log2, tdm_en=1, tdm_step=tdm_step)
                dop_re, dop_im, clipped = tdm_correct(dop_re, dop_im, profile, NUM_TX,
                                                      args.vch // NUM_TX)
                if args.correction_clips and (overflow or not clipped):
                    sys.exit(f"frame {number}: transform clip {overflow}, correction clip {clipped}")
                overflow = overflow or clipped
            power = power_map(dop_re, dop_im, shift, bands)
            if number in args.saturated and not np.any(power == 0xFFFFFFFF):
                sys.exit(f"frame {number}: no power cell saturates")
            if compress:
                cube_out, clips = compressed_beats(dop_re, dop_im)
                if number in args.encoder_clips and not clips:
                    sys.exit(f"frame {number}: the encoder does not clip")
                if clips:
                    print(f"frame {number}: {clips} encoder clips")
                overflow = overflow or clips != 0
            else:
                cube_out = beats(dop_re, dop_im)

            frames.write(f"{number} {slot} {n_log2} {l_log2} {scale} {shift} {bank} "
                         f"{cube_base:x} {power_base:x} {int(overflow)} {tdm_en} {tdm_step} "
                         f"{compress} {int(format_error)} {int(ddm)} "
                         f"{args.ddm.get(number, 0)}\n")
            write_region(mem_in, cube_base, cube_in)
            write_region(mem_exp, cube_base, cube_out)
            write_region(mem_exp, power_base, power_beats(power))
            print(f"frame {number}: slot {slot} N {n} L {loops} scale {scale:#x} shift {shift} "
                  f"bank {bank} tdm {tdm_en} step {tdm_step} overflow {overflow} "
                  f"compressed {compress} format error {format_error} "
                  f"ddm {int(ddm)} bands {bands} power max {int(np.max(power)):#x}")

    with open(args.out / "dwin.txt", "w") as out:
        for table in tables:
            for value in table:
                out.write(f"{int(value):04x}\n")


if __name__ == "__main__":
    main()
