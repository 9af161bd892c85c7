"""Power frames and the expected detection-list stream for the CFAR and list test."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sgr_model.params import Profile  # noqa: E402
from sgr_model.stages import cfar, detection_list  # noqa: E402


def frames(rng):
    # slot, frame, profile, target cells
    yield 0, 7, Profile(n_log2=7, l_log2=5, cfar_gd=1, cfar_td=4, cfar_alpha_d=700)
    yield 1, 8, Profile(n_log2=7, l_log2=6, cfar_gd=4, cfar_td=16, cfar_alpha_d=300)
    yield 0, 9, Profile(n_log2=7, l_log2=5, cfar_doppler_en=0)
    yield 1, 10, Profile(n_log2=8, l_log2=5, cfar_gd=0, cfar_td=1, cfar_alpha_d=1024)
    yield 0, 11, Profile(n_log2=7, l_log2=8, cfar_gd=2, cfar_td=8, cfar_alpha_d=0xFFFF)


def power_frame(rng, profile):
    n, loops = profile.n, profile.loops
    power = rng.exponential(1000.0, size=(n, loops)).astype(np.int64)
    for _ in range(12):
        r, d = rng.integers(n), rng.integers(loops)
        power[r, d] += int(rng.integers(10_000, 4_000_000_000))
    # full-scale cells so the sums and the threshold reach their widest values
    power[n // 2, :] = 0xFFFFFFFF
    power[3, 0] = 0xFFFFFFFF
    power[3, loops - 1] = 0xFFFFFFF0
    return np.minimum(power, 0xFFFFFFFF)


def main():
    out = Path(sys.argv[1])
    list_depth = int(sys.argv[2])
    rng = np.random.default_rng(20261220)
    with open(out / "frames.txt", "w") as frames_file, open(out / "expected.txt", "w") as expected:
        for slot, number, profile in frames(rng):
            power = power_frame(rng, profile)
            fields = (slot, number, profile.n_log2, profile.l_log2, profile.cfar_doppler_en,
                      profile.cfar_gd, profile.cfar_td, profile.cfar_alpha_d)
            frames_file.write(" ".join(f"{v:x}" for v in fields) + "\n")
            for value in power.reshape(-1):
                frames_file.write(f"{int(value):x}\n")
            detected, noise, _ = cfar(power, profile)
            kept, dropped = detection_list(detected, power, noise, list_depth)
            expected.write(f"0 {number:x} {slot:x} 0 0 0 0 0\n")
            for det in kept:
                expected.write(f"1 {number:x} {slot:x} {det.range_bin:x} {det.doppler_bin:x} "
                               f"{det.power:x} {det.noise:x} 0\n")
            expected.write(f"2 {number:x} {slot:x} 0 0 0 0 {min(dropped, 0xFFFF):x}\n")
        frames_file.write("end\n")


if __name__ == "__main__":
    main()
