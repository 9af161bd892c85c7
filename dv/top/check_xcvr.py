#!/usr/bin/env python3
"""Check the stream written by tb_xcvr: framing, injected faults, timing and target placement.

The DDM frame is compared sample by sample with a float64 synthesis of the scene.

Usage: check_xcvr.py <build folder of the run> [--scene <scene file>]
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from sgr_model import stages  # noqa: E402
from sgr_model.ingress import all_granted, frame_ingress, read_beats  # noqa: E402
from sgr_model.params import Build, Profile  # noqa: E402

BEAT_INTERVAL = 3
CHIRP_PERIOD = 500
SKEW = 300

# DDM frame, as tb_xcvr sends it
DDM_FRAME = 2
DDM_N = 128
DDM_LOOPS = 64
DDM_BANDS = 8
DDM_TX_ENABLE = 0b0010_0110_1011
DDM_TX_BAND = (0, 3, 7, 1, 4, 6, 2, 7, 5, 5, 4, 7)
GRID_COLUMNS = 64


def read_scene(path):
    """Targets (range, Doppler, azimuth, elevation, dBFS, phase), noise rms and DC of a scene file."""
    scene = {"targets": [], "noise": 1.0, "dc": 0j}
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        if not parts or parts[0].startswith("#"):
            continue
        if parts[0] == "target":
            values = [float(v) for v in parts[1:]] + [0.0]
            scene["targets"].append(tuple(values[:6]))
        elif parts[0] == "noise":
            scene["noise"] = float(parts[1])
        elif parts[0] == "dc":
            scene["dc"] = complex(float(parts[1]), float(parts[2]))
        elif parts[0] in ("spread", "interferer"):
            raise ValueError(f"scene item {parts[0]} is not synthesized by this check")
    return scene


def ddm_reference(scene, build):
    """Noise-free DDM frame (chirp, rx, sample) in float64: every enabled transmitter in every chirp."""
    c = np.arange(DDM_LOOPS)[:, None, None]
    k = np.arange(DDM_N)[None, None, :]
    rx = np.arange(build.num_rx)[None, :, None]
    per_row = GRID_COLUMNS // build.num_rx
    out = np.full((DDM_LOOPS, build.num_rx, DDM_N), scene["dc"], dtype=np.complex128)
    for range_bin, doppler_bin, azimuth, elevation, level, phase in scene["targets"]:
        az, el = np.radians(azimuth), np.radians(elevation)
        amplitude = 32768.0 * 10 ** (level / 20)
        for tx in range(build.num_tx):
            if not DDM_TX_ENABLE >> tx & 1:
                continue
            column = (tx % per_row) * build.num_rx + rx
            row = tx // per_row
            turns = (range_bin * k / DDM_N + doppler_bin * c / DDM_LOOPS + DDM_TX_BAND[tx] * c / DDM_BANDS)
            out = out + amplitude * np.exp(1j * (2 * np.pi * turns + np.pi * (column * np.sin(az) * np.cos(el)
                                                                             + row * np.sin(el)) + phase))
    return out


def ddm_stream(beats, build):
    """Samples, chirp starts and TUSER of the DDM recording, per port in arrival order."""
    samples = np.zeros((DDM_LOOPS, build.num_rx, DDM_N), dtype=np.complex128)
    starts = {p: [] for p in range(build.num_ports)}
    problems = []
    position = {p: (-1, 0) for p in range(build.num_ports)}
    for beat in beats:
        chirp, k = position[beat.port]
        if beat.user & 2:
            starts[beat.port].append((beat.cycle, beat.user))
            chirp, k = chirp + 1, 0
        if chirp < 0 or chirp >= DDM_LOOPS or k >= DDM_N:
            problems.append(f"port {beat.port} beat outside the frame at cycle {beat.cycle}")
            continue
        for j, (i, q) in enumerate(beat.samples()):
            samples[chirp, 4 * beat.port + j, k] = complex(i, q)
        if beat.last != (k == DDM_N - 1):
            problems.append(f"port {beat.port} chirp {chirp} TLAST {beat.last} on beat {k}")
        position[beat.port] = (chirp, k + 1)
    return samples, starts, problems


def check_ddm(folder, scene_path, build, expect):
    """Framing and samples of the DDM frame against the float64 synthesis."""
    beats = read_beats(folder / "adc_beats_ddm.txt")
    samples, starts, problems = ddm_stream(beats, build)
    for line in problems[:4]:
        expect(False, f"DDM {line}")
    for port, chirps in starts.items():
        expect(len(chirps) == DDM_LOOPS, f"DDM port {port}: {len(chirps)} chirps, expected {DDM_LOOPS}")
        slots = {(user >> 2) & 0xF for _, user in chirps}
        expect(slots == {0}, f"DDM port {port}: slots {sorted(slots)} in TUSER, expected 0 alone")
        frame_bits = [index for index, (_, user) in enumerate(chirps) if user & 1]
        expect(frame_bits == [0], f"DDM port {port}: frame start on chirps {frame_bits}, expected 0")
        gaps = set(np.diff([cycle for cycle, _ in chirps]).tolist())
        expect(gaps == {CHIRP_PERIOD}, f"DDM port {port}: chirp start gaps {sorted(gaps)[:4]}")

    scene = read_scene(scene_path)
    reference = ddm_reference(scene, build)
    expected = np.clip(np.floor(reference.real + 0.5), -32768, 32767) + 1j * np.clip(
        np.floor(reference.imag + 0.5), -32768, 32767)
    error = samples - expected
    bound = np.sqrt(scene["noise"] ** 2 + 1 / 12)
    rms = float(np.sqrt(np.mean(np.abs(error) ** 2) / 2))
    worst = float(max(np.abs(error.real).max(initial=0), np.abs(error.imag).max(initial=0)))
    signal = float(np.sqrt(np.mean(np.abs(expected) ** 2) / 2))
    print(f"figure DDM frame: rms error {rms:.3f} LSB per component against float64 "
          f"(noise {scene['noise']:.3f} LSB), largest {worst:.1f} LSB, signal rms {signal:.1f} LSB")
    expect(0.8 * bound <= rms <= 1.2 * bound, f"DDM rms error {rms:.3f} LSB, expected {bound:.3f} within 20%")
    expect(worst <= 6 * bound + 1, f"DDM largest error {worst:.1f} LSB above {6 * bound + 1:.1f}")

    # Each enabled transmitter shows its target at d + b F, and a disabled one adds nothing
    fold = DDM_LOOPS // DDM_BANDS
    range_bin, doppler_bin = scene["targets"][0][:2]
    column = np.fft.fft(samples - samples.mean(axis=2, keepdims=True), axis=2)[:, 0, round(range_bin)]
    spectrum = np.abs(np.fft.fft(column))
    bands = sorted(DDM_TX_BAND[tx] for tx in range(build.num_tx) if DDM_TX_ENABLE >> tx & 1)
    peaks = sorted(((int(np.argsort(spectrum)[::-1][i]) - round(doppler_bin)) % DDM_LOOPS) // fold
                   for i in range(len(bands)))
    expect(peaks == bands, f"DDM Doppler peaks in bands {peaks}, expected {bands}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="build folder of the run")
    parser.add_argument("--scene", default=str(Path(__file__).resolve().parents[1] / "tests/cases/three_targets.scene"))
    args = parser.parse_args()
    folder = Path(args.folder)
    beats = read_beats(folder / "adc_beats.txt")
    build = Build()
    num_ports = build.num_ports
    profile = Profile(n_log2=7, l_log2=5)
    framed = frame_ingress(beats, build, all_granted(profile))
    failures = []

    def expect(condition, message):
        if not condition:
            failures.append(message)

    frames = framed.frames
    expect(len(frames) == 2 and all(f.status == "complete" for f in frames),
           f"frames {[f.status for f in frames]}, expected two complete")
    if len(frames) == 2:
        first, second = frames
        flags = set(stages.error_names(first.errors))
        expect(flags == {"chirp_short", "chirp_long", "slot_error"} if num_ports == 4 else True,
               f"frame 0 flags {sorted(flags)}")
        expect(100 in first.short_chirps, f"short chirps {sorted(first.short_chirps)}")
        expect(first.slot_error_chirps == {50}, f"slot errors {sorted(first.slot_error_chirps)}")
        expect(first.dropped_beats == 5, f"{first.dropped_beats} dropped beats, expected 5")
        expect(second.errors == 0, f"frame 1 flags {stages.error_names(second.errors)}")

        # range and Doppler of the strongest target in the clean frame
        x = second.re[0, 0, :] + 1j * second.im[0, 0, :]
        peak_bin = int(np.argmax(np.abs(np.fft.fft(x - x.mean()))))
        expect(peak_bin == 20, f"range peak at bin {peak_bin}, expected 20")
        slow = second.re[0::build.num_tx, 0, :] + 1j * second.im[0::build.num_tx, 0, :]
        column = np.fft.fft(slow - slow.mean(axis=1, keepdims=True), axis=1)[:, 20]
        doppler_bin = int(np.argmax(np.abs(np.fft.fft(column))))
        expect(doppler_bin == 3, f"Doppler peak at bin {doppler_bin}, expected 3")

    # timing per port
    for port in range(num_ports):
        starts = [b.cycle for b in beats if b.port == port and b.user & 2]
        gaps = set(np.diff(starts[:384]))
        expect(gaps == {CHIRP_PERIOD}, f"port {port} chirp start gaps {sorted(gaps)[:4]}")
        cycles = [b.cycle for b in beats if b.port == port][:128]
        expect(set(np.diff(cycles)) == {BEAT_INTERVAL}, f"port {port} beat gaps {sorted(set(np.diff(cycles)))}")
    first_beats = [min(b.cycle for b in beats if b.port == p) for p in range(num_ports)]
    expect(first_beats[-1] - first_beats[0] == (SKEW if num_ports > 1 else 0),
           f"last port starts {first_beats[-1] - first_beats[0]} cycles after port 0")

    check_ddm(folder, args.scene, build, expect)

    for line in failures:
        print(line)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
