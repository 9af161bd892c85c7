"""Chirps with interference bursts, the window tables and the expected repair output and frame counts."""
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from sgr_model.params import Profile  # noqa: E402
from sgr_model.repair import RepairState  # noqa: E402
from sgr_model.stages import dc_remove, repair_window  # noqa: E402

NO_RESET = (0xFFFF, 0xFFFF, 0xFFFF)


@dataclass
class Frame:
    number: int
    slot: int
    profile: Profile
    chirps: int
    bursts: list = field(default_factory=list)  # (chirp, channel, first sample, length)
    strong: tuple = None  # (channel, chirp, sample) from which tones at ten times the level stay
    gap_percent: int = 10
    ready_percent: int = 70
    reset_at: tuple = NO_RESET  # (chirp, pair, index) of the output beat after which reset is asserted
    fresh: bool = False  # the frame follows a reset


def repair_profile(n_log2=7, thresh=48, taper=8, max_burst=40, enable=1, bank=0):
    return Profile(n_log2=n_log2, repair_en=enable, repair_thresh=thresh, repair_taper=taper,
                   repair_max_burst=max_burst, rwin_bank=bank)


def random_bursts(rng, chirps, num_rx, n, count, quiet_tail=48):
    bursts = []
    for _ in range(count):
        c = int(rng.integers(0, chirps))
        end = n - quiet_tail if c == chirps - 1 else n
        length = int(rng.integers(1, 30))
        bursts.append((c, int(rng.integers(0, num_rx)), int(rng.integers(0, end - length)), length))
    return bursts


def scenario(rng, num_rx):
    """Frames in stream order. A frame that changes taper or burst limit follows a quiet chirp end."""
    n = 128
    base = repair_profile()
    frames = [
        # bursts inside chirps
        Frame(10, 0, base, 4, random_bursts(rng, 4, num_rx, n, 10)),
        # a burst straddling a chirp boundary, one ending on the last sample, one longer than the limit,
        # and one running on into the next frame of the same profile
        Frame(11, 1, base.copy(rwin_bank=1), 4,
              [(1, 5, n - 12, 30), (2, 6, n - 7, 7), (3, 3, 20, 80), (3, num_rx - 1, n - 6, 15)]),
        Frame(12, 0, base, 3, [(1, 2, 30, 3), (1, 2, 41, 4), (1, 2, 52, 2)]),
        # strong target appearing suddenly at ten times the settled level
        Frame(13, 1, repair_profile(taper=17, max_burst=20, bank=1), 5,
              [b for b in random_bursts(rng, 5, num_rx, n, 6) if b[1] > 1], strong=(0, 2, 50)),
        # taper lengths 0, 1 and 32
        Frame(14, 0, repair_profile(taper=0, max_burst=30), 3, random_bursts(rng, 3, num_rx, n, 8)),
        Frame(15, 1, repair_profile(taper=1, max_burst=30, bank=1), 3, random_bursts(rng, 3, num_rx, n, 8)),
        Frame(16, 0, repair_profile(n_log2=8, taper=32, max_burst=30), 3,
              random_bursts(rng, 3, num_rx, 256, 10) + [(1, 4, 100, 5), (1, 4, 140, 5), (2, 4, 10, 4)]),
        # repair off, then on: the envelope is seeded again
        Frame(17, 1, repair_profile(enable=0, bank=1), 2, random_bursts(rng, 2, num_rx, n, 6)),
        Frame(18, 0, repair_profile(thresh=40, taper=5, max_burst=50), 3,
              [(0, 1, 0, 12)] + random_bursts(rng, 3, num_rx, n, 6), ready_percent=20),
        # reset in mid-burst, then a good frame from the first cycle out of reset
        Frame(19, 1, base.copy(rwin_bank=1), 3, [(1, 4, 40, 60)], reset_at=(1, 2, 60)),
        Frame(20, 0, base, 3, random_bursts(rng, 3, num_rx, n, 8), gap_percent=0, fresh=True),
        Frame(21, 1, repair_profile(taper=4, max_burst=8, bank=1), 2, random_bursts(rng, 2, num_rx, n, 6)),
    ]
    return frames


def chirp_samples(rng, frame, c, num_rx, n):
    """ADC samples (channel, sample) of chirp c: DC, a tone and noise, then the bursts."""
    k = np.arange(n)
    re = np.zeros((num_rx, n))
    im = np.zeros((num_rx, n))
    for x in range(num_rx):
        tone = 900 * np.exp(2j * np.pi * (0.11 * k + 0.3 * x + 0.05 * c))
        dc = 300 * (x - num_rx / 2)
        re[x] = tone.real + dc + rng.normal(0, 60, n)
        im[x] = tone.imag - dc + rng.normal(0, 60, n)
    # The tone on the first channel wobbles in magnitude, the quarter-rate one on the next does not
    if frame.strong is not None:
        x, first_chirp, first = frame.strong
        if c >= first_chirp:
            start = first if c == first_chirp else 0
            tone = 9000 * np.exp(2j * np.pi * 0.23 * k[start:])
            re[x, start:] = tone.real
            im[x, start:] = tone.imag
            steady = 9000 * np.exp(2j * np.pi * 0.25 * k[start:])
            re[x + 1, start:] = steady.real
            im[x + 1, start:] = steady.imag
    for chirp, x, first, length in frame.bursts:
        for i in range(length):
            cc, kk = divmod(first + i, n)
            if chirp + cc == c:
                sweep = 30000 * np.exp(1j * (0.04 * i * i + 0.3 * x))
                re[x, kk], im[x, kk] = sweep.real, sweep.imag
    re = np.clip(np.floor(re + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(im + 0.5), -32768, 32767).astype(np.int64)
    return re, im


def main():
    out = Path(sys.argv[1])
    num_rx = int(sys.argv[2])
    range_max = int(sys.argv[3])
    rng = np.random.default_rng(20261221)

    windows = [rng.integers(0, 32769, range_max), rng.integers(0, 40000, range_max)]
    windows[1][::97] = 0xFFFF  # gains near two, so the window clips
    with open(out / "window.txt", "w") as handle:
        for bank in windows:
            handle.write("".join(f"{int(w):x}\n" for w in bank))

    state = RepairState(num_rx)
    pending = None  # frame whose burst runs on into the next frame
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as want:
        for frame in scenario(rng, num_rx):
            profile = frame.profile
            n = profile.n
            if frame.fresh:
                state.reset()
            stim.write(f"frame {frame.number} {frame.slot} {profile.n_log2} {profile.rwin_bank} {profile.repair_en} "
                       f"{profile.repair_thresh} {profile.repair_taper} {profile.repair_max_burst} {frame.chirps} "
                       f"{frame.gap_percent} {frame.ready_percent} {' '.join(str(v) for v in frame.reset_at)}\n")
            runs = zeroed = 0
            strong_zeroed = wobbly_zeroed = 0
            for c in range(frame.chirps):
                x_re, x_im = chirp_samples(rng, frame, c, num_rx, n)
                if pending is not None and c == 0:
                    x_re, x_im = carry_burst(pending, x_re, x_im, n)
                y_re, y_im, _, _, y_clip = dc_remove(x_re, x_im, profile.n_log2)
                repaired = state.chirp(y_re, y_im, profile)
                gain = repaired.gain if profile.repair_en else None
                z_re, z_im, z_clip = repair_window(y_re, y_im, gain, windows[profile.rwin_bank])
                overflow = int(bool(np.any(y_clip) or np.any(z_clip)))
                runs += repaired.runs
                zeroed += repaired.zeroed_count
                if frame.strong is not None:
                    strong_zeroed += int(np.count_nonzero(repaired.zeroed[frame.strong[0] + 1]))
                    wobbly_zeroed += int(np.count_nonzero(repaired.zeroed[frame.strong[0]]))
                for pair in range(num_rx // 2):
                    a, b = 2 * pair, 2 * pair + 1
                    stim.write(f"pair {x_re[a].sum()} {x_re[b].sum()} {x_im[a].sum()} {x_im[b].sum()}\n")
                    for k in range(n):
                        stim.write(f"{x_re[a, k]} {x_im[a, k]} {x_re[b, k]} {x_im[b, k]}\n")
                        last = int(pair == num_rx // 2 - 1 and k == n - 1)
                        want.write(f"out {frame.number} {c} {pair} {k} {z_re[a, k]} {z_im[a, k]} {z_re[b, k]} "
                                   f"{z_im[b, k]} {overflow} {last}\n")
            want.write(f"count {frame.number} {frame.slot} {runs} {zeroed}\n")
            if frame.strong is not None:
                print(f"frame {frame.number}: strong steady target zeroed for {strong_zeroed} samples, wobbling "
                      f"target for {wobbly_zeroed}, repair_max_burst {profile.repair_max_burst}")
                if strong_zeroed != profile.repair_max_burst:
                    raise SystemExit("steady strong target not zeroed for exactly repair_max_burst samples")
            last = [b for b in frame.bursts if b[0] == frame.chirps - 1 and b[2] + b[3] > n]
            pending = (last[0][1], last[0][2] + last[0][3] - n) if last else None
        stim.write("end\n")


def carry_burst(pending, x_re, x_im, n):
    """Continue a burst from the previous frame's last chirp into sample 0 on."""
    x, length = pending
    x_re, x_im = x_re.copy(), x_im.copy()
    x_re[x, :length] = 25000
    x_im[x, :length] = -25000
    return x_re, x_im


if __name__ == "__main__":
    main()
