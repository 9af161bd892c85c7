#!/usr/bin/env python3
"""Writes angle engine stimulus and expected records, expected values from sgr_model."""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sgr_model import bfp, stages  # noqa: E402
from sgr_model.params import MIMO_DDM, MIMO_TDM, NUM_TX, Build, Profile  # noqa: E402

BEAT_BYTES = 32
CUBE_BASE = (0x01000000, 0x08000000)
FLAG_ANGLE_OVERFLOW = 1 << stages.ERR_BITS["angle_overflow"]
FLAG_AXI_ERROR = 1 << stages.ERR_BITS["axi_error"]
FLAG_CUBE_FORMAT = 1 << 11  # cube_format
BAD_EXPONENT = 12


def map_entry(row, column, valid=True):
    return (0x8000 if valid else 0) | (row & 0xF) << 8 | (column & 0x3F)


def channel_maps(rng, num_vch):
    """Bank 0 packs channels on a filled rectangle with a few shared cells and holes.
    Bank 1 is random, so many channels share cells."""
    bank0 = []
    for v in range(num_vch):
        row, column = divmod(v, 16)
        if v % 23 == 5:
            row, column = divmod(v - 3, 16)  # shares a cell with an earlier channel
        bank0.append(map_entry(row % 16, (column * 3) % 64, valid=(v % 31 != 7)))
    bank1 = [map_entry(int(rng.integers(16)), int(rng.integers(64)), valid=bool(rng.random() < 0.85))
             for _ in range(num_vch)]
    return np.array([bank0, bank1], dtype=np.int64)


def calibrations(rng, num_vch):
    """Bank 0 is near unit gain with random phase, bank 1 has gains up to four, so it clips."""
    phase = rng.uniform(0, 2 * math.pi, size=(2, num_vch))
    gain = np.stack([rng.uniform(0.8, 1.0, num_vch), rng.uniform(0.5, 4.0, num_vch)])
    re = np.clip(np.round(16384 * gain * np.cos(phase)), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(16384 * gain * np.sin(phase)), -32768, 32767).astype(np.int64)
    return re, im


def steer(field, cal):
    """Channel samples that calibrate to the wanted grid values."""
    samples = field * 16384 / np.where(cal == 0, 1, cal)
    re = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)
    return re, im


def snapshot(rng, kind, chan_map, cal, amplitude):
    """One snapshot (re, im) of num_vch channels."""
    num_vch = len(chan_map)
    if kind == "zero":
        return np.zeros(num_vch, dtype=np.int64), np.zeros(num_vch, dtype=np.int64)
    if kind == "constant":
        return np.full(num_vch, 1000, dtype=np.int64), np.full(num_vch, -500, dtype=np.int64)
    if kind == "noise":
        re = rng.integers(-amplitude, amplitude + 1, num_vch)
        im = rng.integers(-amplitude, amplitude + 1, num_vch)
        return re.astype(np.int64), im.astype(np.int64)
    if kind == "sparse":
        # A few channels on one row give a periodic spectrum with equal
        # maxima, so the scan-order tie rule picks both peaks.
        re = np.zeros(num_vch, dtype=np.int64)
        im = np.zeros(num_vch, dtype=np.int64)
        for v in rng.choice(num_vch, size=int(rng.integers(1, 4)), replace=False):
            re[v] = int(rng.integers(-4, 5)) * 1024
            im[v] = int(rng.integers(-4, 5)) * 1024
        return re, im
    if kind == "corner":
        # A tone at the last elevation bin and azimuth bin 0 puts the peak on
        # the last cell the wrap-around search decides.
        rows = (chan_map >> 8) & 0xF
        return steer(amplitude * np.exp(2j * math.pi * (15 / 16) * rows), cal)
    if kind == "full":
        return (rng.choice([-32768, 32767], num_vch).astype(np.int64),
                rng.choice([-32768, 32767], num_vch).astype(np.int64))
    # targets: plane waves over the grid, undone by the calibration
    rows = (chan_map >> 8) & 0xF
    columns = chan_map & 0x3F
    count = 1 if kind == "target" else 2
    field = np.zeros(num_vch, dtype=np.complex128)
    for k in range(count):
        fa, fe = rng.uniform(-0.5, 0.5), rng.uniform(-0.5, 0.5)
        gain = amplitude * (1.0 if k == 0 else rng.uniform(0.3, 0.9))
        field += gain * np.exp(2j * math.pi * (fa * columns + fe * rows + rng.uniform()))
    field += rng.normal(0, amplitude * 0.05, num_vch) + 1j * rng.normal(0, amplitude * 0.05, num_vch)
    return steer(field, cal)


def shared_disabled_maps(chan_map, profile, num_rx):
    """Each disabled transmitter's channels take the cells of an enabled one's, with the same rx channel.

    A disabled channel above the enabled one would overwrite its cell if it were walked."""
    out = np.array(chan_map, dtype=np.int64)
    enabled = [k for k in range(NUM_TX) if profile.enabled(k)]
    for k in range(NUM_TX):
        if not profile.enabled(k):
            source = enabled[k % len(enabled)]
            for x in range(num_rx):
                out[k * num_rx + x] = chan_map[source * num_rx + x] | 0x8000
    return out


def ddm_snapshot(rng, kind, profile, num_rx, chan_map, cal, amplitude):
    """One DDM snapshot (re, im) of M * NUM_RX samples, row m * NUM_RX + x being band m, channel x.

    Each enabled transmitter's channels sit in band (q0 + tx_band[k]) mod M for a drawn q0, the
    empty bands hold noise. "tie" gives two shifts the same smallest empty-band sum."""
    m = profile.bands
    shape = (m, num_rx)
    if kind == "zero":
        return np.zeros(m * num_rx, dtype=np.int64), np.zeros(m * num_rx, dtype=np.int64)
    if kind == "full":
        return (rng.choice([-32768, 32767], m * num_rx).astype(np.int64),
                np.full(m * num_rx, -32768, dtype=np.int64))
    if kind == "tie":
        empty = [e for e in range(m) if profile.empty_bands() >> e & 1]
        for _ in range(1000):
            a, b = sorted(int(v) for v in rng.choice(range(1, m), size=2, replace=False))
            quiet = {(e + q) % m for e in empty for q in (a, b)}
            re = rng.integers(-amplitude, amplitude + 1, shape)
            im = rng.integers(-amplitude, amplitude + 1, shape)
            for band in quiet:
                re[band] = 300
                im[band] = -200
            gather = stages.ddm_decide(re.ravel(), im.ravel(), profile, num_rx)
            if gather.shift > 0 and gather.sums.count(gather.best) > 1:
                return re.ravel().astype(np.int64), im.ravel().astype(np.int64)
        sys.exit("no tie with q* > 0 for these bands")
    base = {"ambiguous": "target", "noise": "noise"}.get(kind, kind)
    v_re, v_im = snapshot(rng, base, chan_map, cal, amplitude)
    floor = amplitude if kind in ("ambiguous", "noise") else max(1, amplitude // 64)
    re = rng.integers(-floor, floor + 1, shape)
    im = rng.integers(-floor, floor + 1, shape)
    shift = int(rng.integers(m))
    for k in range(NUM_TX):
        if profile.enabled(k):
            band = (shift + profile.tx_band[k]) % m
            re[band] = v_re[k * num_rx:(k + 1) * num_rx]
            im[band] = v_im[k * num_rx:(k + 1) * num_rx]
    return re.ravel().astype(np.int64), im.ravel().astype(np.int64)


def pack_beats(re, im):
    """Snapshot to 256-bit beats as hex strings, channel 8k + j in bits [32j+31:32j]."""
    words = [(int(i) & 0xFFFF) | (int(q) & 0xFFFF) << 16 for i, q in zip(re, im)]
    beats = []
    for b in range(0, len(words), 8):
        value = 0
        for j, word in enumerate(words[b:b + 8]):
            value |= word << (32 * j)
        beats.append(f"{value:064x}")
    return beats


def pack_blocks(re, im, bad_block=None):
    """Compressed snapshot as block words in hex, and the snapshot the angle engine decodes.

    Block bad_block gets an exponent the encoder never writes."""
    words = []
    dec_re, dec_im = [], []
    for k in range(len(re) // bfp.CHANNELS):
        components = []
        for j in range(k * bfp.CHANNELS, (k + 1) * bfp.CHANNELS):
            components += [int(re[j]), int(im[j])]
        exponent, mantissas, _ = bfp.encode_block(components)
        if k == bad_block:
            exponent = BAD_EXPONENT
        words.append(f"{bfp.pack_block(exponent, mantissas):064x}")
        decoded, _ = bfp.decode_block(exponent, mantissas)
        dec_re += decoded[0::2]
        dec_im += decoded[1::2]
    return words, np.array(dec_re, dtype=np.int64), np.array(dec_im, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--vch", type=int, default=192)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--dets", type=int, default=8, help="detections per frame")
    parser.add_argument("--kinds", default="noise,target,pair,zero,constant,full,sparse,corner",
                        help="snapshot kinds used in turn")
    parser.add_argument("--amplitude", type=int, default=6000)
    parser.add_argument("--wm-step", type=int, default=25, help="cycles per watermark plane, 0 for complete")
    parser.add_argument("--scales", default="0x3f,0xf,0x2a,0x5",
                        help="az_scale and el_scale of slot 0, then of slot 1")
    parser.add_argument("--axi-error-frame", type=int, default=-1)
    parser.add_argument("--axi-error-detection", type=int, default=-1,
                        help="detection of that frame whose snapshot has the error beat, the middle one if negative")
    parser.add_argument("--empty-frame", type=int, default=-1)
    parser.add_argument("--compress", default="0,0", help="compress bit of slot 0, then of slot 1")
    parser.add_argument("--bad-exponent-frame", type=int, default=-1,
                        help="compressed frame with one block of exponent 12 in its middle detection")
    parser.add_argument("--loops", default="5,6", help="l_log2 of slot 0, then of slot 1")
    parser.add_argument("--ddm", default="0,0", help="mimo of slot 0, then of slot 1 (1 for DDM)")
    parser.add_argument("--bands", default="4,4", help="ddm_bands (log2 M) of slot 0, then of slot 1")
    parser.add_argument("--ambig-shift", default="3,3", help="ddm_ambig_shift of slot 0, then of slot 1")
    parser.add_argument("--tx-enable", default="0xfff,0xfff", help="tx_enable of slot 0, then of slot 1")
    parser.add_argument("--tx-band", default="0123456789ab,0123456789ab",
                        help="tx_band of slot 0, then of slot 1, one hex digit per transmitter from 0")
    parser.add_argument("--ddm-kinds", default="target,pair,noise,ambiguous,tie,zero,full,sparse",
                        help="DDM snapshot kinds used in turn, or a list for slot 0 and one for slot 1 split by /")
    parser.add_argument("--shared-disabled", action="store_true",
                        help="channels of disabled transmitters share the cells of enabled ones")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    out = pathlib.Path(args.out)
    num_vch = args.vch
    kinds = args.kinds.split(",")
    ddm_kinds = [text.split(",") for text in args.ddm_kinds.split("/")]
    ddm_kinds = ddm_kinds if len(ddm_kinds) == 2 else ddm_kinds * 2
    num_rx = num_vch // NUM_TX
    build = Build(num_rx=num_rx)

    def per_slot(text, cast=lambda value: int(value, 0)):
        return [cast(value) for value in text.split(",")]

    chan_map = channel_maps(rng, num_vch)
    cal_re, cal_im = calibrations(rng, num_vch)
    scales = [int(text, 0) for text in args.scales.split(",")]
    compress = [int(text, 0) for text in args.compress.split(",")]
    loops = per_slot(args.loops)
    ddm = per_slot(args.ddm)
    bands = per_slot(args.bands)
    ambig_shift = per_slot(args.ambig_shift)
    tx_enable = per_slot(args.tx_enable)
    tx_band = per_slot(args.tx_band, lambda value: tuple(int(digit, 16) for digit in value))
    profiles = [
        Profile(n_log2=7 + slot, l_log2=loops[slot], az_scale=scales[2 * slot], el_scale=scales[2 * slot + 1],
                peak_ratio_shift=(2, 5)[slot], cal_bank=slot, map_bank=slot, compress=compress[slot],
                mimo=MIMO_DDM if ddm[slot] else MIMO_TDM, ddm_bands=bands[slot] if ddm[slot] else 0,
                ddm_ambig_shift=ambig_shift[slot] if ddm[slot] else 0,
                tx_enable=tx_enable[slot] if ddm[slot] else 0,
                tx_band=tx_band[slot] if ddm[slot] else (0,) * NUM_TX)
        for slot in range(2)
    ]
    for p in profiles:
        if p.ddm and not p.ddm_valid():
            sys.exit(f"DDM profile refused by the profile rules: {p}")
    if args.shared_disabled:
        for slot, p in enumerate(profiles):
            if p.ddm:
                chan_map[p.map_bank] = shared_disabled_maps(chan_map[p.map_bank], p, num_rx)

    stim = []
    expect = []
    transforms = []
    memory = {}
    for slot, p in enumerate(profiles):
        stim.append(f"ctx {slot} {CUBE_BASE[slot]:x} {p.n_log2} {p.l_log2} {p.az_scale} {p.el_scale} "
                    f"{p.peak_ratio_shift} {p.cal_bank} {p.map_bank} {compress[slot]}")
        if p.ddm:
            band_word = sum((b & 0xF) << (4 * k) for k, b in enumerate(p.tx_band))
            stim.append(f"ddm {slot} {p.ddm_bands} {p.ddm_ambig_shift} {p.tx_enable:x} {band_word:x}")
    for bank in range(2):
        for v in range(num_vch):
            word = (int(cal_re[bank][v]) & 0xFFFF) | (int(cal_im[bank][v]) & 0xFFFF) << 16
            stim.append(f"cal {bank} {v} {word:08x}")
            stim.append(f"map {bank} {v} {int(chan_map[bank][v]):04x}")

    # Frames of one slot share its cube, so every cell is used once per slot
    # to keep the snapshot image unambiguous.
    used = [set(), set()]
    ddm_stats = []
    turn = 0
    for frame in range(args.frames):
        slot = frame % 2
        p = profiles[slot]
        count = 0 if frame == args.empty_frame else args.dets
        cells = set()
        while len(cells) < count:
            cell = (int(rng.integers(0, min(p.n, 64))), int(rng.integers(0, p.doppler_cells)))
            if cell not in used[slot]:
                cells.add(cell)
                used[slot].add(cell)
        cells = sorted(cells)

        detections = []
        snaps_re, snaps_im = [], []
        bad_cell = cells[len(cells) // 2] if frame == args.bad_exponent_frame and cells else None
        for r, d in cells:
            cal = cal_re[p.cal_bank] + 1j * cal_im[p.cal_bank]
            if p.ddm:
                kind = ddm_kinds[slot][turn % len(ddm_kinds[slot])]
                re, im = ddm_snapshot(rng, kind, p, num_rx, chan_map[p.map_bank], cal, args.amplitude)
            else:
                kind = kinds[turn % len(kinds)]
                re, im = snapshot(rng, kind, chan_map[p.map_bank], cal, args.amplitude)
            turn += 1
            if compress[slot]:
                beats, re, im = pack_blocks(re, im, bad_block=0 if (r, d) == bad_cell else None)
            else:
                beats = pack_beats(re, im)
            snaps_re.append(re)
            snaps_im.append(im)
            power = int(rng.integers(1, 1 << 32))
            noise = int(rng.integers(0, 1 << 32)) if rng.random() < 0.8 else 0
            detections.append(stages.Detection(r, d, power, noise))
            base = CUBE_BASE[slot] + stages.snapshot_offset(p, build, r, d)[0]
            for k, beat in enumerate(beats):
                memory[base // BEAT_BYTES + k] = beat

        if detections and p.ddm:
            angles = stages.angle_ddm(np.array(snaps_re), np.array(snaps_im), cal_re[p.cal_bank],
                                      cal_im[p.cal_bank], chan_map[p.map_bank], p, num_rx, keep_spectra=True)
            grid_re = np.array([a.grid_re for a in angles])
            grid_im = np.array([a.grid_im for a in angles])
            _, _, _, clipped = stages.angle_spectrum(grid_re, grid_im, p.az_scale, p.el_scale)
            transforms.extend(f"{p.az_scale} {p.el_scale} {int(c)}" for c in clipped)
            ddm_stats.extend((a.gather.shift, a.gather.ambiguous, a.gather.sums.count(a.gather.best) > 1)
                             for a in angles)
        elif detections:
            angles = stages.angle(np.array(snaps_re), np.array(snaps_im), cal_re[p.cal_bank], cal_im[p.cal_bank],
                                  chan_map[p.map_bank], p)
            grid_re, grid_im, _ = stages.angle_grid(np.array(snaps_re), np.array(snaps_im), cal_re[p.cal_bank],
                                                    cal_im[p.cal_bank], chan_map[p.map_bank])
            _, _, _, clipped = stages.angle_spectrum(grid_re, grid_im, p.az_scale, p.el_scale)
            transforms.extend(f"{p.az_scale} {p.el_scale} {int(c)}" for c in clipped)
        else:
            angles = []
        records = stages.records(detections, angles)
        flags = FLAG_ANGLE_OVERFLOW if any(a.overflow for a in angles) else 0
        if bad_cell is not None:
            flags |= FLAG_CUBE_FORMAT

        error_beat = None
        if frame == args.axi_error_frame and cells:
            r, d = cells[args.axi_error_detection if args.axi_error_detection >= 0 else len(cells) // 2]
            offset, length = stages.snapshot_offset(p, build, r, d)
            error_beat = (CUBE_BASE[slot] + offset) // BEAT_BYTES + min(1, length // BEAT_BYTES - 1)
            flags |= FLAG_AXI_ERROR
            stim.append(f"errbeat {error_beat:x}")

        wm_start = 0 if args.wm_step else p.n
        stim.append(f"start {frame} {slot} {wm_start} {args.wm_step}")
        for det in detections:
            stim.append(f"entry {det.range_bin} {det.doppler_bin} {det.power:08x} {det.noise:08x}")
        stim.append("end 0")

        expect.append(f"start {frame} {slot}")
        for words in records:
            expect.append("rec " + " ".join(f"{w & 0xFFFFFFFF:08x}" for w in words))
        expect.append(f"end {frame} {slot} {len(detections)} 0 {flags:03x}")

    for address in sorted(memory):
        stim.append(f"mem {address:x} {memory[address]}")
    stim.append("done")

    out.mkdir(parents=True, exist_ok=True)
    (out / "angle_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "angle_expect.txt").write_text("\n".join(expect) + "\n")
    (out / "angle_fft_meta.txt").write_text("".join(line + "\n" for line in transforms))
    total = sum(1 for line in expect if line.startswith("rec"))
    print(f"{args.frames} frames, {total} records, {len(memory)} snapshot beats")
    if ddm_stats:
        print(f"{len(ddm_stats)} DDM detections: {sum(1 for s in ddm_stats if s[0])} with q* > 0, "
              f"{sum(1 for s in ddm_stats if s[1])} ambiguous, {sum(1 for s in ddm_stats if s[2])} tied")


if __name__ == "__main__":
    main()
