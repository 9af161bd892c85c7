#!/usr/bin/env python3
"""Checks the output energy of every 64 x 16 angle transform against its grid."""

import importlib.util
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
AZ_LOG2 = 6
EL_LOG2 = 4
ROWS = 1 << EL_LOG2
COLUMNS = 1 << AZ_LOG2
LINES = ROWS * COLUMNS // 2  # two lanes a line

# The per-transform rounding bound of the range FFT check holds for every
# sgr_fft_lane, so it is loaded from there.
spec = importlib.util.spec_from_file_location("range_energy", ROOT / "dv" / "unit" / "range_fft" / "check_energy.py")
range_energy = importlib.util.module_from_spec(spec)
spec.loader.exec_module(range_energy)


def read_pairs(path):
    words = np.array([[int(word, 16) for word in line.split()] for line in path.read_text().split("\n") if line],
                     dtype=np.int64).reshape(-1, 2)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return re + 1j * im


def gain(nlog2, scale):
    n = 1 << nlog2
    return n / 4.0 ** bin(scale & (n - 1)).count("1")


def main():
    build = pathlib.Path(sys.argv[1])
    meta = [[int(field) for field in line.split()] for line in (build / "angle_fft_meta.txt").read_text().split("\n")
            if line]
    inputs = read_pairs(build / "angle_fft_in.txt")
    outputs = read_pairs(build / "angle_fft_out.txt")
    if len(inputs) != len(meta) * LINES or len(outputs) != len(meta) * LINES:
        print(f"FAIL: expected {len(meta)} transforms of {LINES} lines, recorded {len(inputs)} input and "
              f"{len(outputs)} output lines")
        return 1

    failures = checked = skipped = 0
    worst = 0.0
    for t, (az_scale, el_scale, clipped) in enumerate(meta):
        if clipped:
            skipped += 1
            continue
        # Line 64p + k holds column k of rows 2p and 2p + 1.
        lines = inputs[t * LINES:(t + 1) * LINES].reshape(ROWS // 2, COLUMNS, 2)
        grid = np.transpose(lines, (0, 2, 1)).reshape(ROWS, COLUMNS)
        spectrum = outputs[t * LINES:(t + 1) * LINES]

        # Azimuth rounding on every row, then elevation rounding on every
        # column of the exact azimuth result, widened by the azimuth error.
        row_energy = np.sum(np.abs(grid) ** 2, axis=1)
        az_error = math.sqrt(sum(range_energy.rounding_bound(AZ_LOG2, az_scale, float(e)) ** 2 for e in row_energy))
        azimuth = np.fft.fft(grid, axis=1) / math.sqrt(COLUMNS / gain(AZ_LOG2, az_scale))
        column_norm = np.sqrt(np.sum(np.abs(azimuth) ** 2, axis=0)) + az_error
        el_error = math.sqrt(
            sum(range_energy.rounding_bound(EL_LOG2, el_scale, float(v * v)) ** 2 for v in column_norm))
        bound = math.sqrt(gain(EL_LOG2, el_scale)) * az_error + el_error

        energy_in = float(np.sum(np.abs(grid) ** 2))
        energy_out = float(np.sum(np.abs(spectrum) ** 2))
        ideal = math.sqrt(energy_in * gain(AZ_LOG2, az_scale) * gain(EL_LOG2, el_scale))
        error = abs(math.sqrt(energy_out) - ideal)
        checked += 1
        worst = max(worst, error / bound)
        if error > bound:
            failures += 1
            if failures <= 10:
                print(f"transform {t}: output norm {math.sqrt(energy_out):.1f}, expected {ideal:.1f} "
                      f"within {bound:.1f}")

    print(f"energy: {checked} transforms checked, worst at {worst:.3f} of the rounding bound, "
          f"{skipped} clipped transforms skipped, {failures} failures")
    return 1 if failures or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
