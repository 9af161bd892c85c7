#!/usr/bin/env python3
import math
import pathlib
import sys

import numpy as np

TWIDDLE_ONE = 16384


def read_hex(path):
    return np.array([int(line, 16) for line in path.read_text().split()], dtype=np.uint64)


def unpack(words):
    re = (words & np.uint64(0xFFFF)).astype(np.int64)
    im = ((words >> np.uint64(16)) & np.uint64(0xFFFF)).astype(np.int64)
    return np.where(re >= 32768, re - 65536, re), np.where(im >= 32768, im - 65536, im)


# Under a scaling schedule with S scaled stages the exact transform gives
# E_out = E_in * N / 4^S. Every scaled butterfly and every twiddle product adds
# at most half an LSB per component, and twiddle quantization at most half an
# LSB of 16384 per component, each carried to the output with the norm gain of
# the stages after it. The output norm must lie within the sum of these.
def rounding_bound(nlog2, scale, energy_in):
    n = 1 << nlog2
    bits = [(scale >> s) & 1 for s in range(nlog2)]
    gains = [0.5 if b else 2.0 for b in bits]

    def gain_after(stage):
        return math.prod(gains[stage + 1:])

    step_norm = math.sqrt(n / 2)  # half an LSB on both components of every element
    bound = 0.0
    for stage, b in enumerate(bits):
        if b:
            bound += step_norm * math.sqrt(gain_after(stage))
    stage, m = 0, n
    while m >= 4:
        if m > 4:
            # twiddles follow butterfly stage + 1
            energy_here = energy_in * math.prod(gains[:stage + 2])
            quantization = math.sqrt(energy_here) * math.sqrt(0.5) / TWIDDLE_ONE
            bound += (step_norm + quantization) * math.sqrt(gain_after(stage + 1))
        stage, m = stage + 2, m // 4
    return bound


def main():
    build = pathlib.Path(sys.argv[1])
    meta = [int(line, 16) for line in (build / "range_meta.hex").read_text().split()]
    num_chirps, num_beats, pairs = meta[0], meta[1], meta[2]
    chirps = [int(line, 16) for line in (build / "range_chirp.hex").read_text().split()]
    beats_in = np.fromfile(build / "range_in.bin", dtype=">u8").astype(np.uint64)
    beats_out = read_hex(build / "range_dut.hex")
    if len(chirps) != num_chirps or len(beats_in) != num_beats or len(beats_out) != num_beats:
        print(f"FAIL: expected {num_beats} beats, recorded {len(beats_out)}")
        return 1

    failures = checked = skipped = 0
    worst = 0.0
    offset = 0
    for c, word in enumerate(chirps):
        nlog2 = word & 0xF
        scale = (word >> 32) & 0x3FF
        clipped = (word >> 5) & 1
        n = 1 << nlog2
        for pair in range(pairs):
            x = beats_in[offset:offset + n]
            y = beats_out[offset:offset + n]
            offset += n
            for lane in range(2):
                shift = np.uint64(32 * lane)
                x_re, x_im = unpack((x >> shift) & np.uint64(0xFFFFFFFF))
                y_re, y_im = unpack((y >> shift) & np.uint64(0xFFFFFFFF))
                if clipped:
                    skipped += 1
                    continue
                energy_in = float(np.sum(x_re * x_re + x_im * x_im))
                energy_out = float(np.sum(y_re * y_re + y_im * y_im))
                scaled = bin(scale & (n - 1)).count("1")
                ideal = math.sqrt(energy_in * n / 4.0 ** scaled)
                bound = rounding_bound(nlog2, scale, energy_in)
                error = abs(math.sqrt(energy_out) - ideal)
                checked += 1
                worst = max(worst, error / bound if bound else 0.0)
                if error > bound:
                    failures += 1
                    if failures <= 10:
                        print(f"chirp {c} pair {pair} lane {lane} N {n}: output norm {math.sqrt(energy_out):.1f}, "
                              f"expected {ideal:.1f} within {bound:.1f}")

    print(f"energy: {checked} transforms within the rounding bound, worst at {worst:.3f} of it, "
          f"{skipped} clipped transforms skipped, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
