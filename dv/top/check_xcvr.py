#!/usr/bin/env python3
"""Check the stream written by tb_xcvr: framing, injected faults, timing and target placement.

Usage: check_xcvr.py <build folder of the run>
"""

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


def main():
    folder = Path(sys.argv[1])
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

    for line in failures:
        print(line)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
