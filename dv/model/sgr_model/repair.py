"""Interference repair: burst detection against a running envelope, zeroing and taper gains."""

import math
from dataclasses import dataclass

import numpy as np

NORMAL, BURST, TRACK = 0, 1, 2
GAIN_ONE = 32768
TAPER_MAX = 32
FAR = 64  # samples since the last zeroed sample, past any taper
ENVELOPE_MAX = (1 << 24) - 1


def taper_gain(k, j):
    """c(K, j) of the raised-cosine taper."""
    return math.floor(16384 * (1 - math.cos(math.pi * j / (k + 1))) + 0.5)


def taper_table():
    """c(K, j) for 1 <= j <= K <= 32 as an array indexed [K][j], zero elsewhere."""
    table = np.zeros((TAPER_MAX + 1, TAPER_MAX + 1), dtype=np.int64)
    for k in range(1, TAPER_MAX + 1):
        for j in range(1, k + 1):
            table[k, j] = taper_gain(k, j)
    return table


TAPER = taper_table()


def magnitude(y_re, y_im):
    """max(|I|, |Q|) + min(|I|, |Q|) / 2, rounded down."""
    a = np.abs(np.asarray(y_re, dtype=np.int64))
    b = np.abs(np.asarray(y_im, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


@dataclass
class ChirpRepair:
    """Outcome of one chirp, arrays shaped (channel, sample)."""

    gain: np.ndarray
    zeroed: np.ndarray
    runs: int  # runs started in this chirp
    zeroed_count: int


class RepairState:
    """Saved state of every receive channel between its chirps.

    since is the number of samples after the last zeroed sample at the end of
    the previous chirp (0 when that chirp ended zeroed), capped at FAR.
    """

    def __init__(self, num_rx):
        self.num_rx = num_rx
        self.reset()

    def reset(self):
        count = self.num_rx
        self.valid = np.zeros(count, dtype=bool)
        self.envelope = np.zeros(count, dtype=np.int64)
        self.mode = np.full(count, NORMAL, dtype=np.int64)
        self.burst = np.zeros(count, dtype=np.int64)
        self.since = np.full(count, FAR, dtype=np.int64)

    def copy(self):
        other = RepairState(self.num_rx)
        for name in ("valid", "envelope", "mode", "burst", "since"):
            setattr(other, name, getattr(self, name).copy())
        return other

    def chirp(self, y_re, y_im, profile, channels=None):
        """Repair one chirp of the given channels (all by default). Returns a ChirpRepair.

        y_re, y_im are (channel, sample) after DC removal.
        """
        y_re = np.atleast_2d(np.asarray(y_re, dtype=np.int64))
        y_im = np.atleast_2d(np.asarray(y_im, dtype=np.int64))
        rows = np.arange(self.num_rx) if channels is None else np.asarray(channels)
        count, n = y_re.shape
        if not profile.repair_en:
            self.valid[rows] = False
            return ChirpRepair(np.full((count, n), GAIN_ONE, dtype=np.int64), np.zeros((count, n), dtype=bool), 0, 0)
        taper = int(profile.repair_taper)
        if taper > TAPER_MAX:
            raise ValueError(f"repair_taper {taper} is past {TAPER_MAX}")
        limit = int(profile.repair_max_burst)
        mag = magnitude(y_re, y_im)
        scaled = int(profile.repair_thresh) * mag

        # seed channels without a saved state from their own sample 0
        valid = self.valid[rows]
        envelope = np.where(valid, self.envelope[rows], scaled[:, 0])
        mode = np.where(valid, self.mode[rows], NORMAL)
        burst = np.where(valid, self.burst[rows], 0)
        since = np.where(valid, self.since[rows], FAR)

        # sample by sample, every channel in step
        zeroed = np.zeros((count, n), dtype=bool)
        runs = 0
        for i in range(n):
            hit = 16 * mag[:, i] > envelope
            may_zero = mode != TRACK
            zero = hit & may_zero & (burst < limit)
            runs += int(np.count_nonzero(zero & (burst == 0)))
            envelope = np.where(zero, envelope, (15 * envelope + scaled[:, i]) >> 4)
            burst = np.where(zero, burst + 1, 0)
            mode = np.where(zero, BURST, np.where(hit, TRACK, NORMAL))
            zeroed[:, i] = zero

        gain = self._gains(zeroed, since, taper)
        index = np.arange(n)
        last = np.max(np.where(zeroed, index, -1 - since[:, None]), axis=1)
        self.valid[rows] = True
        self.envelope[rows] = envelope
        self.mode[rows] = mode
        self.burst[rows] = burst
        self.since[rows] = np.minimum(n - 1 - last, FAR)
        return ChirpRepair(gain, zeroed, runs, int(np.count_nonzero(zeroed)))

    @staticmethod
    def _gains(zeroed, since, taper):
        count, n = zeroed.shape
        index = np.broadcast_to(np.arange(n), (count, n))

        # distance after the last zeroed sample, the previous chirp's included
        before = np.where(zeroed, index, -1 - since[:, None])
        before = np.maximum.accumulate(before, axis=1)
        trailing = np.empty((count, n), dtype=np.int64)
        trailing[:, 0] = since + 1
        trailing[:, 1:] = index[:, 1:] - before[:, :-1]

        # distance to the next zeroed sample of this chirp
        after = np.where(zeroed, index, n + FAR)
        after = np.minimum.accumulate(after[:, ::-1], axis=1)[:, ::-1]
        leading = np.full((count, n), FAR, dtype=np.int64)
        leading[:, :-1] = after[:, 1:] - index[:, :-1]

        gain = np.full((count, n), GAIN_ONE, dtype=np.int64)
        for distance in (trailing, leading):
            inside = (distance >= 1) & (distance <= taper)
            gain = np.where(inside, np.minimum(gain, TAPER[taper, np.clip(distance, 0, TAPER_MAX)]), gain)
        return np.where(zeroed, 0, gain)


@dataclass
class FrameRepair:
    gain: np.ndarray  # (chirp, rx, sample)
    zeroed: np.ndarray
    runs: int
    zeroed_count: int


def repair_frame(y_re, y_im, profile, state):
    """Repair every chirp of a frame in order, carrying state. y is (chirp, rx, sample)."""
    chirps, num_rx, n = np.shape(y_re)
    gain = np.full((chirps, num_rx, n), GAIN_ONE, dtype=np.int64)
    zeroed = np.zeros((chirps, num_rx, n), dtype=bool)
    runs = count = 0
    for c in range(chirps):
        out = state.chirp(y_re[c], y_im[c], profile)
        gain[c], zeroed[c] = out.gain, out.zeroed
        runs += out.runs
        count += out.zeroed_count
    return FrameRepair(gain, zeroed, runs, count)
