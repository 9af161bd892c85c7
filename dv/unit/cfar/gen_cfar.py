"""Power frames, their driving options and the expected detection-list stream for the CFAR and list test."""
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sgr_model.cfar import cfar  # noqa: E402
from sgr_model.params import MIMO_DDM, NUM_TX, Build, Profile  # noqa: E402
from sgr_model.stages import detection_list  # noqa: E402

NO_RESET = 0xFFFFFFFF


@dataclass
class Frame:
    slot: int
    number: int
    profile: Profile
    gap_percent: int = 30  # input cycles left idle
    ready_percent: int = 70  # output cycles ready
    reset_at: int = NO_RESET  # cells accepted before a reset
    rate: int = 0  # measure cycles per cell
    back_to_back: int = 0  # start with the previous frame's last cell still in flight


def random_profile(rng, mode, enables, n_log2=None, l_log2=None):
    n_log2 = n_log2 or int(rng.choice([7, 7, 8]))
    l_log2 = l_log2 or int(rng.choice([5, 5, 6, 7]))
    gd = int(rng.integers(0, 5))
    td = int(rng.integers(1, min(16, ((1 << l_log2) - 1) // 2 - gd) + 1))
    gr = int(rng.integers(0, 5))
    tr = int(rng.integers(1, 17))
    return Profile(n_log2=n_log2, l_log2=l_log2, cfar_doppler_en=enables & 1, cfar_range_en=enables >> 1 & 1,
                   cfar_peak_en=enables >> 2 & 1, cfar_mode=mode, cfar_gd=gd, cfar_td=td, cfar_gr=gr, cfar_tr=tr,
                   cfar_os_k=int(rng.integers(1, 2 * tr + 1)), cfar_alpha_d=int(rng.integers(64, 1200)),
                   cfar_alpha_r=int(rng.integers(128, 4000)))


def ddm_profile(rng, mode, enables, n_log2, fold, **cfar):
    """A DDM profile whose rows have the given fold, with a random band count and a valid band plan."""
    bands_log2 = int(rng.choice([b for b in (2, 3, 4) if 5 <= fold.bit_length() - 1 + b <= 8]))
    bands = 1 << bands_log2
    used = int(rng.integers(1, min(bands - 1, NUM_TX) + 1))
    tx_band = [0] * NUM_TX
    for k in range(used):
        tx_band[k] = k  # one run of used bands, so every rotation of the empty run differs
    gd = int(rng.integers(0, min(5, (fold - 1) // 2)))
    td = int(rng.integers(1, min(16, (fold - 1) // 2 - gd) + 1))
    tr = int(rng.integers(1, 17))
    values = dict(n_log2=n_log2, l_log2=fold.bit_length() - 1 + bands_log2, mimo=MIMO_DDM, ddm_bands=bands_log2,
                  tx_enable=(1 << used) - 1, tx_band=tuple(tx_band), cfar_doppler_en=enables & 1,
                  cfar_range_en=enables >> 1 & 1, cfar_peak_en=enables >> 2 & 1, cfar_mode=mode, cfar_gd=gd,
                  cfar_td=td, cfar_gr=int(rng.integers(0, 5)), cfar_tr=tr, cfar_os_k=int(rng.integers(1, 2 * tr + 1)),
                  cfar_alpha_d=int(rng.integers(64, 1200)), cfar_alpha_r=int(rng.integers(128, 4000)))
    values.update(cfar)
    return Profile(**values)


def ddm_frames(rng, make):
    """DDM rows of 8, 16 and 64 cells, every mode and test, range edges, TDM neighbours and the rate."""
    # every Doppler mode with the wrap, alone and with the other tests
    for fold in (8, 16, 64):
        for mode in (0, 1, 2):
            for enables in (1, 7):
                yield make(ddm_profile(rng, mode, enables, 7, fold))

    # ordered statistic and local peak, range edges with the largest and the smallest window
    for fold in (8, 16, 64):
        for enables in (2, 4, 6):
            yield make(ddm_profile(rng, int(rng.integers(0, 3)), enables, 7, fold))
    for gr, tr, os_k in ((4, 16, 32), (4, 16, 1), (0, 1, 1), (0, 1, 2)):
        for fold, enables in ((8, 3), (16, 6), (64, 7)):
            profile = ddm_profile(rng, int(rng.integers(0, 3)), enables, 7, fold, cfar_gr=gr, cfar_tr=tr,
                                  cfar_os_k=os_k)
            yield make(profile, ready_percent=90)

    # the widest Doppler window that each short row allows
    for fold, gd, td in ((8, 0, 3), (8, 2, 1), (16, 4, 3), (16, 0, 7)):
        yield make(ddm_profile(rng, int(rng.integers(0, 3)), 7, 7, fold, cfar_gd=gd, cfar_td=td))

    # every cell a detection, past the list depth in every build, under backpressure
    yield make(ddm_profile(rng, 0, 0, 10, 8), ready_percent=15)

    # back to back, DDM rows in the row memory beside TDM rows of another length
    yield make(ddm_profile(rng, 0, 7, 7, 8), gap_percent=0, back_to_back=1)
    yield make(random_profile(rng, 1, 7, l_log2=8), gap_percent=0, back_to_back=1)
    yield make(ddm_profile(rng, 2, 3, 7, 16), gap_percent=0, back_to_back=1)
    yield make(ddm_profile(rng, 1, 5, 8, 64), gap_percent=0, back_to_back=1)
    yield make(random_profile(rng, 0, 7, l_log2=5), gap_percent=0, back_to_back=1)
    yield make(ddm_profile(rng, 0, 7, 7, 8), gap_percent=0, back_to_back=1)

    # reset in mid-frame, then a DDM frame from the first cycle after reset
    yield make(ddm_profile(rng, 2, 7, 8, 16), reset_at=int(rng.integers(500, 1500)))
    yield make(ddm_profile(rng, 0, 7, 7, 8), gap_percent=0)

    # sustained rate with every test on and the widest windows, rows back to back
    for fold, gd, td, n_log2 in ((8, 0, 3, 10), (16, 0, 7, 10), (64, 2, 16, 8)):
        rate = ddm_profile(rng, 1, 7, n_log2, fold, cfar_gd=gd, cfar_td=td, cfar_gr=2, cfar_tr=16, cfar_os_k=24,
                           cfar_alpha_d=600, cfar_alpha_r=1500)
        yield make(rate, gap_percent=0, ready_percent=100, rate=1)


def ca_frames(rng, make):
    """Doppler CA test alone or no test, with the driving cases of the full set."""
    for gd, td, alpha, l_log2 in ((1, 4, 700, 5), (4, 16, 300, 6), (0, 1, 1024, 5), (2, 8, 0xFFFF, 8)):
        yield make(Profile(n_log2=7, l_log2=l_log2, cfar_gd=gd, cfar_td=td, cfar_alpha_d=alpha))
    yield make(Profile(n_log2=8, l_log2=5, cfar_doppler_en=0))
    yield make(Profile(n_log2=7, l_log2=5, cfar_doppler_en=0), ready_percent=15)
    for _ in range(2):
        yield make(random_profile(rng, 0, 1), gap_percent=0, back_to_back=1)
    yield make(random_profile(rng, 0, 1), reset_at=int(rng.integers(1000, 3000)))
    yield make(random_profile(rng, 0, 1), gap_percent=0)


def frames(rng, which):
    number = 100
    slot = 0

    def make(profile, **options):
        nonlocal number, slot
        frame = Frame(slot, number, profile, **options)
        number += 1
        slot ^= 1
        return frame

    if which == "ca":
        yield from ca_frames(rng, make)
        return
    if which == "ddm":
        yield from ddm_frames(rng, make)
        return

    # every mode and test combination
    for mode in (0, 1, 2):
        for enables in range(8):
            yield make(random_profile(rng, mode, enables))

    # range edges with the largest and the smallest window, both ranks at the extremes
    for gr, tr, os_k in ((4, 16, 32), (4, 16, 1), (0, 1, 1), (0, 1, 2)):
        for enables in (2, 3, 6):
            profile = random_profile(rng, int(rng.integers(0, 3)), enables, n_log2=7).copy(
                cfar_gr=gr, cfar_tr=tr, cfar_os_k=os_k)
            yield make(profile, ready_percent=90)

    # heavy backpressure: every cell is a detection
    yield make(Profile(n_log2=7, l_log2=5, cfar_doppler_en=0), ready_percent=15)

    # back to back on both slots with no idle input cycle
    for enables in (7, 3):
        yield make(random_profile(rng, 0, enables), gap_percent=0, back_to_back=1)
        yield make(random_profile(rng, 1, enables), gap_percent=0, back_to_back=1)

    # reset in mid-frame, then a good frame from the first cycle after reset
    yield make(random_profile(rng, 2, 7), reset_at=int(rng.integers(1000, 3000)))
    yield make(random_profile(rng, 0, 7), gap_percent=0)

    # sustained rate with every test enabled
    rate = Profile(n_log2=7, l_log2=8, cfar_doppler_en=1, cfar_range_en=1, cfar_peak_en=1, cfar_mode=1, cfar_gd=2,
                   cfar_td=16, cfar_gr=2, cfar_tr=16, cfar_os_k=24, cfar_alpha_d=600, cfar_alpha_r=1500)
    yield make(rate, gap_percent=0, ready_percent=100, rate=1)


def power_frame(rng, frame):
    profile = frame.profile
    n, loops = profile.n, profile.doppler_cells
    style = frame.number % 3
    if style == 0:
        power = rng.integers(0, 4, size=(n, loops))  # ties everywhere
    else:
        power = rng.exponential(1000.0, size=(n, loops)).astype(np.int64)
    for _ in range(16):
        r, d = rng.integers(n), rng.integers(loops)
        power[r, d] += int(rng.integers(10_000, 4_000_000_000))

    # targets in the first and last Gr + Tr rows
    edge = profile.cfar_gr + profile.cfar_tr
    for r in list(range(edge)) + list(range(n - edge, n)):
        power[r, rng.integers(loops)] += int(rng.integers(50_000, 5_000_000))

    # plateaus, one across the Doppler wrap
    power[n // 3:n // 3 + 2, 4:7] = 77_777
    power[n // 4, loops - 1] = power[n // 4, 0] = 66_666

    # full-scale cells so the sums and the threshold reach their widest values
    if style == 1:
        power[n // 2, :] = 0xFFFFFFFF
        power[3, 0] = 0xFFFFFFFF
        power[3, loops - 1] = 0xFFFFFFF0
    return np.minimum(power, 0xFFFFFFFF)


def main():
    out = Path(sys.argv[1])
    build = Build(list_depth=int(sys.argv[2]))
    which = sys.argv[3] if len(sys.argv) > 3 else "all"
    rng = np.random.default_rng(20261220)
    counts = [0, 0, 0]  # frames, back-to-back frames, rate frames
    with open(out / "frames.txt", "w") as frames_file, open(out / "expected.txt", "w") as expected:
        for frame in frames(rng, which):
            counts = [counts[0] + 1, counts[1] + frame.back_to_back, counts[2] + frame.rate]
            profile = frame.profile
            if not profile.is_valid(build):
                raise SystemExit(f"frame {frame.number}: profile not valid")
            power = power_frame(rng, frame)
            fields = (frame.slot, frame.number, profile.n_log2, profile.l_log2, profile.cfar_doppler_en,
                      profile.cfar_range_en, profile.cfar_peak_en, profile.cfar_mode, profile.cfar_gd,
                      profile.cfar_td, profile.cfar_gr, profile.cfar_tr, profile.cfar_os_k, profile.cfar_alpha_d,
                      profile.cfar_alpha_r, frame.gap_percent, frame.ready_percent, frame.reset_at, frame.rate,
                      frame.back_to_back, profile.mimo, profile.ddm_bands)
            frames_file.write("frame " + " ".join(f"{v:x}" for v in fields) + "\n")
            for value in power.reshape(-1):
                frames_file.write(f"{int(value):x}\n")
            result = cfar(power, profile)
            kept, dropped = detection_list(result.detected, power, result.noise, build.list_depth)
            expected.write(f"0 {frame.number:x} {frame.slot:x} 0 0 0 0 0\n")
            for det in kept:
                expected.write(f"1 {frame.number:x} {frame.slot:x} {det.range_bin:x} {det.doppler_bin:x} "
                               f"{det.power:x} {det.noise:x} 0\n")
            expected.write(f"2 {frame.number:x} {frame.slot:x} 0 0 0 0 {min(dropped, 0xFFFF):x}\n")
        frames_file.write("end {:x} {:x} {:x}\n".format(*counts))


if __name__ == "__main__":
    main()
