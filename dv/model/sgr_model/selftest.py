"""Self-checks of the model on fixed seeds, runnable without pytest."""

import math
import time
import traceback
from fractions import Fraction

import numpy as np

from . import bfp, compare, fixed, ingress, stages, traffic
from .chain import run_frame, run_recording
from .fft import TWIDDLE_IM, TWIDDLE_RE, fft, fft_masks, reference_fft, to_natural
from .params import Build, Profile, Tables, hann_window, map_entry
from .reference import Target, float_chain, requirement_figures, synth_samples


class CheckError(AssertionError):
    pass


def expect(condition, message):
    if not condition:
        raise CheckError(message)


# FIXED POINT

def check_round():
    rng = np.random.default_rng(11)
    values = rng.integers(-(1 << 40), 1 << 40, 4000)
    for shift in range(0, 20):
        got = fixed.round(values, shift)
        for x, y in zip(values[:200], got[:200]):
            exact = Fraction(int(x), 1 << shift)
            floor = math.floor(exact)
            rest = exact - floor
            want = floor + (1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2) else 0)
            expect(int(y) == want, f"round({x}, {shift}) = {y}, want {want}")
    expect(fixed.round(5, 1) == 2 and fixed.round(7, 1) == 4 and fixed.round(-5, 1) == -2, "half to even")
    expect(fixed.round(-3, 1) == -2 and fixed.round(3, 0) == 3, "small cases")


def check_sat_and_cmul():
    expect(fixed.sat16(40000) == (32767, True) and fixed.sat16(-32768) == (-32768, False), "sat16 edges")
    y, clipped = fixed.sat16(np.array([-40000, -32768, 0, 32767, 32768]))
    expect(list(y) == [-32768, -32768, 0, 32767, 32767] and list(clipped) == [True, False, False, False, True],
           "sat16 array")
    rng = np.random.default_rng(12)
    a = rng.integers(-32768, 32768, (4, 500))
    re, im, clipped = fixed.cmul(a[0], a[1], a[2], a[3], 14)
    exact_re = fixed.round(a[0] * a[2] - a[1] * a[3], 14)
    exact_im = fixed.round(a[0] * a[3] + a[1] * a[2], 14)
    expect(np.array_equal(re, np.clip(exact_re, -32768, 32767)), "cmul re")
    expect(np.array_equal(im, np.clip(exact_im, -32768, 32767)), "cmul im")
    expect(np.array_equal(clipped, (np.abs(exact_re + 0.5) > 32767.5) | (np.abs(exact_im + 0.5) > 32767.5)),
           "cmul clip flag")
    expect(fixed.cmul(-32768, 0, 16384, 0, 14)[:2] == (-32768, 0), "cmul by one is exact")


def check_twiddles():
    expect(TWIDDLE_RE[0] == 16384 and TWIDDLE_IM[0] == 0, "W[0]")
    expect(TWIDDLE_RE[256] == 0 and TWIDDLE_IM[256] == -16384, "W[256]")
    expect(TWIDDLE_RE[128] == 11585 and TWIDDLE_IM[128] == -11585, "W[128]")


# FFT

def check_fft_transcription(quick):
    rng = np.random.default_rng(21)
    top = 8 if quick else 10
    for nlog2 in range(1, top + 1):
        n = 1 << nlog2
        batch = 6 if nlog2 < 9 else 2
        re = rng.integers(-32768, 32768, (batch, n))
        im = rng.integers(-32768, 32768, (batch, n))
        scale = int(rng.integers(0, 1 << nlog2))
        got_re, got_im, flags = fft(re, im, nlog2, scale)
        for b in range(batch):
            want_re, want_im, want_flag = reference_fft(re[b], im[b], nlog2, scale)
            expect(np.array_equal(got_re[b], want_re) and np.array_equal(got_im[b], want_im),
                   f"fft {n} points scale {scale:#x} row {b} differs from the transcription")
            expect(bool(flags[b]) == want_flag, f"fft {n} overflow flag row {b}")


def check_fft_masks():
    rng = np.random.default_rng(23)
    for nlog2 in range(1, 11):
        n = 1 << nlog2
        masks = rng.integers(0, 1 << 10, (3, 4))
        masks[0, 0] = 0
        masks[0, 1] = (1 << nlog2) - 1
        level = rng.integers(1, 32768, (3, 4, 1))
        re = rng.integers(-level, level + 1, (3, 4, n))
        im = rng.integers(-level, level + 1, (3, 4, n))
        got_re, got_im, flags = fft_masks(re, im, nlog2, masks)
        for row in np.ndindex(masks.shape):
            want_re, want_im, want_flag = fft(re[row], im[row], nlog2, int(masks[row]))
            expect(np.array_equal(got_re[row], want_re) and np.array_equal(got_im[row], want_im),
                   f"fft_masks {n} points mask {int(masks[row]):#x} differs from fft")
            expect(bool(flags[row]) == want_flag, f"fft_masks {n} overflow flag mask {int(masks[row]):#x}")


def check_fft_against_numpy():
    rng = np.random.default_rng(22)
    for nlog2 in range(2, 11):
        n = 1 << nlog2
        full = (1 << nlog2) - 1
        re = rng.integers(-16000, 16001, (8, n))
        im = rng.integers(-16000, 16001, (8, n))
        out_re, out_im, flags = fft(re, im, nlog2, full)
        out_re, out_im = to_natural(out_re, out_im, nlog2)
        want = np.fft.fft(re + 1j * im, axis=-1) / n
        error = np.max(np.abs(out_re + 1j * out_im - want))
        expect(not flags.any(), f"fft {n} clipped with full scaling")
        expect(error < 0.5 * nlog2 + 1.0, f"fft {n} error {error:.2f} LSB against numpy")

        # energy relation under the schedule, unscaled stages included
        scale = full & 0x2AA | 0x1
        out_re, out_im, flags = fft(re // 64, im // 64, nlog2, scale)
        shifts = bin(scale & full).count("1")
        energy_in = float(np.sum((re // 64) ** 2 + (im // 64) ** 2)) * n / 4.0 ** shifts
        energy_out = float(np.sum(out_re ** 2 + out_im ** 2))
        expect(not flags.any(), f"fft {n} clipped at low level")
        expect(abs(energy_out / energy_in - 1.0) < 0.02, f"fft {n} energy ratio {energy_out / energy_in:.4f}")


def check_fft_order_and_overflow():
    for nlog2 in (3, 6, 9):
        n = 1 << nlog2
        re = np.zeros(n, dtype=np.int64)
        im = np.zeros(n, dtype=np.int64)
        re[1] = 8192
        out_re, out_im, flag = fft(re, im, nlog2, 0)
        nat_re, nat_im = to_natural(out_re, out_im, nlog2)
        k = np.arange(n)
        want = 8192 * np.exp(-2j * np.pi * k / n)
        expect(not flag and np.max(np.abs(nat_re + 1j * nat_im - want)) < 2.0, f"fft {n} impulse response")
        dc = np.full(n, 32767)
        expect(fft(dc, dc * 0, nlog2, 0)[2], f"fft {n} full-scale DC must clip unscaled")
        expect(not fft(dc, dc * 0, nlog2, (1 << nlog2) - 1)[2], f"fft {n} full-scale DC must not clip scaled")


# STAGES

def check_dc_window():
    re = np.full((2, 3, 128), 1000, dtype=np.int64)
    im = np.full((2, 3, 128), -7, dtype=np.int64)
    re[0, 0, 0] = 1001
    window = np.full(1024, 32768)
    z_re, z_im, dc_re, dc_im, flags = stages.dc_window(re, im, 7, window)
    expect(dc_re[0, 0] == 1000 and dc_im[0, 0] == -7 and not flags.any(), "DC estimate")
    expect(z_re[0, 0, 0] == 1 and np.all(z_re[1] == 0) and np.all(z_im == 0), "DC removal")
    big = np.full((1, 1, 128), 32767, dtype=np.int64)
    big[0, 0, :64] = -32768
    flags = stages.dc_window(big, big * 0, 7, window)[4]
    expect(not flags[0, 0], "half-scale swing after DC removal fits")
    flags = stages.dc_window(big, big * 0, 7, np.full(1024, 65535))[4]
    expect(flags[0, 0], "window gain near two must clip")


def check_cube_layout():
    build = Build(num_rx=4)
    loops, n = 32, 128
    chirps = loops * build.num_tx
    c, x, k = np.meshgrid(np.arange(chirps), np.arange(4), np.arange(n), indexing="ij")
    cube_re, cube_im = stages.range_cube(c, k, build.num_tx)
    for r, loop, v in ((0, 0, 0), (5, 3, 47), (127, 31, 13)):
        m, rx = divmod(v, build.num_rx)
        expect(cube_re[r, loop, v] == loop * build.num_tx + m and cube_im[r, loop, v] == r, "cube index")
        # byte address of the same sample from the plane layout
        expect(stages.cube_address(r, loop, v, loops, build.num_vch)
               == r * loops * build.num_vch * 4 + ((loop * build.num_tx + m) * build.num_rx + rx) * 4, "address")
    data = stages.pack_samples(np.array([-1, 2]), np.array([3, -32768]))
    expect(data == bytes([0xFF, 0xFF, 3, 0, 2, 0, 0, 0x80]), "sample byte order")
    back = stages.unpack_samples(data, (2,))
    expect(list(back[0]) == [-1, 2] and list(back[1]) == [3, -32768], "unpack")


def _brute_cfar_cell(power, r, d, profile):
    """One cell by the text of the rule, with Python ints and a full sort."""
    rows, loops = len(power), len(power[0])
    p = power[r][d]
    passed = True
    estimates = []
    if profile.cfar_doppler_en:
        left = [power[r][(d - profile.cfar_gd - i) % loops] for i in range(1, profile.cfar_td + 1)]
        right = [power[r][(d + profile.cfar_gd + i) % loops] for i in range(1, profile.cfar_td + 1)]
        s = {0: sum(left) + sum(right), 1: 2 * max(sum(left), sum(right)),
             2: 2 * min(sum(left), sum(right))}[profile.cfar_mode]
        td = profile.cfar_alpha_d * s // 256
        passed = passed and p > td
        estimates.append(td)
    if profile.cfar_range_en:
        lead = [r - profile.cfar_gr - i for i in range(1, profile.cfar_tr + 1)]
        trail = [r + profile.cfar_gr + i for i in range(1, profile.cfar_tr + 1)]
        sides = [side for side in (lead, trail) if all(0 <= row < rows for row in side)]
        cells = sorted(power[row][d] for side in sides for row in side)
        k = profile.cfar_os_k if len(sides) == 2 else (profile.cfar_os_k + 1) // 2
        tr = profile.cfar_alpha_r * cells[k - 1] // 256
        passed = passed and p > tr
        estimates.append(tr)
    if profile.cfar_peak_en:
        for a in (-1, 0, 1):
            for b in (-1, 0, 1):
                row, col = r + a, (d + b) % loops
                if (a, b) == (0, 0) or not 0 <= row < rows:
                    continue
                earlier = (row, col) < (r, d)
                passed = passed and (p > power[row][col] if earlier else p >= power[row][col])
    noise = min(max(estimates), (1 << 32) - 1) if estimates else 0
    return passed, noise


def _brute_cfar(power, profile):
    rows = power.tolist()
    cells = [[_brute_cfar_cell(rows, r, d, profile) for d in range(power.shape[1])] for r in range(power.shape[0])]
    return (np.array([[c[0] for c in row] for row in cells]), np.array([[c[1] for c in row] for row in cells]))


def _cfar_profiles(rng, count):
    """Random valid profiles over every mode and enable combination."""
    for index in range(count):
        enables = index % 8
        n_log2 = 7 if index % 3 else 8
        tr = int(rng.integers(1, 17))
        yield Profile(n_log2=n_log2, l_log2=5, cfar_doppler_en=enables & 1, cfar_range_en=(enables >> 1) & 1,
                      cfar_peak_en=(enables >> 2) & 1, cfar_mode=(index // 8) % 3,
                      cfar_gd=int(rng.integers(0, 5)), cfar_td=int(rng.integers(1, 12)),
                      cfar_gr=int(rng.integers(0, 5)), cfar_tr=tr, cfar_os_k=int(rng.integers(1, 2 * tr + 1)),
                      cfar_alpha_d=int(rng.integers(0, 1 << 10)), cfar_alpha_r=int(rng.integers(0, 1 << 12)))


def check_cfar():
    rng = np.random.default_rng(31)

    # every mode and enable combination against the brute-force rule
    for index, profile in enumerate(_cfar_profiles(rng, 24)):
        expect(profile.is_valid(Build()), f"profile {index} not valid")
        power = rng.integers(0, 1 << int(rng.integers(2, 33)), (profile.n, profile.loops))
        if index % 4 == 0:
            power = rng.integers(0, 3, (profile.n, profile.loops))  # many ties
        if index % 5 == 0:
            power[:, :3] = (1 << 32) - 1
        detected, noise, _ = stages.cfar(power, profile)
        want_detected, want_noise = _brute_cfar(power, profile)
        bad = np.argwhere((detected != want_detected) | (noise != want_noise))
        expect(len(bad) == 0, f"CFAR profile {index} {profile.cfar_doppler_en}{profile.cfar_range_en}"
               f"{profile.cfar_peak_en} mode {profile.cfar_mode}: cell {bad[:1].tolist()} differs")

    # no test enabled: every cell, noise 0
    power = rng.integers(0, 1 << 20, (128, 32))
    detected, noise, _ = stages.cfar(power, Profile(n_log2=7, l_log2=5, cfar_doppler_en=0))
    expect(detected.all() and not noise.any(), "CFAR disabled passes every cell")

    # GO and SO against CA on one edge: a step in the row
    profile = Profile(n_log2=7, l_log2=5, cfar_gd=0, cfar_td=2, cfar_alpha_d=256)
    row = np.zeros((128, 32), dtype=np.int64)
    row[:, 16:] = 100
    thresholds = [stages.cfar(row, profile.copy(cfar_mode=mode))[2].doppler_threshold[0, 15] for mode in (0, 1, 2)]
    expect(thresholds == [200, 400, 0], f"CA, GO, SO thresholds at a step {thresholds}")

    # range edge: one side, rank halved rounding up
    profile = Profile(n_log2=7, l_log2=5, cfar_doppler_en=0, cfar_range_en=1, cfar_gr=1, cfar_tr=3, cfar_os_k=5,
                      cfar_alpha_r=256)
    power = np.zeros((128, 32), dtype=np.int64)
    power[:, 0] = np.arange(128) * 10
    x = stages.cfar(power, profile)[2].order_statistic[:, 0]
    want = {0: 40, 3: 70, 4: 70, 5: 80, 123: 1260, 124: 1220, 127: 1250}
    expect(all(x[r] == value for r, value in want.items()), f"edge ranks {[int(x[r]) for r in want]}")

    # plateaus: one cell each, except a plateau across the Doppler wrap, where the
    # rule as written passes the first cell on each side of the wrap
    profile = Profile(n_log2=7, l_log2=5, cfar_doppler_en=0, cfar_peak_en=1)
    power = np.zeros((128, 32), dtype=np.int64)
    power[10:12, 30:32] = 50
    power[10:12, 0:2] = 50
    power[0, 5] = power[0, 6] = 9
    power[127, 7] = power[126, 7] = 9
    cells = [tuple(int(i) for i in c) for c in np.argwhere(stages.cfar(power, profile)[0] & (power > 0))]
    expect(cells == [(0, 5), (10, 0), (10, 30), (126, 7)], f"plateau cells {cells}")

    # profile check of the range test
    base = Profile(cfar_range_en=1, cfar_tr=4, cfar_os_k=8)
    expect(base.is_valid(Build()), "os_k = 2 tr is valid")
    expect(not base.copy(cfar_os_k=9).is_valid(Build()) and not base.copy(cfar_os_k=0).is_valid(Build()), "os_k")
    expect(not base.copy(cfar_tr=0, cfar_os_k=0).is_valid(Build()), "tr 0 with the range test")
    expect(base.copy(cfar_range_en=0, cfar_tr=0, cfar_os_k=0).is_valid(Build()), "range test off")

    # caps, list order and dropped count
    huge = np.full((128, 32), (1 << 32) - 1)
    both = Profile(n_log2=7, l_log2=5, cfar_range_en=1, cfar_tr=2, cfar_os_k=1, cfar_alpha_d=65535,
                   cfar_alpha_r=65535)
    expect(stages.cfar(huge, both)[1].max() == (1 << 32) - 1, "noise saturates at 32 bits")
    power = rng.integers(0, 1 << 20, (128, 32))
    profile = Profile(n_log2=7, l_log2=5, cfar_gd=1, cfar_td=3, cfar_alpha_d=40)
    detected, noise, _ = stages.cfar(power, profile)
    kept, dropped = stages.detection_list(detected, power, noise, 3)
    rows = [(det.range_bin, det.doppler_bin) for det in kept]
    expect(rows == sorted(rows) and dropped == int(detected.sum()) - 3, "list order and dropped count")
    every = np.ones((1024, 256), dtype=bool)
    zero = np.zeros((1024, 256), dtype=np.int64)
    expect(stages.detection_list(every, zero, zero, 4096)[1] == 0xFFFF, "dropped count saturates")


def _brute_maxima(q):
    rows, cols = q.shape
    mask = np.zeros(q.shape, dtype=bool)
    for ke in range(rows):
        for ka in range(cols):
            scan = ke * cols + ka
            ok = True
            for de in (-1, 0, 1):
                for da in (-1, 0, 1):
                    if de == 0 and da == 0:
                        continue
                    ne, na = (ke + de) % rows, (ka + da) % cols
                    other = q[ne, na]
                    ok &= q[ke, ka] > other if ne * cols + na < scan else q[ke, ka] >= other
            mask[ke, ka] = ok
    return mask


def check_peaks():
    rng = np.random.default_rng(41)
    for trial in range(4):
        q = rng.integers(0, 4, (16, 64))
        expect(np.array_equal(stages.local_maxima(q), _brute_maxima(q)), f"local maxima trial {trial}")
    q = np.zeros((16, 64), dtype=np.int64)
    peaks = stages.find_peaks(q, 0)
    expect(len(peaks) == 1 and (peaks[0].ke, peaks[0].ka) == (0, 0), "flat spectrum has one peak at scan 0")
    q[3, 10] = q[3, 11] = 100
    peaks = stages.find_peaks(q, 0)
    expect(len(peaks) == 1 and (peaks[0].ke, peaks[0].ka) == (3, 10), "plateau peak at its lowest scan index")
    q[12, 60] = 100
    expect(len(stages.find_peaks(q, 0)) == 1, "second peak must exceed the first shifted")
    peaks = stages.find_peaks(q, 1)
    expect([(p.ke, p.ka) for p in peaks] == [(3, 10), (12, 60)], "tie between peaks by scan index")
    expect(peaks[0].azimuth == 10 * 256 + 128 and peaks[1].azimuth == -4 * 256, "interpolation at plateau")
    expect(peaks[1].elevation == -4 * 256, "elevation sign")
    q[12, 60] = 50
    expect(len(stages.find_peaks(q, 1)) == 1 and len(stages.find_peaks(q, 2)) == 2, "second peak ratio rule")
    expect([p.q for p in stages.find_peaks(np.zeros((16, 64)), 0)] == [0], "zero spectrum still has one peak")
    expect(stages.interpolate(90, 100, 90) == 0 and stages.interpolate(80, 100, 90) == 42, "offset floor")
    expect(stages.interpolate(90, 100, 80) == -42 and stages.interpolate(0, 100, 100) == 128, "offset sign")


def check_angle():
    build = Build(num_rx=4)
    vch = build.num_vch
    chan_map = np.array([map_entry(v // 16, v % 16) for v in range(vch)])
    cal_re = np.full(vch, 16384)
    cal_im = np.zeros(vch, dtype=np.int64)
    column = chan_map & 0x3F
    row = (chan_map >> 8) & 0xF
    wave = 20000 * np.exp(2j * np.pi * (6 * column / 64 + 2 * row / 16))
    profile = Profile(az_scale=0x3F, el_scale=0x0, peak_ratio_shift=4)
    results = stages.angle(np.round(wave.real)[None], np.round(wave.imag)[None], cal_re, cal_im, chan_map, profile)
    peak = results[0].peaks[0]
    expect((peak.ke, peak.ka) == (2, 6) and not results[0].overflow, f"plane wave peak at {peak}")

    # highest channel wins a shared cell
    snap_re = np.zeros((1, vch), dtype=np.int64)
    snap_re[0, 3] = 100
    snap_re[0, 40] = 200
    shared = chan_map.copy()
    shared[40] = shared[3]
    grid_re = stages.angle_grid(snap_re, snap_re * 0, cal_re, cal_im, shared)[0]
    expect(grid_re[0, 0, 3] == 200, "highest channel wins")
    invalid = shared.copy()
    invalid[40] &= 0x7FFF
    grid_re = stages.angle_grid(snap_re, snap_re * 0, cal_re, cal_im, invalid)[0]
    expect(grid_re[0, 0, 3] == 100, "invalid entry skipped")
    loud = np.full((1, vch), 32767)
    overflow = stages.angle_grid(loud, loud, np.full(vch, 32767), np.full(vch, 32767), chan_map)[2]
    expect(overflow[0], "calibration clip flagged")


def check_lg_and_records():
    expect(stages.lg(0) == 0 and stages.lg(1) == 0 and stages.lg(2) == 16 and stages.lg(3) == 24, "lg small")
    expect(stages.lg(0xFFFFFFFF) == 511 and stages.lg(0x80000000) == 496, "lg large")
    expect(stages.snr(100, 1000) == 0 and stages.snr(1 << 20, 1 << 10) == 160, "snr")
    det = stages.Detection(1000, 200, 1 << 20, 1 << 10)
    result = stages.AngleResult([stages.Peak(0, 0, 9, -300, 5), stages.Peak(1, 1, 8, 7, -8)], True)
    words = stages.records([det], [result])
    expect(words[0] == [1000 | 200 << 16 | stages.FLAG_HAS_SECOND | stages.FLAG_ANGLE_OVERFLOW,
                        (-300 & 0xFFFF) | 5 << 16, 160, 1 << 20], f"first record {words[0]}")
    expect(words[1][0] == 1000 | 200 << 16 | 1 << 24 | stages.FLAG_ANGLE_OVERFLOW, "second record")
    head = stages.header(0x1234, 2, 1, 0, stages.error_mask("slot_error"), Profile(n_log2=9, l_log2=7), 5)
    expect(head == [0x1234, 2, 1, 0, 4, 0x79, 5, 0x48535253], f"header {head}")
    expect(stages.pack_words([stages.HEADER_MAGIC]) == b"SRSH", "magic in memory order")


def check_ring():
    ring = stages.Ring(96)
    ring.place(bytes(range(48)))
    expect(ring.pointer == 48, "pointer after one frame")
    pieces = ring.place(bytes(range(100, 164)))
    expect(pieces == [(48, 48), (0, 16)] and ring.pointer == (1 << 31 | 16), f"wrap {pieces} {ring.pointer:#x}")
    expect(ring.data[0] == 148 and ring.data[47] == 47 and ring.data[95] == 147, "ring contents")
    ring.place(bytes(80))
    expect(ring.pointer == 0, "exact end toggles the wrap bit back")


def check_traffic():
    build = Build()
    raw = Profile(n_log2=9, l_log2=5)
    packed = raw.copy(compress=1)
    beats = traffic.frame_beats(raw, build, kept=10, records=13)
    expect(beats == [393216, 512 * (768 + 4), 1 + 7, 393216, 240], f"raw frame {beats}")
    beats = traffic.frame_beats(packed, build, kept=10, records=13)
    expect(beats == [196608, 512 * (384 + 4), 1 + 7, 196608, 120], f"compressed frame {beats}")
    small = traffic.frame_beats(Profile(n_log2=7, l_log2=8), Build(num_rx=4), kept=1, records=0)
    expect(small == [128 * 1536, 128 * (1536 + 32), 1, 128 * 1536, 6], f"rx4 frame {small}")

    # header at 16 mod 32 shares a beat on each side
    expect(traffic.ring_beats(16, 0) == 2 and traffic.ring_beats(16, 1) == 3 and traffic.ring_beats(16, 2) == 4,
           "ring beats at a half-beat offset")
    expect(traffic.ring_beats(0, 1) == 2 and traffic.ring_beats(0, 2) == 2 and traffic.ring_beats(4096, 3) == 3,
           "ring beats at a whole-beat offset")
    frames = [traffic.FrameTraffic(raw, 3, 3), traffic.FrameTraffic(raw, 1, 1), traffic.FrameTraffic(raw, 2, 2)]
    totals = traffic.run_beats(frames, build)
    expect(totals[traffic.POINT_CLOUD] == 3 + 3 + 2 and totals[traffic.SNAPSHOT] == 6 * 24, f"three frames {totals}")


# INTERFERENCE REPAIR

def _brute_repair(chirps, profiles):
    """One channel through a list of chirps [(I list, Q list)], by the text of the rules.

    Positions are counted over the whole stream, and the stream restarts
    after a chirp with repair off. Returns (gains per chirp, runs, zeroed).
    """
    gains = []
    runs = zeroed_total = 0
    state = None
    zeros = []  # stream positions of zeroed samples since the last restart
    position = 0
    for (i_list, q_list), profile in zip(chirps, profiles):
        n = len(i_list)
        if not profile.repair_en:
            gains.append([32768] * n)
            state, zeros = None, []
            position += n
            continue
        mags = [max(abs(i), abs(q)) + min(abs(i), abs(q)) // 2 for i, q in zip(i_list, q_list)]
        if state is None:
            state = ["NORMAL", profile.repair_thresh * mags[0], 0]
        start = position
        for m in mags:
            mode, envelope, b = state
            t = profile.repair_thresh * m
            if mode == "TRACK":
                state = ["TRACK" if 16 * m > envelope else "NORMAL", (15 * envelope + t) // 16, 0]
            elif 16 * m > envelope and b < profile.repair_max_burst:
                if b == 0:
                    runs += 1
                zeros.append(position)
                state = ["BURST", envelope, b + 1]
            elif 16 * m > envelope:
                state = ["TRACK", (15 * envelope + t) // 16, 0]
            else:
                state = ["NORMAL", (15 * envelope + t) // 16, 0]
            position += 1
        k = profile.repair_taper
        chirp_gains = []
        for p in range(start, position):
            if p in zeros:
                chirp_gains.append(0)
                zeroed_total += 1
                continue
            gain = 32768
            earlier = [z for z in zeros if z < p]
            later = [z for z in zeros if p < z < position]
            for j in ([p - max(earlier)] if earlier else []) + ([min(later) - p] if later else []):
                if 1 <= j <= k:
                    gain = min(gain, math.floor(16384 * (1 - math.cos(math.pi * j / (k + 1))) + 0.5))
            chirp_gains.append(gain)
        gains.append(chirp_gains)
    return gains, runs, zeroed_total


def _repair_stream(state, chirps_re, chirps_im, profiles):
    """Run chirps (chirp, channel, sample) through a RepairState. Returns (gains, runs, zeroed)."""
    gains, runs, zeroed = [], 0, 0
    for c, profile in enumerate(profiles):
        out = state.chirp(chirps_re[c], chirps_im[c], profile)
        gains.append(out.gain)
        runs += out.runs
        zeroed += out.zeroed_count
    return np.array(gains), runs, zeroed


def _bursty(rng, chirps, channels, n, level=300, bursts=3):
    re = rng.integers(-level, level + 1, (chirps, channels, n))
    im = rng.integers(-level, level + 1, (chirps, channels, n))
    for c in range(chirps):
        for x in range(channels):
            for _ in range(int(rng.integers(0, bursts + 1))):
                at, length = int(rng.integers(0, n)), int(rng.integers(1, 40))
                re[c, x, at:at + length] = rng.integers(-32768, 32768, len(re[c, x, at:at + length]))
                im[c, x, at:at + length] = rng.integers(-32768, 32768, len(re[c, x, at:at + length]))
    return re, im


def check_repair_random():
    from .repair import RepairState

    rng = np.random.default_rng(61)
    for trial in range(12):
        chirps, channels, n = 5, 3, 128
        re, im = _bursty(rng, chirps, channels, n)
        base = Profile(repair_en=1, repair_thresh=int(rng.integers(0, 256)),
                       repair_taper=int((0, 1, 17, 32, 5)[trial % 5]), repair_max_burst=int(rng.integers(0, 60)))
        profiles = [base] * chirps
        if trial % 3 == 1:
            profiles = [base, base, base.copy(repair_en=0), base, base]
        if trial % 4 == 2:
            profiles = [base.copy(repair_taper=int(rng.integers(0, 33))) for _ in range(chirps)]
        gains, runs, zeroed = _repair_stream(RepairState(channels), re, im, profiles)
        want_runs = want_zeroed = 0
        for x in range(channels):
            want, r, z = _brute_repair([(re[c, x].tolist(), im[c, x].tolist()) for c in range(chirps)], profiles)
            want_runs += r
            want_zeroed += z
            bad = np.argwhere(gains[:, x, :] != np.array(want))
            expect(len(bad) == 0, f"repair trial {trial} channel {x}: gain at (chirp, sample) {bad[:1].tolist()}")
        expect((runs, zeroed) == (want_runs, want_zeroed), f"repair trial {trial} counts {runs, zeroed} "
               f"want {want_runs, want_zeroed}")


def check_repair_cases():
    from .repair import TAPER, RepairState, magnitude, taper_gain

    # taper table and magnitude edges
    expect(int(np.count_nonzero(TAPER)) == 528, "528 taper pairs")
    expect(taper_gain(1, 1) == 16384 and taper_gain(32, 32) == 32694 and taper_gain(32, 1) == 74,
           f"taper ends {taper_gain(32, 32)} {taper_gain(32, 1)}")
    expect(all(abs(taper_gain(k, j) + taper_gain(k, k + 1 - j) - 32768) <= 1 for k in range(1, 33)
               for j in range(1, k + 1)), "taper symmetric about half gain")
    expect(int(magnitude(-32768, -32768)) == 49152 and int(magnitude(3, -2)) == 4, "magnitude")

    n = 64
    quiet = np.full((1, n), 100, dtype=np.int64)
    profile = Profile(repair_en=1, repair_thresh=48, repair_taper=4, repair_max_burst=20)

    # burst straddling a chirp boundary: one run, no taper at the join, trailing taper after it
    state = RepairState(1)
    first = quiet.copy()
    first[0, n - 5:] = 20000
    second = quiet.copy()
    second[0, :5] = 20000
    out0 = state.chirp(first, first * 0, profile)
    out1 = state.chirp(second, second * 0, profile)
    expect(list(out0.gain[0, n - 9:]) == [taper_gain(4, j) for j in (4, 3, 2, 1)] + [0] * 5, "leading taper")
    expect(list(out1.gain[0, :10]) == [0] * 5 + [taper_gain(4, j) for j in (1, 2, 3, 4)] + [32768],
           f"straddling burst {out1.gain[0, :10]}")
    expect(out0.runs + out1.runs == 1 and out0.zeroed_count + out1.zeroed_count == 10, "straddling counts")

    # a run ending on the last sample puts its trailing taper into the next chirp
    state = RepairState(1)
    state.chirp(first, first * 0, profile)
    out = state.chirp(quiet, quiet * 0, profile)
    expect(list(out.gain[0, :5]) == [taper_gain(4, j) for j in (1, 2, 3, 4)] + [32768], "trailing taper carried")

    # burst longer than repair_max_burst, and a strong target that appears suddenly
    state = RepairState(1)
    settle = np.full((1, 256), 1000, dtype=np.int64)
    state.chirp(settle, settle * 0, profile)
    target = np.full((3, 1, 256), 10000, dtype=np.int64)
    counts = [state.chirp(target[c], target[c] * 0, profile).zeroed_count for c in range(3)]
    expect(counts == [20, 0, 0], f"strong target zeroed {counts} samples, at most repair_max_burst")
    none = RepairState(1).chirp(first, first * 0, profile.copy(repair_max_burst=0))
    expect(none.zeroed_count == 0 and (none.gain == 32768).all(), "repair_max_burst 0 zeroes nothing")

    # overlapping tapers take the smaller gain
    two = quiet.copy()
    two[0, 20] = two[0, 26] = 20000
    gain = RepairState(1).chirp(two, two * 0, profile).gain[0]
    expect(list(gain[20:27]) == [0, taper_gain(4, 1), taper_gain(4, 2), taper_gain(4, 3), taper_gain(4, 2),
                                 taper_gain(4, 1), 0], f"overlapping tapers {gain[20:27]}")

    # taper lengths 0, 1, 17 and 32
    for k in (0, 1, 17, 32):
        one = quiet.copy()
        one[0, 40] = 20000
        gain = RepairState(1).chirp(one, one * 0, profile.copy(repair_taper=k)).gain[0]
        want = [32768] * n
        want[40] = 0
        for j in range(1, k + 1):
            for at in (40 - j, 40 + j):
                if 0 <= at < n:
                    want[at] = min(want[at], taper_gain(k, j))
        expect(list(gain) == want, f"taper length {k}")

    # repair off, then on: the envelope is seeded from sample 0 of the chirp
    state = RepairState(1)
    state.chirp(first, first * 0, profile)
    off = state.chirp(first, first * 0, profile.copy(repair_en=0))
    expect((off.gain == 32768).all() and off.runs == 0 and not state.valid[0], "repair off")
    loud = quiet * 200
    seeded = state.chirp(loud, loud * 0, profile)
    expect(seeded.zeroed_count == 0 and state.envelope[0] == 48 * 20000, "seeded from its own sample 0")


# TDM-MIMO CORRECTION

def check_tdm():
    rng = np.random.default_rng(71)
    num_tx, num_rx = 12, 4
    for l_log2, step in ((5, 171), (8, 21), (6, 65535), (7, 0), (5, 40000)):
        loops = 1 << l_log2
        t = stages.tdm_indices(l_log2, num_tx, num_rx, step)
        for d in range(loops):
            for v in range(num_tx * num_rx):
                ds = d if d < loops // 2 else d - loops
                ph = (step * (v // num_rx) * ds) % 65536
                expect(t[d, v] == ((ph + 32) >> 6) % 1024, f"table index L {loops} step {step} d {d} v {v}")

    # slot 0 and tdm_en 0 pass unchanged, other slots rotate by W[t]
    loops = 32
    profile = Profile(l_log2=5, tdm_en=1, tdm_step=round(65536 / (num_tx * loops)))
    re = rng.integers(-32768, 32768, (3, loops, num_tx * num_rx))
    im = rng.integers(-32768, 32768, (3, loops, num_tx * num_rx))
    out_re, out_im, _ = stages.tdm_correct(re, im, profile, num_tx, num_rx)
    expect(np.array_equal(out_re[:, :, :num_rx], re[:, :, :num_rx])
           and np.array_equal(out_im[:, :, :num_rx], im[:, :, :num_rx]), "slot 0 unchanged")
    off = stages.tdm_correct(re, im, profile.copy(tdm_en=0), num_tx, num_rx)
    expect(off[0] is re and off[2] is False, "tdm_en 0")
    t = stages.tdm_indices(5, num_tx, num_rx, profile.tdm_step)
    for r, d, v in ((0, 1, 4), (2, 31, 47), (1, 16, 20)):
        angle = -2 * math.pi * t[d, v] / 1024
        w_re, w_im = math.floor(16384 * math.cos(angle) + 0.5), math.floor(16384 * math.sin(angle) + 0.5)
        a_re, a_im = int(re[r, d, v]), int(im[r, d, v])
        want_re = min(max(fixed.round(a_re * w_re - a_im * w_im, 14), -32768), 32767)
        want_im = min(max(fixed.round(a_re * w_im + a_im * w_re, 14), -32768), 32767)
        expect((out_re[r, d, v], out_im[r, d, v]) == (want_re, want_im), f"corrected cell {r} {d} {v}")

    # phase removed for a bin-centred motion ramp, and the clip flag
    d, ds = 3, 3
    slot = np.arange(num_tx * num_rx) // num_rx
    ramp = 20000 * np.exp(2j * np.pi * slot * ds / (num_tx * loops))
    cube_re = np.zeros((1, loops, num_tx * num_rx), dtype=np.int64)
    cube_im = np.zeros_like(cube_re)
    cube_re[0, d], cube_im[0, d] = np.round(ramp.real), np.round(ramp.imag)
    out_re, out_im, clipped = stages.tdm_correct(cube_re, cube_im, profile, num_tx, num_rx)
    residual = np.angle((out_re[0, d] + 1j * out_im[0, d]) / 20000)
    expect(np.max(np.abs(residual)) < 2 * math.pi / 1024 and not clipped, f"residual phase {np.max(residual)}")
    full = np.full((1, loops, num_tx * num_rx), -32768)
    expect(stages.tdm_correct(full, full, profile, num_tx, num_rx)[2], "clip flag")


def check_chain_repair_tdm():
    build, profile, tables = _small_setup()
    targets = [Target(30.3, 5.2, 6.0, 1.0, 3000)]
    from .reference import Burst
    re, im = synth_samples(targets, profile, tables, build, noise=30.0, seed=5, bursts=[Burst(40, 100, 50)])
    plain = run_frame(re, im, profile, tables, build)
    quiet = run_frame(re, im, profile.copy(repair_en=1, repair_thresh=255, repair_max_burst=0), tables, build)
    expect(np.array_equal(plain.windowed[0], quiet.windowed[0]), "repair on with nothing zeroed changes nothing")
    repaired = run_frame(re, im, profile.copy(repair_en=1, repair_thresh=48, repair_taper=4, repair_max_burst=200),
                         tables, build, slot=1)
    y_re = stages.dc_remove(re, im, profile.n_log2)[0]
    gain = repaired.repair.gain
    window = tables.range_window[0][:profile.n]
    want = np.clip(fixed.round(fixed.round(y_re * gain, 15) * window, 15), -32768, 32767)
    expect(np.array_equal(repaired.windowed[0], want), "r = round(y g, 15) ahead of the window")
    expect(repaired.repair.runs == 4 and repaired.repair.zeroed_count == 200,
           f"burst counts {repaired.repair.runs} {repaired.repair.zeroed_count}")
    expect(repaired.header[5] == (7 | 5 << 4 | 1 << 8 | 4 << 16), f"header word 5 {repaired.header[5]:#x}")
    head = stages.header(0, 0, 0, 0, 0, profile, 0, 0, 70000)
    expect(head[5] >> 16 == 0xFFFF, "run count saturates in the header")

    # TDM correction feeds the cube and the power
    step = round(65536 / (build.num_tx * profile.loops))
    moving = run_frame(re, im, profile.copy(tdm_en=1, tdm_step=step), tables, build)
    d_re, d_im, _ = stages.tdm_correct(*plain.doppler_cube, profile.copy(tdm_en=1, tdm_step=step), build.num_tx,
                                       build.num_rx)
    expect(np.array_equal(moving.doppler_cube[0], d_re) and np.array_equal(moving.doppler_cube[1], d_im), "U'")
    expect(np.array_equal(moving.power, stages.power_map(d_re, d_im, profile.power_shift)), "power from U'")


# INGRESS

def check_ingress():
    build = Build(num_rx=8)
    profile = Profile(n_log2=7, l_log2=5, chirp_timeout=20)
    rng = np.random.default_rng(51)
    chirps = profile.loops * build.num_tx
    re = rng.integers(-32768, 32768, (chirps, 8, 128))
    im = rng.integers(-32768, 32768, (chirps, 8, 128))
    beats = ingress.beats_from_samples(re, im, build.num_tx, period=2)
    clean = ingress.frame_ingress(beats, build, ingress.all_granted(profile))
    frame = clean.frames[0]
    expect(frame.status == "complete" and frame.errors == 0, "clean frame")
    expect(np.array_equal(frame.re, re) and np.array_equal(frame.im, im), "clean samples")
    saturated = np.isin(re, (-32768, 32767)) | np.isin(im, (-32768, 32767))
    expect(np.array_equal(frame.adc_sat, saturated.sum(axis=(0, 2))), "ADC saturation counts")

    # chirp 100 on port 1 loses its last ten beats and TLAST
    start = 100 * 256 + 2 * 118
    cut = [b for b in beats if not (b.port == 1 and start <= b.cycle < 101 * 256)]
    frame = ingress.frame_ingress(cut, build, ingress.all_granted(profile)).frames[0]
    want = re.copy()
    want[100, 4:8, 118:] = 0
    expect(frame.status == "complete" and np.array_equal(frame.re, want), "short chirp zero fill")
    expect(stages.error_names(frame.errors) == ["chirp_short"] and frame.short_chirps == {100}, "short flag")

    # wrong slot on port 0, a stray beat, and an excess chirp
    edited = []
    for b in beats:
        if b.port == 0 and b.cycle == 7 * 256:
            b = ingress.Beat(b.cycle, b.port, b.user ^ (1 << 2), b.last, b.data)
        edited.append(b)
        if b.port == 1 and b.cycle == 9 * 256 + 254:
            edited.append(ingress.Beat(b.cycle + 1, 1, 0, 0, 5))
    edited += [ingress.Beat(10 ** 6 + k, 0, 2 if k == 0 else 0, 0, 0) for k in range(5)]
    out = ingress.frame_ingress(edited, build, ingress.all_granted(profile))
    frame = out.frames[0]
    want = re.copy()
    want[7] = 0
    expect(np.array_equal(frame.re, want), "slot error zeroes the whole chirp")
    expect(stages.error_names(frame.errors) == ["chirp_long", "slot_error", "excess_chirps"], "flags")
    expect(out.dropped_beats == 1 and out.excess_chirps == 1, "counters")
    own = stages.error_mask("chirp_long") | stages.error_mask("slot_error")
    expect(frame.own_errors == own and frame.late_flags == [(10 ** 6, stages.error_mask("excess_chirps"))],
           "the excess chirp is a late flag")
    expect(frame.errors_before(10 ** 6) == own and frame.errors_before(10 ** 6 + 1) == frame.errors,
           "late flags before a cycle")

    # a pause past the timeout closes chirp 3 short and drops the rest
    late = [ingress.Beat(b.cycle + (30 if b.cycle >= 3 * 256 + 100 else 0), b.port, b.user, b.last, b.data)
            for b in beats]
    out = ingress.frame_ingress(late, build, ingress.all_granted(profile))
    expect(out.frames[0].short_chirps == {3} and out.dropped_beats == 2 * 78, "timeout")

    # early frame start aborts, the next frame is clean
    restart = beats[:50 * 128 * 2] + [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data)
                                      for b in beats]
    out = ingress.frame_ingress(restart, build, ingress.all_granted(profile))
    expect([(f.number, f.status) for f in out.frames] == [(0, "aborted"), (1, "complete")], "abort")
    expect(out.frames_aborted == 1 and np.array_equal(out.frames[1].re, re), "frame after abort")
    expect(out.frames[0].received() == 50 and out.frames[1].received() == chirps, "chirps closed on every port")
    cut = beats[:50 * 128 * 2 + 101] + [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data)
                                        for b in beats]
    out = ingress.frame_ingress(cut, build, ingress.all_granted(profile))
    expect(out.frames[0].received() == 50, "a chirp open at the abort does not reach repair")

    # port 0 starts the next frame while port 1 is still in its last chirp
    back_to_back = beats + [ingress.Beat(b.cycle + chirps * 256, b.port, b.user, b.last, b.data) for b in beats]
    skewed = sorted((ingress.Beat(b.cycle + (300 if b.port == 1 else 0), b.port, b.user, b.last, b.data)
                     for b in back_to_back), key=lambda b: (b.cycle, b.port))
    out = ingress.frame_ingress(skewed, build, ingress.all_granted(profile))
    expect([(f.number, f.status, f.errors) for f in out.frames] == [(0, "complete", 0), (1, "complete", 0)],
           "skewed ports across a frame boundary")
    expect(np.array_equal(out.frames[1].re, re), "second frame after skew")

    # Port 0 starts frame 1 alone and aborts it with frame 2. Port 1 stays with frame 0 until it
    # joins frame 2, so its stray beat and excess chirp still count and flag frame 0.
    later = 10 ** 6 + 256
    alone = [ingress.Beat(b.cycle + 10 ** 6, 0, b.user, b.last, b.data) for b in beats[:256] if b.port == 0]
    stray = [ingress.Beat(later + 12, 1, 0, 0, 5), ingress.Beat(later + 20, 1, ingress.TUSER_CHIRP, 0, 5),
             ingress.Beat(later + 21, 1, 0, 0, 5)]
    joined = [ingress.Beat(b.cycle + later + (100 if b.port == 1 else 0), b.port, b.user, b.last, b.data)
              for b in beats]
    mixed = sorted(beats + alone + stray + joined, key=lambda b: (b.cycle, b.port))
    out = ingress.frame_ingress(mixed, build, ingress.all_granted(profile))
    expect([(f.number, f.status) for f in out.frames] == [(0, "complete"), (1, "aborted"), (2, "complete")],
           "frame 1 aborted while port 1 is still with frame 0")
    expect(out.dropped_beats == 1 and out.excess_chirps == 1, "late beats counted after the abort")
    expect(out.frames[0].late_flags == [(later + 12, stages.error_mask("chirp_long")),
                                        (later + 20, stages.error_mask("excess_chirps"))],
           "late flags of frame 0 after the abort of frame 1")
    expect(out.frames[2].errors == 0 and np.array_equal(out.frames[2].re, re), "frame after the late beats")

    # refused frame is dropped on every port
    answers = iter([(False, None, profile), (True, 0, profile)])
    twice = beats + [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data) for b in beats]
    out = ingress.frame_ingress(twice, build, lambda request: next(answers))
    expect([f.status for f in out.frames] == ["refused", "complete"] and out.frames_refused == 1, "refusal")


# WHOLE CHAIN

def _small_setup(num_rx=4):
    build = Build(num_rx=num_rx, range_max=256, list_depth=64)
    profile = Profile(n_log2=7, l_log2=5, range_scale=0x55, doppler_scale=0x15, power_shift=4, cfar_gd=1,
                      cfar_td=4, cfar_alpha_d=800, az_scale=0x3F, el_scale=0x0)
    tables = Tables(build=build)
    tables.set_range_window(0, hann_window(profile.n))
    tables.set_doppler_window(0, hann_window(profile.loops))
    return build, profile, tables


def check_chain_and_recording():
    build, profile, tables = _small_setup()
    targets = [Target(30.3, 5.2, 6.0, 1.0, 3000), Target(70.6, -9.4, -10.0, 0.0, 1000)]
    re, im = synth_samples(targets, profile, tables, build, noise=30.0, seed=5)
    result = run_frame(re, im, profile, tables, build, frame_number=7)
    expect(result.header[0] == 7 and result.header[7] == stages.HEADER_MAGIC, "header words")
    expect(result.header[1] == len(result.records) and result.header[2] == len(result.detections), "counts")
    found = [(d.range_bin, d.doppler_bin) for d in result.detections]
    expect((30, 5) in found and (71, (-9) % 32) in found, f"targets missing from {found[:20]}")
    expect(result.range_cube_bytes()[:4] == stages.pack_samples(result.range_cube[0][0, 0, 0],
                                                                 result.range_cube[1][0, 0, 0]), "cube bytes")

    beats = ingress.beats_from_samples(re, im, build.num_tx)
    beats += [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data) for b in beats]
    ring_size = 32 + 2 * build.list_depth * 16
    out = run_recording(beats, tables, profile, build, ring_size=ring_size)
    expect(len(out.frames) == 2 and out.frames[1].frame_number == 1, "two frames")
    expect(out.frames[0].records == out.frames[1].records == [r for r in result.records], "frames repeat")
    expect([f.header[5] >> 8 & 1 for f in out.frames] == [0, 1], "back-to-back frames take slots 0 and 1")
    size = 32 + 16 * len(result.records)
    expect(out.ring.pointer == (2 * size) % ring_size | ((2 * size >= ring_size) << 31), "ring pointer")


def check_compressed_chain():
    build, profile, tables = _small_setup()
    targets = [Target(30.3, 5.2, 6.0, 1.0, 3000), Target(70.6, -9.4, -10.0, 0.0, 1000)]
    re, im = synth_samples(targets, profile, tables, build, noise=30.0, seed=5)
    raw = run_frame(re, im, profile, tables, build, frame_number=3)
    packed = run_frame(re, im, profile.copy(compress=1), tables, build, frame_number=3)
    n, loops, vch = profile.n, profile.loops, build.num_vch
    expect(raw.range_blocks is None and raw.header[5] >> 9 & 1 == 0, "raw frame has no blocks")
    expect(packed.header[5] >> 9 & 1 == 1 and packed.header[5] & 0x1FF == raw.header[5] & 0x1FF, "header word 5")
    expect(len(packed.range_cube_bytes()) == n * loops * vch * 2 == len(packed.doppler_cube_bytes()), "cube sizes")
    expect(np.array_equal(packed.range_cube[0], raw.range_cube[0]), "range FFT unchanged")

    # range cube blocks, Doppler input and the cube writer's clips, one block at a time
    cube = packed.range_cube_bytes()
    plane = loops * vch * 2
    rng = np.random.default_rng(41)
    for r, l, k in zip(rng.integers(0, n, 40), rng.integers(0, loops, 40), rng.integers(0, vch // 16, 40)):
        components = []
        for j in range(16):
            components += [int(raw.range_cube[0][r, l, 16 * k + j]), int(raw.range_cube[1][r, l, 16 * k + j])]
        exponent, mantissas, _ = bfp.encode_block(components)
        offset = r * plane + (l * vch // 16 + k) * 32
        expect(bfp.block_from_bytes(cube[offset:offset + 32]) == bfp.pack_block(exponent, mantissas),
               f"range block ({r}, {l}, {k})")
        decoded, _ = bfp.decode_block(exponent, mantissas)
        expect(decoded[0::2] == list(packed.doppler_input[0][r, l, 16 * k:16 * k + 16])
               and decoded[1::2] == list(packed.doppler_input[1][r, l, 16 * k:16 * k + 16]), "Doppler input")

    # power from the raw Doppler output, Doppler blocks from the same output
    expect(np.array_equal(packed.power, stages.power_map(*packed.doppler_cube, profile.power_shift)), "power")
    words, _ = bfp.encode_row(packed.doppler_cube[0][5, 7], packed.doppler_cube[1][5, 7])
    offset = 5 * plane + 7 * vch * 2
    expect([bfp.block_from_bytes(packed.doppler_cube_bytes()[offset + 32 * k:offset + 32 * k + 32])
            for k in range(vch // 16)] == words, "Doppler blocks")
    found = [(d.range_bin, d.doppler_bin) for d in packed.detections]
    expect((30, 5) in found and (71, (-9) % 32) in found, f"targets missing from {found[:20]}")

    # angle from the decoded Doppler blocks
    det = packed.detections[0]
    snap_re, snap_im, _ = bfp.decode_row(
        [bfp.block_from_bytes(packed.doppler_cube_bytes()[det.range_bin * plane + det.doppler_bin * vch * 2 + 32 * k:])
         for k in range(vch // 16)])
    angle = stages.angle(snap_re[None], snap_im[None], tables.cal_re[0], tables.cal_im[0], tables.chan_map[0],
                         profile)[0]
    expect(angle.peaks == packed.angles[0].peaks, "angle of the decoded snapshot")

    # clips in the encoders, and a cube altered in DRAM
    loud = run_frame(re * 40, im * 40, profile.copy(compress=1, range_scale=0), tables, build)
    expect(loud.range_clips > 0 and loud.errors & stages.error_mask("range_overflow"), "cube writer clips")

    def bad_exponent(stage, blocks):
        blocks = blocks.copy()
        if stage == "range":
            blocks[3, 4, 1, 0] |= 0xF
        return blocks

    altered = run_frame(re, im, profile.copy(compress=1), tables, build, cube_reads=bad_exponent)
    flag = stages.error_mask("cube_format")
    expect(altered.errors & flag and altered.header[4] & flag and not packed.errors & flag, "cube_format")
    _, mantissas = bfp.unpack_block(bfp.block_from_bytes(packed.range_blocks[3, 4, 1]))
    expect(list(altered.doppler_input[0][3, 4, 16:32]) == [m << 9 for m in mantissas[0::2]], "exponent 15 read as 9")


def check_abort_repair():
    """A burst from the aborted frame's last chirp into the next frame stays one run, counted in neither."""
    build, profile, tables = _small_setup()
    profile = profile.copy(repair_en=1, repair_thresh=48, repair_taper=4, repair_max_burst=40)
    rng = np.random.default_rng(61)
    chirps = profile.loops * build.num_tx
    re = rng.integers(-40, 41, (chirps, build.num_rx, profile.n))
    im = rng.integers(-40, 41, (chirps, build.num_rx, profile.n))
    pulse = 12000 * np.array([1, -1, 1, -1, 1, -1])  # no DC, so the other samples stay quiet
    tail_re = re.copy()
    tail_re[9, 0, -6:] += pulse
    head_re = re.copy()
    head_re[0, 0, :6] += pulse
    aborted = ingress.beats_from_samples(tail_re, im, build.num_tx)[:10 * profile.n]
    beats = aborted + [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data)
                       for b in ingress.beats_from_samples(head_re, im, build.num_tx)]
    out = run_recording(beats, tables, profile, build)
    expect([f.status for f in out.ingress.frames] == ["aborted", "complete"], "abort, then a complete frame")
    repair = out.frames[0].repair
    expect(repair.zeroed[0, 0, :6].all() and not repair.zeroed[0, 0, 6:].any(), "burst continues into chirp 0")
    expect(repair.runs == 0 and repair.zeroed_count == 6,
           f"counts {repair.runs} {repair.zeroed_count}, the run started in the aborted frame")
    fresh = run_frame(head_re, im, profile, tables, build)
    expect(not fresh.repair.zeroed[0, 0, :6].any(), "from reset, chirp 0 seeds its envelope from the burst")


def check_figures(quick):
    build, profile, tables = _small_setup(4 if quick else 16)
    profile = profile.copy(range_scale=0x7F, doppler_scale=0x1F, power_shift=0)
    if not quick:
        profile = profile.copy(n_log2=9, l_log2=7, range_scale=0x1FF, doppler_scale=0x7F, power_shift=4)
        tables = Tables(build=Build())
        tables.set_range_window(0, hann_window(profile.n))
        tables.set_doppler_window(0, hann_window(profile.loops))
        build = tables.build
    n, loops = profile.n, profile.loops
    strong = Target(n * 0.2 + 0.3, 5.4, 5.3, 0.0, 16000)
    weak = Target(n * 0.08 + 0.6, -loops * 0.15, -8.0, 0.0, 16)
    re, im = synth_samples([strong, weak], profile, tables, build, noise=0.5, seed=6)
    cells = [(round(t.range_bin), round(t.doppler_bin) % loops) for t in (strong, weak)]
    result, figures, found = requirement_figures(re, im, profile, tables, cells, build)
    expect(figures.passes(), f"accuracy: {figures.report()}")
    expect(all(found), f"targets 60 dB apart not both detected: {found}")
    reference = float_chain(re, im, profile, tables, build)
    expect(np.allclose(reference.range_cube, result.range_cube[0] + 1j * result.range_cube[1], atol=4.0),
           "range cube within four LSB of float64")
    return figures.report()


# CUBE COMPRESSION

def _exact_round(x, shift):
    exact = Fraction(int(x), 1 << shift)
    floor = math.floor(exact)
    rest = exact - floor
    return floor + (1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2) else 0)


def check_bfp():
    rng = np.random.default_rng(31)
    blocks = [[0] * 32, [-32768] * 32, [32767] * 32, [63] * 32, [-64] * 32, [64] + [0] * 31]
    for exponent in range(10):
        top = 64 << exponent
        blocks.append(list(rng.integers(-top, top, 32)))
    for _ in range(300):
        bits = int(rng.integers(0, 17))
        blocks.append(list(rng.integers(-(1 << bits), 1 << bits, 32).clip(-32768, 32767)))
    for block in blocks:
        exponent, mantissas, clips = bfp.encode_block(block)
        fits = [e for e in range(10) if all(-64 <= _exact_round(x, e) <= 63 for x in block)]
        want_exponent = fits[0] if fits else 9
        want = [min(_exact_round(x, want_exponent), 63) for x in block]
        want_clips = sum(1 for x in block if _exact_round(x, want_exponent) > 63)
        expect((exponent, mantissas, clips) == (want_exponent, want, want_clips), f"encode {block}")
        word = bfp.pack_block(exponent, mantissas)
        expect(word >> 228 == 0 and bfp.unpack_block(word) == (exponent, mantissas), "pack and unpack")
        decoded, error = bfp.decode_block(exponent, mantissas)
        expect(not error and decoded == [m << exponent for m in mantissas], "decode")
        expect(all(-32768 <= x <= 32767 for x in decoded), "decoded values fit 16 bits")
    expect(bfp.encode_block([0] * 32) == (0, [0] * 32, 0), "zero block")
    expect(bfp.encode_block([32767] * 32) == (9, [63] * 32, 32), "all 32767 clips")
    expect(bfp.encode_block([-32768] * 32) == (9, [-64] * 32, 0), "all -32768 fits")
    expect(bfp.encode_block([32511] + [0] * 31)[2] == 0 and bfp.encode_block([32512] + [0] * 31)[2] == 1,
           "first value that clips")
    expect(bfp.encode_block([96] + [0] * 31)[:2] == (1, [48] + [0] * 31), "exponent 1")
    expect(bfp.encode_block([129] + [0] * 31)[:2] == (2, [32] + [0] * 31), "129 rounds down at exponent 2")
    expect(bfp.encode_block([126] + [0] * 31)[:2] == (1, [63] + [0] * 31), "126 fits at exponent 1")
    expect(bfp.encode_block([127] + [0] * 31)[:2] == (2, [32] + [0] * 31), "127 rounds to 64 at exponent 1")
    for exponent in range(10, 16):
        mantissas = [int(m) for m in rng.integers(-64, 64, 32)]
        decoded, error = bfp.decode_block(exponent, mantissas)
        expect(error and decoded == [m << 9 for m in mantissas], f"exponent {exponent} decodes as 9")
    reserved = bfp.pack_block(3, [1] * 32) | (0xABC << 240)
    expect(bfp.unpack_block(reserved) == (3, [1] * 32), "reserved bits ignored")
    expect(bfp.pack_block(0, [-1] + [0] * 31) == 0x7F << 4, "mantissa 0 at [10:4]")
    expect(bfp.pack_block(15, [0] * 31 + [-64]) == (0x40 << 221) | 15, "mantissa 31 at [227:221]")
    # whole cubes against single blocks
    bits = rng.integers(0, 17, (6, 4, 1))
    re = (rng.integers(-32768, 32768, (6, 4, 32)) >> (16 - bits)).clip(-32768, 32767)
    im = (rng.integers(-32768, 32768, (6, 4, 32)) >> (16 - bits)).clip(-32768, 32767)
    re[0, 0, :16] = 32767
    blocks, clips = bfp.encode_cube(re, im)
    for index in np.ndindex(6, 4, 2):
        components = np.empty(32, dtype=np.int64)
        components[0::2] = re[index[:2]][16 * index[2]:16 * index[2] + 16]
        components[1::2] = im[index[:2]][16 * index[2]:16 * index[2] + 16]
        exponent, mantissas, block_clips = bfp.encode_block(components)
        expect(bfp.block_from_bytes(blocks[index]) == bfp.pack_block(exponent, mantissas)
               and clips[index] == block_clips, f"cube block {index}")
    blocks[2, 1, 0, 0] = (blocks[2, 1, 0, 0] & 0xF0) | 12
    back_re, back_im, error = bfp.decode_cube(blocks)
    for index in np.ndindex(6, 4, 2):
        exponent, mantissas = bfp.unpack_block(bfp.block_from_bytes(blocks[index]))
        decoded, block_error = bfp.decode_block(exponent, mantissas)
        columns = slice(16 * index[2], 16 * index[2] + 16)
        expect(list(back_re[index[:2]][columns]) == decoded[0::2] and list(back_im[index[:2]][columns]) == decoded[1::2]
               and error[index] == block_error, f"cube decode {index}")
    expect(error.sum() == 1, "one format error")

    re = rng.integers(-32768, 32768, 48)
    im = rng.integers(-32768, 32768, 48)
    words, _ = bfp.encode_row(re, im)
    back_re, back_im, error = bfp.decode_row(words)
    expect(len(words) == 3 and not error, "row of three blocks")
    expect(np.all(np.abs(back_re - re) <= 511) and np.all(np.abs(back_im - im) <= 511), "row error bound")


# DOPPLER-DIVISION MIMO

def _ddm_profile(**changes):
    """DDM profile at N = 128, L = 32, M = 4 (F = 8), transmitters 0 to 2 in bands 0 to 2."""
    values = dict(n_log2=7, l_log2=5, range_scale=0x55, doppler_scale=0x15, power_shift=4, cfar_gd=1, cfar_td=2,
                  cfar_alpha_d=800, az_scale=0x3F, el_scale=0x0, mimo=1, ddm_bands=2, ddm_ambig_shift=3,
                  tx_enable=0b111, tx_band=(0, 1, 2) + (0,) * 9)
    values.update(changes)
    return Profile(**values)


def _brute_empty(profile):
    used = {profile.tx_band[k] for k in range(12) if profile.tx_enable >> k & 1}
    return [m for m in range(profile.bands) if m not in used]


def _brute_ddm_valid(profile):
    """The DDM band rules by their text, with sets of band numbers."""
    m = profile.bands
    bands = [profile.tx_band[k] for k in range(12) if profile.tx_enable >> k & 1]
    if profile.ddm_bands not in (2, 3, 4) or profile.l_log2 - profile.ddm_bands < 3:
        return False
    if any(b >= m for b in bands) or len(set(bands)) < len(bands):
        return False
    empty = set(_brute_empty(profile))
    return bool(empty) and all({(e + s) % m for e in empty} != empty for s in range(1, m))


def check_ddm_profile():
    build = Build()
    profile = _ddm_profile(ddm_ambig_shift=0x15, tx_enable=0xA05, tx_band=tuple(range(12)))
    words = profile.to_registers()
    expect(sorted(words) == list(range(0x100, 0x140, 4)), "profile words 0x100 to 0x13C")
    expect(words[0x134] == 1 | 2 << 4 | 0x15 << 8 | 0xA05 << 16, f"MIMO word {words[0x134]:#x}")
    expect(words[0x138] == 0x76543210 and words[0x13C] == 0xBA98, f"band words {words[0x138]:#x} {words[0x13C]:#x}")
    expect(Profile.from_registers(words) == profile, "staging words back to the profile")
    committed = {offset + 0x80: value for offset, value in words.items()}
    expect(Profile.from_registers(committed, base=0x180) == profile, "committed words back to the profile")
    expect(Profile().to_registers()[0x134] == 0 and Profile().mimo == 0, "reset profile is TDM")
    expect(profile.bands == 4 and profile.fold == 8 and profile.chirps(build) == 32, "M, F and chirps")
    expect(profile.plane_bytes(build) == 32 * 16 * 4 and profile.copy(compress=1).cube_bytes(build) == 128 * 32 * 32,
           "DDM plane and cube bytes")
    expect(Profile().plane_bytes(build) == 128 * 192 * 4, "TDM plane bytes unchanged")

    # empty bands and the DDM rules against the set rules, random and chosen cases
    rng = np.random.default_rng(71)
    cases = [_ddm_profile(ddm_bands=4, tx_enable=0xFFF, tx_band=tuple(b for b in range(16) if b % 4 != 3)),
             _ddm_profile(tx_enable=0b11, tx_band=(1, 3) + (0,) * 10),
             _ddm_profile(tx_enable=0b11, tx_band=(0, 2) + (0,) * 10),
             _ddm_profile(tx_enable=0, tx_band=(0,) * 12),
             _ddm_profile(tx_enable=0b1111, tx_band=(0, 1, 2, 3) + (0,) * 8),
             _ddm_profile(tx_enable=0b11, tx_band=(1, 1) + (0,) * 10),
             _ddm_profile(tx_enable=0b11, tx_band=(1, 4) + (0,) * 10),
             _ddm_profile(tx_enable=0b101, tx_band=(1, 9, 2) + (0,) * 9),
             _ddm_profile(ddm_bands=1), _ddm_profile(ddm_bands=5), _ddm_profile(l_log2=5, ddm_bands=3),
             _ddm_profile(l_log2=6, ddm_bands=3, cfar_gd=0, cfar_td=3)]
    for _ in range(400):
        bands_log2 = int(rng.integers(1, 6))
        top = 1 << min(bands_log2, 4)
        cases.append(_ddm_profile(l_log2=int(rng.integers(5, 9)), ddm_bands=bands_log2, cfar_gd=0, cfar_td=1,
                                  tx_enable=int(rng.integers(0, 1 << 12)) & int(rng.integers(0, 1 << 12)),
                                  tx_band=tuple(int(b) for b in rng.integers(0, top + (top < 16), 12))))
    for index, case in enumerate(cases):
        want = sum(1 << b for b in _brute_empty(case))
        expect(case.empty_bands() == want, f"empty bands of case {index}: {case.empty_bands():#x}, want {want:#x}")
        expect(case.is_valid(build) == _brute_ddm_valid(case), f"DDM rule of case {index}")
    expect(cases[0].empty_bands() == 0x8888 and not cases[0].is_valid(build), "M = 16, empty {3, 7, 11, 15}")
    expect(not cases[1].is_valid(build) and not cases[2].is_valid(build), "M = 4, empty bands {0, 2} or {1, 3}")
    expect(cases[7].is_valid(build) and cases[11].is_valid(build), "valid DDM profiles")
    expect(_ddm_profile(tx_enable=0b11, tx_band=(0, 1) + (0,) * 10).is_valid(build), "M = 4, empty {2, 3}")
    expect(sum(case.is_valid(build) for case in cases) > 40, "the random cases hold valid profiles")

    # CFAR window against F, and TDM ignoring the DDM fields
    wide = _ddm_profile(l_log2=7, ddm_bands=4, cfar_gd=1, cfar_td=3)
    expect(wide.fold == 8 and not wide.is_valid(build) and wide.copy(cfar_td=2).is_valid(build),
           "DDM CFAR window 2 (gd + td) + 1 <= F")
    expect(wide.copy(mimo=0).is_valid(build) and cases[3].copy(mimo=0).is_valid(build), "TDM ignores DDM fields")

    # regions: N L NUM_RX 4 bytes of cube and N F 4 bytes of power
    from .params import regions_valid
    ddm = _ddm_profile(n_log2=10, l_log2=8, ddm_bands=2, cfar_gd=1, cfar_td=4)
    cube = 1024 * 256 * 16 * 4
    power = 1024 * 64 * 4
    args = ([0, cube], cube, [2 * cube, 2 * cube + power], power, 2 * cube + 2 * power, 32 + 2 * 4096 * 16)
    expect(regions_valid(ddm, build, *args), "DDM regions fit")
    expect(not regions_valid(ddm, build, [0, cube], cube, [2 * cube, 2 * cube + power], power - 4096,
                             2 * cube + 2 * power, args[-1]), "DDM power region too small")
    expect(not regions_valid(ddm.copy(mimo=0), build, *args), "the same regions are too small for TDM")


def _ddm_cube(rng, profile, build, level=3000):
    shape = (profile.n, profile.loops, build.num_rx)
    return rng.integers(-level, level + 1, shape), rng.integers(-level, level + 1, shape)


def check_ddm_doppler():
    build = Build(num_rx=4)
    rng = np.random.default_rng(72)
    for bands_log2, l_log2 in ((2, 5), (3, 6), (4, 7), (2, 8)):
        profile = _ddm_profile(l_log2=l_log2, ddm_bands=bands_log2, doppler_scale=(1 << l_log2) - 1 & 0x55,
                               power_shift=int(rng.integers(0, 6)))
        m, f, loops = profile.bands, profile.fold, profile.loops
        profile = profile.copy(n_log2=7)
        cube_re, cube_im = _ddm_cube(rng, profile, build)
        cube_re, cube_im = cube_re[:6], cube_im[:6]
        window = hann_window(loops)
        tdm_re, tdm_im, tdm_flag = stages.doppler(cube_re, cube_im, l_log2, profile.doppler_scale, window)
        re, im, flag = stages.doppler(cube_re, cube_im, l_log2, profile.doppler_scale, window, bands=m)
        expect(flag == tdm_flag and re.shape == cube_re.shape, "fold-major shape and flag")
        for r in range(6):
            for j in range(f):
                for band in range(m):
                    expect(np.array_equal(re[r, j * m + band], tdm_re[r, band * f + j])
                           and np.array_equal(im[r, j * m + band], tdm_im[r, band * f + j]),
                           f"M {m} F {f}: row {j * m + band} must hold bin {band * f + j}")
        back = stages.natural_order(re, im, m)
        expect(np.array_equal(back[0], tdm_re) and np.array_equal(back[1], tdm_im), "natural order inverts")

        # folded power, one cell at a time with Python ints
        power = stages.power_map(re, im, profile.power_shift, bands=m)
        expect(power.shape == (6, f), f"power map shape {power.shape}")
        for r in range(6):
            for j in range(f):
                total = sum(int(tdm_re[r, band * f + j, x]) ** 2 + int(tdm_im[r, band * f + j, x]) ** 2
                            for band in range(m) for x in range(build.num_rx))
                expect(power[r, j] == min(total >> profile.power_shift, (1 << 32) - 1), f"folded power ({r}, {j})")

    # sum before the shift, and the cap
    re = np.zeros((1, 32, 4), dtype=np.int64)
    im = np.zeros_like(re)
    re[0, 0:4, 0] = 1
    expect(stages.power_map(re, im, 2, bands=4)[0, 0] == 1 and stages.power_map(re, im, 2)[0, 0] == 0,
           "the fold is summed before the shift")
    re[:] = -32768
    im[:] = -32768
    expect(stages.power_map(re, im, 0, bands=4)[0, 0] == (1 << 32) - 1, "folded power caps at 32 bits")
    expect(stages.power_map(re, im, 8, bands=4)[0, 0] == (32 * 2 ** 30) >> 8, "40-bit sum kept before the shift")

    # a tone per transmitter band lands in its band
    profile = _ddm_profile()
    c = np.arange(32)
    tone = sum(4000 * np.exp(2j * np.pi * (3 + b * 8) * c / 32) for b in (0, 2))
    cube_re = np.round(tone.real).astype(np.int64)[None, :, None].repeat(4, axis=2)
    cube_im = np.round(tone.imag).astype(np.int64)[None, :, None].repeat(4, axis=2)
    re, im, _ = stages.doppler(cube_re, cube_im, 5, 0x1F, np.full(32, 32768), bands=4)
    loud = sorted(int(row) for row in np.argwhere(np.abs(re[0, :, 0]) + np.abs(im[0, :, 0]) > 1000).ravel())
    expect(loud == [3 * 4 + 0, 3 * 4 + 2], f"tones at bins 3 and 19 in rows {loud}")


def check_ddm_cfar():
    build = Build()
    rng = np.random.default_rng(73)

    # rows of F cells wrap mod F, against the brute-force rule on the same row length
    for index in range(12):
        l_log2, bands_log2 = ((5, 2), (6, 3), (7, 3), (8, 2))[index % 4]
        f = 1 << (l_log2 - bands_log2)
        guard = int(rng.integers(0, min(4, (f - 3) // 2) + 1))
        train = int(rng.integers(1, min(16, (f - 1) // 2 - guard) + 1))
        tr = int(rng.integers(1, 9))
        profile = _ddm_profile(l_log2=l_log2, ddm_bands=bands_log2, cfar_doppler_en=1, cfar_range_en=index % 2,
                               cfar_peak_en=(index // 2) % 2, cfar_mode=index % 3, cfar_gd=guard, cfar_td=train,
                               cfar_tr=tr, cfar_os_k=int(rng.integers(1, 2 * tr + 1)),
                               cfar_alpha_d=int(rng.integers(0, 1 << 10)), cfar_alpha_r=int(rng.integers(0, 1 << 10)))
        expect(profile.is_valid(build), f"DDM CFAR profile {index} not valid")
        power = rng.integers(0, 1 << int(rng.integers(2, 33)), (profile.n, f))
        if index % 3 == 0:
            power = rng.integers(0, 3, (profile.n, f))
        detected, noise, _ = stages.cfar(power, profile)
        want_detected, want_noise = _brute_cfar(power, profile)
        bad = np.argwhere((detected != want_detected) | (noise != want_noise))
        expect(len(bad) == 0, f"DDM CFAR case {index} (F {f}): cell {bad[:1].tolist()} differs")

    # training cells across the wrap of an 8-cell row, by hand
    profile = _ddm_profile(cfar_gd=1, cfar_td=2, cfar_alpha_d=256)
    power = np.zeros((128, 8), dtype=np.int64)
    power[5] = [1000, 0, 1, 2, 0, 3, 5, 7]
    threshold = stages.cfar(power, profile)[2].doppler_threshold
    expect(threshold[5, 0] == 5 + 3 + 1 + 2 and threshold[5, 7] == 3 + 0 + 0 + 1, f"wrap mod 8 {threshold[5]}")

    # local peak across the wrap: a plateau over cells 6, 7, 0 and 1 passes its first cell on each side
    profile = _ddm_profile(cfar_doppler_en=0, cfar_peak_en=1)
    power = np.zeros((128, 8), dtype=np.int64)
    power[40, [6, 7, 0, 1]] = 9
    cells = [tuple(int(i) for i in c) for c in np.argwhere(stages.cfar(power, profile)[0] & (power > 0))]
    expect(cells == [(40, 0), (40, 6)], f"plateau across the wrap of 8 cells {cells}")

    # the list carries (r, j) in range-then-j order
    power = rng.integers(0, 1 << 16, (128, 8))
    detected, noise, _ = stages.cfar(power, _ddm_profile(cfar_alpha_d=100))
    kept, _ = stages.detection_list(detected, power, noise, 4096)
    cells = [(det.range_bin, det.doppler_bin) for det in kept]
    expect(cells == sorted(cells) and all(0 <= j < 8 for _, j in cells) and len(cells) == detected.sum(),
           "detections in range-then-j order")


def _brute_decide(band_power, empty, m, ambig_shift):
    """q*, S1, S2 and the flag by rotating the empty set over the band powers."""
    sums = []
    for q in range(m):
        sums.append(sum(band_power[b] for b in range(m) if (b - q) % m in empty))
    order = sorted(range(m), key=lambda q: (sums[q], q))
    best, second = sums[order[0]], sums[order[1]]
    return order[0], sums, (second >> ambig_shift) <= best


def _ddm_target_cube(profile, build, targets, noise=0.0, seed=1):
    """Float cube (range bin 0 only, chirp, rx) of Doppler tones, each transmitter in its band."""
    rng = np.random.default_rng(seed)
    c = np.arange(profile.loops)[:, None]
    x = np.arange(build.num_rx)[None, :]
    cube = np.zeros((profile.loops, build.num_rx), dtype=np.complex128)
    for doppler_bin, amplitude in targets:
        for k in range(12):
            if profile.enabled(k):
                phase = doppler_bin * c / profile.loops + profile.tx_band[k] * c / profile.bands + 0.07 * (k + x)
                cube += amplitude * np.exp(2j * np.pi * phase)
    cube += noise * (rng.standard_normal(cube.shape) + 1j * rng.standard_normal(cube.shape))
    return np.round(cube.real).astype(np.int64)[None], np.round(cube.imag).astype(np.int64)[None]


def check_ddm_angle():
    build = Build(num_rx=4)
    rng = np.random.default_rng(74)

    # band powers, S_q, q* and flag against the rotation form
    for trial in range(60):
        bands_log2 = int(rng.integers(2, 5))
        m = 1 << bands_log2
        order = rng.permutation(m)[:int(rng.integers(1, min(12, m - 1) + 1))]
        profile = _ddm_profile(l_log2=7, ddm_bands=bands_log2, ddm_ambig_shift=int(rng.integers(0, 32)),
                               tx_enable=(1 << len(order)) - 1, tx_band=tuple(int(b) for b in order) + (0,) * (12 - len(order)))
        level = 1 << int(rng.integers(0, 16))
        snap_re = rng.integers(-level, level, m * 4)
        snap_im = rng.integers(-level, level, m * 4)
        if trial % 5 == 0:
            snap_re[:] = snap_im[:] = 0  # every S_q equal, q* is 0
        if trial % 7 == 0:
            snap_re[:] = snap_im[:] = -32768  # 36-bit band powers
        gather = stages.ddm_decide(snap_re, snap_im, profile, 4)
        band_power = [sum(int(snap_re[b * 4 + x]) ** 2 + int(snap_im[b * 4 + x]) ** 2 for x in range(4))
                      for b in range(m)]
        empty = set(range(m)) - set(int(b) for b in order)
        shift, sums, ambiguous = _brute_decide(band_power, empty, m, profile.ddm_ambig_shift)
        expect(gather.band_power == band_power and gather.sums == sums, f"band powers and S_q, trial {trial}")
        expect(gather.shift == shift and gather.ambiguous == ambiguous, f"q* and flag, trial {trial}")
    flat = stages.ddm_decide(np.zeros(16), np.zeros(16), _ddm_profile(), 4)
    expect(flat.shift == 0 and flat.ambiguous, "an empty snapshot decides q* = 0 and is ambiguous")

    # one target's copies land in bands (q* + b_k) mod M, and q* gives back its Doppler bin
    profile = _ddm_profile(tx_enable=0b1011, tx_band=(0, 1, 9, 2) + (0,) * 8, doppler_scale=0x1F, ddm_ambig_shift=4)
    expect(profile.is_valid(Build()), "target profile valid")
    window = np.full(32, 32768)
    for doppler_bin in (0, 3, 9, 13, 22, 31):
        cube_re, cube_im = _ddm_target_cube(profile, build, [(doppler_bin, 700.0)], noise=2.0, seed=doppler_bin)
        re, im, _ = stages.doppler(cube_re, cube_im, 5, 0x1F, window, bands=4)
        j, q = doppler_bin % 8, doppler_bin // 8
        snap_re, snap_im = re[0, j * 4:j * 4 + 4].reshape(-1), im[0, j * 4:j * 4 + 4].reshape(-1)
        gather = stages.ddm_decide(snap_re, snap_im, profile, 4)
        loud = sorted(b for b in range(4) if gather.band_power[b] > max(gather.band_power) // 16)
        expect(loud == sorted((q + b) % 4 for b in (0, 1, 2)), f"bin {doppler_bin}: copies in bands {loud}")
        expect(gather.shift == q and not gather.ambiguous, f"bin {doppler_bin}: q* {gather.shift}, want {q}")

    # the walk: band (q* + b_k) mod M per transmitter, disabled transmitters skipped
    profile = _ddm_profile(tx_enable=0b1011, tx_band=(2, 0, 0, 1) + (0,) * 8)
    expect(profile.empty_bands() == 0b1000, "empty band 3")
    chan_map = np.array([map_entry(0, v % 16 if v < 32 else v % 4) for v in range(48)])
    cal_re = rng.integers(-16384, 16385, 48)
    cal_im = rng.integers(-16384, 16385, 48)
    cal_re[4:8], cal_im[4:8] = 16384, 0
    cal_re[8:12], cal_im[8:12] = 32767, 32767  # clips on any loud sample
    snap_re = rng.integers(-3000, 3000, (3, 16))
    snap_im = rng.integers(-3000, 3000, (3, 16))
    for i in range(3):
        quiet = (3 + i) % 4 * 4
        snap_re[i, quiet:quiet + 4] = snap_im[i, quiet:quiet + 4] = 0
    snap_re[2, 8:12], snap_im[2, 8:12] = 32767, 0  # band 2 at q* = 2 is read by transmitter 1 and disabled 2
    results = stages.angle_ddm(snap_re, snap_im, cal_re, cal_im, chan_map, profile, 4, keep_spectra=True)
    for i, result in enumerate(results):
        expect(result.gather.shift == i and result.doppler_offset == 8 * i, f"snapshot {i}: q* {result.gather.shift}")
        grid = {}
        clipped = False
        for v in range(48):
            k, x = divmod(v, 4)
            if not profile.tx_enable >> k & 1:
                continue
            band = (i + profile.tx_band[k]) % 4
            value = fixed.cmul(int(snap_re[i, band * 4 + x]), int(snap_im[i, band * 4 + x]), int(cal_re[v]),
                               int(cal_im[v]), 14)
            grid[chan_map[v] & 0x3F] = value[:2]
            clipped |= value[2]
        for column in range(64):
            want = grid.get(column, (0, 0))
            expect((result.grid_re[0, column], result.grid_im[0, column]) == want, f"snapshot {i} column {column}")
        expect(not result.grid_re[1:].any() and result.overflow == clipped, f"snapshot {i} grid rows and overflow")
    # transmitter 3 (channels 12 to 15) shares columns with 2 (8 to 11, disabled), which would win in TDM
    expect(results[0].grid_re[0, 0] != 0 and not results[2].overflow, "disabled channel left the cell alone")
    tdm = stages.angle(stages.ddm_channels(snap_re[0], snap_im[0], profile.copy(tx_enable=0xF), 4, 0)[0][None],
                       stages.ddm_channels(snap_re[0], snap_im[0], profile.copy(tx_enable=0xF), 4, 0)[1][None],
                       cal_re, cal_im, chan_map, profile, keep_spectra=True)[0]
    expect(tdm.grid_re[0, 0] != results[0].grid_re[0, 0], "with every channel walked the higher one wins")

    # records and header
    det = stages.Detection(77, 5, 1 << 20, 1 << 10)
    result = stages.AngleResult([stages.Peak(0, 0, 9, 10, 0), stages.Peak(1, 1, 8, 7, 0)], False, 3 * 8, True)
    words = stages.records([det], [result])
    expect(words[0][0] == 77 | 29 << 16 | stages.FLAG_HAS_SECOND | stages.FLAG_AMBIGUOUS
           and words[1][0] == 77 | 29 << 16 | 1 << 24 | stages.FLAG_AMBIGUOUS, f"DDM records {words}")
    expect(stages.FLAG_AMBIGUOUS == 1 << 27, "flag bit 27")
    head = stages.header(1, 0, 0, 0, 0, _ddm_profile(ddm_bands=3, compress=1), 0, 1)
    expect(head[5] == 7 | 5 << 4 | 1 << 8 | 1 << 9 | 1 << 10 | 3 << 11, f"DDM header word 5 {head[5]:#x}")
    tdm_head = stages.header(1, 0, 0, 0, 0, _ddm_profile(ddm_bands=3, mimo=0), 0)
    expect(tdm_head[5] == 7 | 5 << 4, f"TDM header word 5 {tdm_head[5]:#x}")
    offset = stages.snapshot_offset(_ddm_profile(ddm_bands=3, l_log2=6), build, 3, 5)
    expect(offset == (3 * 64 * 4 * 4 + 5 * 8 * 4 * 4, 8 * 4 * 4), f"snapshot offset {offset}")


def _ddm_setup(**changes):
    build = Build(num_rx=4, range_max=256, list_depth=64)
    profile = _ddm_profile(**{"cfar_alpha_d": 1200, **changes})
    tables = Tables(build=build)
    tables.set_range_window(0, hann_window(profile.n))
    tables.set_doppler_window(0, hann_window(profile.loops))
    return build, profile, tables


def check_ddm_chain():
    build, profile, tables = _ddm_setup()
    m, f, x_count = profile.bands, profile.fold, build.num_rx

    # targets past the TDM unambiguous speed (L / (2 NUM_TX) bins of L per chirp) and past F / 2
    targets = [Target(30.3, 13.0, 6.0, 0.0, 3000), Target(70.6, -9.0, -10.0, 0.0, 1000)]
    re, im = synth_samples(targets, profile, tables, build, noise=20.0, seed=5)
    expect(re.shape == (32, 4, 128), f"DDM samples shaped {re.shape}")
    result = run_frame(re, im, profile, tables, build, frame_number=9, slot=1)
    expect(result.range_cube[0].shape == (128, 32, 4) and result.power.shape == (128, 8), "DDM cube and map shapes")
    cells = {(d.range_bin, d.doppler_bin): a for d, a in zip(result.detections, result.angles)}
    expect((30, 5) in cells and (71, 7) in cells, f"targets missing from {sorted(cells)[:20]}")
    expect(cells[(30, 5)].gather.shift == 1 and cells[(71, 7)].gather.shift == 2, "q* of the targets")
    expect(not cells[(30, 5)].ambiguous and not cells[(71, 7)].ambiguous, "clear targets are not ambiguous")
    velocity = {(w[0] & 0x3FF, w[0] >> 16 & 0xFF) for w in result.records}
    expect((30, 13) in velocity and (71, 23) in velocity, "records carry j + q* F")
    expect(result.header[5] == 7 | 5 << 4 | 1 << 8 | 1 << 10 | 2 << 11, f"header word 5 {result.header[5]:#x}")
    azimuth = [a.peaks[0].azimuth for (r, j), a in cells.items() if (r, j) == (30, 5)][0]
    expect(abs(azimuth - 6 * 256) < 64, f"azimuth of the first target {azimuth}")

    # cube bytes at the specification's offsets, from the natural-order transform
    nat_re, nat_im, _ = stages.doppler(*result.range_cube, 5, profile.doppler_scale, tables.doppler_window[0])
    data = result.doppler_cube_bytes()
    plane = 32 * 4 * 4
    for r, band, j, x in ((0, 0, 0, 0), (30, 1, 5, 2), (127, 3, 7, 3), (71, 2, 7, 1)):
        offset = r * plane + ((j * m + band) * x_count + x) * 4
        sample = stages.unpack_samples(data[offset:offset + 4], (1,))
        expect(int(sample[0][0]) == nat_re[r, band * f + j, x] and int(sample[1][0]) == nat_im[r, band * f + j, x],
               f"Doppler cube sample (r {r}, bin {band * f + j}, rx {x})")
    range_data = result.range_cube_bytes()
    for r, c, x in ((3, 17, 2), (100, 31, 3)):
        offset = r * plane + (c * x_count + x) * 4
        sample = stages.unpack_samples(range_data[offset:offset + 4], (1,))
        expect(int(sample[0][0]) == result.range_bins[0][c, x, r], f"range cube sample ({r}, {c}, {x})")
    expect(len(result.power_bytes()) == 128 * 8 * 4, "power map bytes")

    # angle from the snapshot read at the specification's address
    det = result.detections[0]
    offset, length = stages.snapshot_offset(profile, build, det.range_bin, det.doppler_bin)
    expect(length == m * x_count * 4, "snapshot length")
    snap = stages.unpack_samples(data[offset:offset + length], (m * x_count,))
    again = stages.angle_ddm(snap[0], snap[1], tables.cal_re[0], tables.cal_im[0], tables.chan_map[0], profile, 4)[0]
    expect(again.peaks == result.angles[0].peaks and again.gather == result.angles[0].gather, "snapshot by address")

    # TDM correction does not apply in a DDM frame
    corrected = run_frame(re, im, profile.copy(tdm_en=1, tdm_step=700), tables, build, frame_number=9, slot=1)
    expect(corrected.records == result.records and not corrected.tdm_overflow, "tdm_en ignored in DDM")

    # compressed: 16 consecutive samples of a plane per block
    packed = run_frame(re, im, profile.copy(compress=1), tables, build)
    cube = packed.range_cube_bytes()
    expect(len(cube) == 128 * 32 * 4 * 2 == len(packed.doppler_cube_bytes()), "compressed DDM cube sizes")
    for r, block in ((0, 0), (30, 5), (127, 7)):
        flat_re = result.range_cube[0][r].reshape(-1)[16 * block:16 * block + 16]
        flat_im = result.range_cube[1][r].reshape(-1)[16 * block:16 * block + 16]
        components = [int(v) for pair in zip(flat_re, flat_im) for v in pair]
        exponent, mantissas, _ = bfp.encode_block(components)
        offset = r * plane // 2 + 32 * block
        expect(bfp.block_from_bytes(cube[offset:offset + 32]) == bfp.pack_block(exponent, mantissas),
               f"compressed range block ({r}, {block})")
    expect(np.array_equal(packed.power, stages.power_map(*packed.doppler_cube, profile.power_shift, 4)), "power")
    det = packed.detections[0]
    offset, length = stages.snapshot_offset(packed.profile, build, det.range_bin, det.doppler_bin)
    expect(length == 32, "compressed snapshot of one block")
    words = [bfp.block_from_bytes(packed.doppler_cube_bytes()[offset:offset + 32])]
    snap_re, snap_im, _ = bfp.decode_row(words)
    again = stages.angle_ddm(snap_re, snap_im, tables.cal_re[0], tables.cal_im[0], tables.chan_map[0], profile, 4)[0]
    expect(again.peaks == packed.angles[0].peaks, "compressed snapshot by address")
    found = {(d.range_bin, d.doppler_bin) for d in packed.detections}
    expect((30, 5) in found and (71, 7) in found, "compressed frame finds both targets")

    # ingress: L chirps of slot 0, then a recording of two frames
    beats = ingress.beats_from_samples(re, im, num_tx=1)
    beats += [ingress.Beat(b.cycle + 10 ** 6, b.port, b.user, b.last, b.data) for b in beats]
    out = run_recording(beats, tables, profile, build)
    expect([fr.status for fr in out.ingress.frames] == ["complete", "complete"], "two DDM frames")
    expect(out.frames[0].records == result.records and out.frames[1].header[5] >> 8 & 1 == 1, "recorded frames")
    expect(not out.frames[0].errors & stages.error_mask("slot_error"), "slot 0 is in sequence")

    # a nonzero slot is out of sequence, a 33rd chirp is an excess chirp
    slots = [0] * 32
    slots[6] = 6
    beats = ingress.beats_from_samples(re, im, slots=slots)
    extra = ingress.beats_from_samples(re[:1], im[:1], num_tx=1, start_cycle=beats[-1].cycle + 1, frame_start=False)
    framed = ingress.frame_ingress(beats + extra, build, ingress.all_granted(profile))
    frame = framed.frames[0]
    expect(frame.status == "complete" and frame.slot_error_chirps == {6} and framed.excess_chirps == 1,
           f"slot error and excess chirp: {frame.status} {frame.slot_error_chirps} {framed.excess_chirps}")
    expect(not frame.re[6].any() and np.array_equal(frame.re[7], re[7]), "the out-of-sequence chirp is zero")
    tdm_profile = profile.copy(mimo=0)
    framed = ingress.frame_ingress(beats, build, ingress.all_granted(tdm_profile))
    expect(framed.frames[0].status == "open", "a TDM frame waits for L NUM_TX chirps")

    # compare against dumps, one Doppler sample and one record changed
    import io
    observed = {"range_cube_bytes": result.range_cube_bytes(), "power_bytes": result.power_bytes(),
                "records": [list(w) for w in result.records], "header": list(result.header)}
    doppler = bytearray(result.doppler_cube_bytes())
    offset = 30 * plane + ((5 * m + 1) * x_count + 2) * 4
    doppler[offset] ^= 1
    observed["doppler_cube_bytes"] = bytes(doppler)
    observed["records"][0][0] ^= stages.FLAG_AMBIGUOUS
    text = io.StringIO()
    expect(compare.compare_frame(result, observed, out=text) == 2, f"two mismatches: {text.getvalue()}")
    expect("doppler_cube (30, 5, 1, 2)" in text.getvalue() and "ambiguous" in text.getvalue(), text.getvalue())
    text = io.StringIO()
    packed_observed = {"range_cube_bytes": packed.range_cube_bytes(), "doppler_cube_bytes": packed.doppler_cube_bytes(),
                       "power_bytes": packed.power_bytes(), "header": list(packed.header)}
    expect(compare.compare_frame(packed, packed_observed, out=text) == 0, f"compressed DDM dumps {text.getvalue()}")


def check_ddm_traffic():
    build = Build()
    profile = _ddm_profile(n_log2=9, l_log2=7, ddm_bands=2)
    beats = traffic.frame_beats(profile, build, kept=10, records=13)
    expect(beats == [131072, 131072 + 2048, 1 + 7, 131072, 10 * 8], f"raw DDM frame {beats}")
    beats = traffic.frame_beats(profile.copy(compress=1), build, kept=10, records=13)
    expect(beats == [65536, 65536 + 2048, 1 + 7, 65536, 10 * 4], f"compressed DDM frame {beats}")
    small = _ddm_profile(compress=1)
    beats = traffic.frame_beats(small, Build(num_rx=4), kept=3, records=0)
    expect(beats == [1024, 1024 + 128, 1, 1024, 3], f"rx4 compressed DDM frame {beats}")

    # bursts tile the cube and the power map once, runs at 512-byte steps
    cases = ((Build(num_rx=4), small), (Build(num_rx=8), small.copy(compress=0, ddm_bands=3, l_log2=6)),
             (build, profile.copy(ddm_bands=4, l_log2=8)))
    for test_build, test_profile in cases:
        bursts = traffic.ddm_bursts(test_profile, test_build)
        size = test_profile.cube_bytes(test_build)
        for client in ("cube", "fill", "write_back"):
            spans = sorted(bursts[client])
            expect(spans[0][0] == 0 and all(a + 32 * b == c for (a, b), (c, _) in zip(spans, spans[1:]))
                   and spans[-1][0] + 32 * spans[-1][1] == size, f"{client} bursts tile the cube")
            expect(all(offset % 256 == 0 for offset, _ in spans), f"{client} bursts aligned")
        expect(all(b == 16 and a % 512 == 0 for a, b in bursts["fill"]), "16-beat fill bursts")
        expect(all(b == 8 for _, b in bursts["cube"]), "8-beat tiles")
        power = bursts["power"]
        expect([a for a, _ in power] == [r * test_profile.fold * 4 for r in range(test_profile.n)]
               and all(b == test_profile.fold // 8 for _, b in power), "power rows")
    expect(traffic.frame_beats(Profile(n_log2=9, l_log2=5), build, 10, 13)[0] == 393216, "TDM frame unchanged")




def check_ddm_figures(quick):
    build, profile, tables = _ddm_setup(range_scale=0x7F, doppler_scale=0x1F, power_shift=0, cfar_alpha_d=600)
    if not quick:
        build = Build(range_max=512)
        # Empty bands {0, 1, 3, 7} meet any rotation of themselves in one band at most. Each transmitter
        # gets 1/12 of the ADC range, so the weak target needs a lighter scaling schedule than in TDM.
        profile = profile.copy(n_log2=9, l_log2=7, ddm_bands=4, range_scale=0xFF, doppler_scale=0x0F,
                               power_shift=4, tx_enable=0xFFF, tx_band=(2, 4, 5, 6, 8, 9, 10, 11, 12, 13, 14, 15))
        tables = Tables(build=build)
        tables.set_range_window(0, hann_window(profile.n))
        tables.set_doppler_window(0, hann_window(profile.loops))
    expect(profile.is_valid(build), "figure profile valid")
    n, loops, m, f = profile.n, profile.loops, profile.bands, profile.fold

    # the scene: every enabled transmitter in every chirp with its band phase, disabled ones silent
    one = Target(17.0, 3.0, 2.0, 0.0, 1000.0)
    re, im = synth_samples([one], profile.copy(), tables, build, noise=0.0)
    chan_map = tables.chan_map[0]
    for c, x, k in ((0, 0, 0), (5, 1, 9), (loops - 1, 3, n - 1)):
        value = 0
        for tx in range(12):
            if profile.tx_enable >> tx & 1:
                v = tx * build.num_rx + x
                turns = (17 * k / n + 3 * c / loops + profile.tx_band[tx] * c / m + 2 * (chan_map[v] & 0x3F) / 64)
                value += 1000 * np.exp(2j * np.pi * turns)
        expect(abs(re[c, x, k] - value.real) <= 0.5 and abs(im[c, x, k] - value.imag) <= 0.5,
               f"DDM scene sample ({c}, {x}, {k})")
    silent = synth_samples([one], profile.copy(tx_enable=0), tables, build, noise=0.0)
    expect(not silent[0].any() and not silent[1].any(), "no transmitter enabled, no signal")

    # float64 fold-major cube against a plain transform of its own range cube
    strong = Target(n * 0.2 + 0.3, 2.0 * f + 3.4, 5.3, 0.0, 16000 / bin(profile.tx_enable).count("1"))
    weak = Target(n * 0.08 + 0.6, -loops * 0.3, -8.0, 0.0, strong.amplitude / 1000)
    re, im = synth_samples([strong, weak], profile, tables, build, noise=0.5, seed=6)
    reference = float_chain(re, im, profile, tables, build)
    window = tables.doppler_window[0][:loops] / 32768.0
    gain = 2.0 ** -bin(profile.doppler_scale & (loops - 1)).count("1")
    natural = np.fft.fft(reference.range_cube * window[None, :, None], axis=1) * gain
    for band, j in ((0, 0), (m - 1, f - 1), (1, 3)):
        expect(np.allclose(reference.doppler_cube[:, j * m + band], natural[:, band * f + j]), f"float row {j * m + band}")
    want_power = (np.abs(natural) ** 2).reshape(n, m, f, build.num_rx).sum(axis=(1, 3)) / 2.0 ** profile.power_shift
    expect(np.allclose(reference.power, want_power), "float folded power")

    # accuracy of the bit-true chain on the fold-major cube, and both targets found at j + q* F
    cells = [(round(t.range_bin), round(t.doppler_bin) % loops) for t in (strong, weak)]
    result, figures, found = requirement_figures(re, im, profile, tables, cells, build)
    expect(figures.passes(), f"DDM accuracy: {figures.report()}")
    expect(all(found), f"DDM targets 60 dB apart not both detected: {found}")
    strongest = [a for d, a in zip(result.detections, result.angles) if (d.range_bin, d.doppler_bin) == (
        cells[0][0], cells[0][1] % f)]
    expect(strongest and strongest[0].doppler_offset == cells[0][1] // f * f and not strongest[0].ambiguous,
           "strong target's q* and flag")
    return figures.report()


# VELOCITY DISAMBIGUATION

# The VD profile of the default build: 20 us A chirps and 30 us B chirps, L = 128, window -16 to 15
VD_EXAMPLE_RATES = (27962027, 1118481, 2236962)
VD_EXAMPLE_WORD = 0x03201001


def _vd_profile(timing=None, **changes):
    """VD profile at N = 128, L = 128 with the rates of the chirp timing (the VD profile's by default)."""
    from .reference import VdTiming, vd_rates

    rates = vd_rates(timing or VdTiming(), 1 << changes.get("l_log2", 7), 12)
    values = dict(n_log2=7, l_log2=7, range_scale=0x55, doppler_scale=0x15, power_shift=4, cfar_gd=1, cfar_td=4,
                  cfar_alpha_d=800, cfar_peak_en=1, az_scale=0x3F, el_scale=0x0, vd=1, vd_k_lo=-16, vd_k_count=32,
                  vd_ambig_shift=3, vd_delay=rates[0], vd_delay_step=rates[1], vd_slot_step=rates[2])
    values.update(changes)
    return Profile(**values)


def _vd_snapshot(targets, timing, num_rx=4, loops=128):
    """Float-synthesized snapshot (a, b) of one cell from the chirp timing, quantized to 16 bits.

    targets are (u, amplitude, receive turn, phase): channel x of a target
    has the extra phase 2 pi turn x / NUM_RX, so two targets of different
    turn have cross terms that cancel over the receive channels. A
    bin-centred target's Doppler cell holds its phase at the first sample
    of each chirp, which is what is synthesized here.
    """
    from .reference import measured_delays

    delays, steps, pair = measured_delays(timing, loops, 12)
    per_bin = pair * loops / 2
    slots = np.arange(12 * num_rx) // num_rx
    rx = np.arange(12 * num_rx) % num_rx
    a = np.zeros(12 * num_rx, dtype=np.complex128)
    b = np.zeros_like(a)
    for u, amplitude, turn, phase in targets:
        common = amplitude * np.exp(2j * np.pi * turn * rx / num_rx + 1j * phase)
        a += common * np.exp(2j * np.pi * u * steps[slots] / per_bin)
        b += common * np.exp(2j * np.pi * u * (steps[slots] + delays[slots]) / per_bin)

    def quantize(z):
        return np.floor(z.real + 0.5).astype(np.int64), np.floor(z.imag + 0.5).astype(np.int64)

    return quantize(a) + quantize(b)


def _vd_decide(targets, d, profile, timing=None, num_rx=4):
    from .reference import VdTiming

    return stages.vd_decide(*_vd_snapshot(targets, timing or VdTiming(), num_rx, profile.loops), d, profile, 12, num_rx)


def check_vd_profile():
    from .params import regions_valid
    from .reference import VdTiming, vd_rates

    build = Build()
    expect(vd_rates(VdTiming(), 128, 12) == VD_EXAMPLE_RATES, f"rates of the VD profile {vd_rates(VdTiming(), 128, 12)}")
    profile = _vd_profile(n_log2=9, cfar_gd=2, cfar_td=8)
    words = profile.to_registers()
    expect(words[0x140] == VD_EXAMPLE_WORD, f"profile word 0x140 {words[0x140]:#010x}")
    expect([words[o] for o in (0x144, 0x148, 0x14C)] == [0x01AAAAAB, 0x00111111, 0x00222222], "rate words")
    expect(Profile.from_registers(words) == profile and profile.vd_k_lo == -16, "staging words back to the profile")
    committed = {offset + 0x80: value for offset, value in words.items()}
    expect(max(committed) == 0x1CC and Profile.from_registers(committed, base=0x180) == profile, "committed words")
    negative = _vd_profile(vd_delay_step=-5)
    expect(negative.to_registers()[0x148] == 0xFFFFFFFB and Profile.from_registers(negative.to_registers()) == negative,
           "a negative rate is a 32-bit two's complement word")
    expect(0x140 not in Profile().to_registers() and Profile().vd == 0, "a reset profile writes no VD word")
    expect(profile.is_valid(build) and profile.doppler_cells == 64 and profile.chirps(build) == 128 * 12,
           "the VD profile is valid, L/2 cells, L NUM_TX chirps")
    expect(profile.plane_bytes(build) == Profile().plane_bytes(build) and profile.power_bytes() == 512 * 64 * 4,
           "TDM plane, power map of L/2 cells")

    # each refusal once
    refused = {
        "mimo set": profile.copy(mimo=1, ddm_bands=2, tx_enable=1),
        "l_log2 5": profile.copy(l_log2=5, cfar_gd=1, cfar_td=2),
        "CFAR window over L/2": profile.copy(l_log2=6, cfar_gd=4, cfar_td=12),
        "K 0": profile.copy(vd_k_count=0),
        "K 33": profile.copy(vd_k_lo=-16, vd_k_count=33),
        "k_lo + K - 1 = 16": profile.copy(vd_k_lo=-15, vd_k_count=32),
        "vd_delay_step 0": profile.copy(vd_delay_step=0),
    }
    for name, case in refused.items():
        expect(not case.is_valid(build), f"{name} must be refused")
    expect(refused["CFAR window over L/2"].copy(vd=0).is_valid(build), "the same CFAR window fits L in TDM")
    expect(profile.copy(l_log2=6, cfar_gd=4, cfar_td=11).is_valid(build), "CFAR window of 31 cells at L/2 = 32")
    expect(profile.copy(vd_k_lo=15, vd_k_count=1).is_valid(build) and profile.copy(vd_k_lo=-16, vd_k_count=1)
           .is_valid(build), "windows of one wrap count at both ends")
    three = vd_rates(VdTiming(period_b=60e-6), 128, 12)
    expect(profile.copy(vd_delay=three[0], vd_delay_step=three[1], vd_slot_step=three[2]).is_valid(build),
           "aliasing rates of T_B = 3 T_A are granted")
    expect(profile.copy(vd_delay=0, vd_slot_step=0, vd_ambig_shift=31).is_valid(build), "rates and shift unchecked")
    expect(profile.copy(vd=0, vd_k_count=0, vd_delay_step=0, l_log2=5, cfar_gd=1, cfar_td=2).is_valid(build),
           "VD fields unchecked without vd")

    # power region of N L/2 words, cube region of TDM
    cube = 512 * 128 * 192 * 4
    power = 512 * 64 * 4
    args = ([0, cube], cube, [2 * cube, 2 * cube + power], power, 2 * cube + 2 * power, 32 + 2 * 4096 * 16)
    expect(regions_valid(profile, build, *args), "VD regions fit")
    expect(not regions_valid(profile.copy(vd=0), build, *args), "the same power region is too small for TDM")
    expect(not regions_valid(profile, build, [0, cube - 4096], cube - 4096, *args[2:]), "VD cube of TDM size")
    expect(not regions_valid(profile, build, args[0], args[1], [2 * cube, 2 * cube + power], power - 4096,
                             *args[4:]), "VD power region too small")


def check_vd_doppler():
    build = Build(num_rx=4)
    rng = np.random.default_rng(81)
    for l_log2 in (6, 7, 8):
        loops, half = 1 << l_log2, 1 << (l_log2 - 1)
        scale = int(rng.integers(0, 1 << (l_log2 - 1)))
        cube_re = rng.integers(-30000, 30001, (3, loops, build.num_vch))
        cube_im = rng.integers(-30000, 30001, (3, loops, build.num_vch))
        window = rng.integers(0, 65536, 256)
        re, im, flag = stages.doppler_vd(cube_re, cube_im, l_log2, scale, window)
        again = stages.doppler_vd(cube_re, cube_im, l_log2, scale | 1 << (l_log2 - 1), window)
        expect(np.array_equal(again[0], re) and again[2] == flag, f"L {loops}: scaling bit l_log2 - 1 is ignored")

        # each profile by the text: window entry j on rows 2j and 2j + 1, L/2 points, bin d to row 2d + h
        any_clip = False
        for parity in (0, 1):
            rows = np.arange(half) * 2 + parity
            w = window[:half]
            u_re = np.clip(fixed.round(cube_re[:, rows] * w[None, :, None], 15), -32768, 32767)
            u_im = np.clip(fixed.round(cube_im[:, rows] * w[None, :, None], 15), -32768, 32767)
            any_clip |= bool(np.any(u_re != fixed.round(cube_re[:, rows] * w[None, :, None], 15)))
            any_clip |= bool(np.any(u_im != fixed.round(cube_im[:, rows] * w[None, :, None], 15)))
            for r, v in ((0, 0), (2, 47), (1, 13)):
                bins_re, bins_im, clipped = fft(u_re[r, :, v], u_im[r, :, v], l_log2 - 1, scale)
                bins_re, bins_im = to_natural(bins_re, bins_im, l_log2 - 1)
                expect(np.array_equal(re[r, rows, v], bins_re) and np.array_equal(im[r, rows, v], bins_im),
                       f"L {loops}: profile {'AB'[parity]} of ({r}, {v})")
        expect(flag or not any_clip, f"L {loops}: a window clip sets the flag")

        # power over both profiles and every channel, one shift and cap
        power = stages.power_map(re, im, 3, bands=stages.VD_ROWS)
        expect(power.shape == (3, half), f"power shape {power.shape}")
        for r, d in ((0, 0), (1, half - 1), (2, half // 2)):
            total = sum(int(re[r, 2 * d + h, v]) ** 2 + int(im[r, 2 * d + h, v]) ** 2
                        for h in (0, 1) for v in range(build.num_vch))
            expect(power[r, d] == min(total >> 3, (1 << 32) - 1), f"VD power ({r}, {d})")
    ones = np.zeros((1, 64, 4), dtype=np.int64)
    ones[0, 0:2, 0] = 1
    expect(stages.power_map(ones, ones * 0, 1, bands=2)[0, 0] == 1, "both profiles summed before the shift")
    full = np.full((1, 64, 192), -32768)
    expect(stages.power_map(full, full, 0, bands=2)[0, 0] == (1 << 32) - 1, "cap at 32 bits")
    expect(stages.power_map(full, full, 8, bands=2)[0, 0] == (2 * 192 * 2 ** 31) >> 8, "40-bit sum before the shift")

    # a tone per profile lands at its bin in its own rows
    j = np.arange(32)
    cube_re = np.zeros((1, 64, 4), dtype=np.int64)
    cube_im = np.zeros_like(cube_re)
    cube_re[0, 0::2] = np.round(8000 * np.cos(2 * np.pi * 5 * j / 32))[:, None]
    cube_im[0, 0::2] = np.round(8000 * np.sin(2 * np.pi * 5 * j / 32))[:, None]
    cube_re[0, 1::2] = np.round(8000 * np.cos(2 * np.pi * -3 * j / 32))[:, None]
    cube_im[0, 1::2] = np.round(8000 * np.sin(2 * np.pi * -3 * j / 32))[:, None]
    re, im, _ = stages.doppler_vd(cube_re, cube_im, 6, 0x1F, np.full(256, 32768))
    loud = sorted(int(row) for row in np.argwhere(np.abs(re[0, :, 0]) + np.abs(im[0, :, 0]) > 1000).ravel())
    expect(loud == [2 * 5, 2 * 29 + 1], f"A bin 5 in row 10 and B bin 29 in row 59, loud rows {loud}")


def check_vd_cfar():
    build = Build()
    rng = np.random.default_rng(83)
    for index in range(9):
        l_log2 = (6, 7, 8)[index % 3]
        half = 1 << (l_log2 - 1)
        guard = int(rng.integers(0, 5))
        train = int(rng.integers(1, min(16, (half - 1) // 2 - guard) + 1))
        tr = int(rng.integers(1, 9))
        profile = _vd_profile(l_log2=l_log2, cfar_range_en=index % 2, cfar_peak_en=(index // 2) % 2,
                              cfar_mode=index % 3, cfar_gd=guard, cfar_td=train, cfar_tr=tr,
                              cfar_os_k=int(rng.integers(1, 2 * tr + 1)), cfar_alpha_d=int(rng.integers(0, 1 << 10)),
                              cfar_alpha_r=int(rng.integers(0, 1 << 10)))
        expect(profile.is_valid(build), f"VD CFAR profile {index} not valid")
        power = rng.integers(0, 1 << int(rng.integers(2, 33)), (profile.n, half))
        if index % 3 == 0:
            power = rng.integers(0, 3, (profile.n, half))
        detected, noise, _ = stages.cfar(power, profile)
        want_detected, want_noise = _brute_cfar(power, profile)
        bad = np.argwhere((detected != want_detected) | (noise != want_noise))
        expect(len(bad) == 0, f"VD CFAR case {index} (L/2 {half}): cell {bad[:1].tolist()} differs")

    # training cells across the wrap of a 32-cell row, by hand
    profile = _vd_profile(l_log2=6, cfar_gd=1, cfar_td=2, cfar_alpha_d=256, cfar_peak_en=0)
    power = np.zeros((128, 32), dtype=np.int64)
    power[5, [29, 30, 31, 0, 2, 3, 4]] = [1, 2, 4, 1000, 8, 16, 32]
    threshold = stages.cfar(power, profile)[2].doppler_threshold
    expect(threshold[5, 0] == 1 + 2 + 16 + 8 and threshold[5, 31] == 1 + 0 + 0 + 8,
           f"wrap mod 32 {threshold[5, [0, 31]]}")
    detected, noise, _ = stages.cfar(power, profile)
    kept, _ = stages.detection_list(detected, power, noise, 64)
    expect([(det.range_bin, det.doppler_bin) for det in kept][:1] == [(5, 0)] and all(d.doppler_bin < 32 for d in kept),
           "detections (r, d) with d below L/2")


def _brute_vd(a, b, d, profile, num_rx):
    """Scores, k* and flag of one snapshot by the text of the rules, with Python ints."""
    cross = []
    for s in range(12):
        ci = cq = 0
        for x in range(num_rx):
            (ai, aq), (bi, bq) = a[s * num_rx + x], b[s * num_rx + x]
            ci += ai * bi + aq * bq
            cq += ai * bq - aq * bi
        cross.append((ci, cq))
    shift = next(e for e in range(20) if all(-(1 << 17) <= _exact_round(c, e) <= (1 << 17) - 1
                                             for pair in cross for c in pair))
    normalized = [(_exact_round(ci, shift), _exact_round(cq, shift)) for ci, cq in cross]
    half = profile.loops // 2
    ds = d if d < half // 2 else d - half
    delay = profile.vd_delay - (1 << 32) * (profile.vd_delay >> 31)
    step = profile.vd_delay_step - (1 << 32) * (profile.vd_delay_step >> 31)
    scores = {}
    for k in range(profile.vd_k_lo, profile.vd_k_lo + profile.vd_k_count):
        total = 0
        for s, (ci, cq) in enumerate(normalized):
            ph = ((delay + s * step) * (ds + k * half)) % (1 << 32)
            t = ((ph + (1 << 21)) >> 22) % 1024
            total += ci * math.floor(16384 * math.cos(2 * math.pi * t / 1024) + 0.5) \
                - cq * math.floor(-16384 * math.sin(2 * math.pi * t / 1024) + 0.5)
        scores[k] = total
    best = max(scores.values())
    wrap = min(k for k, score in scores.items() if score == best)
    if len(scores) == 1:
        return shift, list(scores.values()), wrap, best <= 0
    second = max(score for k, score in scores.items() if k != wrap)
    return shift, list(scores.values()), wrap, best <= 0 or best - second <= best >> profile.vd_ambig_shift


def check_vd_decision():
    from .reference import VdTiming

    rng = np.random.default_rng(84)
    timing = VdTiming()

    # random snapshots, windows and rates against the rule text, K of 1, 8 and 32 among them
    for trial in range(40):
        count = (1, 8, 32)[trial % 3] if trial < 30 else int(rng.integers(1, 33))
        low = int(rng.integers(-16, 17 - count))
        profile = _vd_profile(vd_k_lo=low, vd_k_count=count, vd_ambig_shift=int(rng.integers(0, 32)),
                              vd_delay=int(rng.integers(0, 1 << 32)), vd_delay_step=int(rng.integers(1, 1 << 32)),
                              l_log2=int(rng.integers(6, 9)))
        level = 1 << int(rng.integers(0, 16))
        a = rng.integers(-level, level, (48, 2))
        b = rng.integers(-level, level, (48, 2))
        if trial % 9 == 4:
            a[:] = -32768
            b[:, 0], b[:, 1] = -32768, 32767
        d = int(rng.integers(0, profile.loops // 2))
        got = stages.vd_decide(a[:, 0], a[:, 1], b[:, 0], b[:, 1], d, profile, 12, 4)
        shift, scores, wrap, ambiguous = _brute_vd(a.tolist(), b.tolist(), d, profile, 4)
        expect((got.shift, got.scores, got.wrap, got.ambiguous) == (shift, scores, wrap, ambiguous),
               f"decision trial {trial} (K {count})")
        expect(got.wraps == list(range(low, low + count)) and (got.second is None) == (count == 1), "window")

    # a component exactly halfway at its shift goes to the even neighbour
    cross = [((1 << 18) + (1 << 0), 0), (3 << 17, -(5 << 0))] + [(0, 0)] * 10
    shift, normalized = stages.vd_normalize(cross)
    expect(shift == 2 and normalized[1] == (_exact_round(3 << 17, 2), _exact_round(-5, 2)) and normalized[1][1] == -1,
           f"shift and halfway rounding {shift} {normalized[:2]}")
    expect(stages.vd_normalize([(-(1 << 17), (1 << 17) - 1)] + [(0, 0)] * 11)[0] == 0, "18-bit range at e = 0")
    expect(stages.vd_normalize([((1 << 17) - 1 + 1, 0)] + [(0, 0)] * 11)[0] == 1, "2^17 needs e = 1")
    expect(stages.vd_normalize([(-(1 << 35), 1 << 35)] + [(0, 0)] * 11)[0] == 19, "largest products fit at e = 19")

    # ties go to the lowest k and leave S2 = S1, so the flag is set; a negative best is flagged
    zero = np.zeros(48, dtype=np.int64)
    flat = stages.vd_decide(zero, zero, zero, zero, 3, _vd_profile(vd_k_lo=-3, vd_k_count=8), 12, 4)
    expect(flat.wrap == -3 and flat.second == flat.best == 0 and flat.ambiguous, "all scores equal")
    single = _vd_profile(vd_k_lo=14, vd_k_count=1)
    hit = _vd_decide([(890, 8000, 0, 0.4)], 58, single, timing)
    expect(hit.wrap == 14 and not hit.ambiguous and hit.second is None, "K = 1 target in the window")
    miss = _vd_decide([(890 - 64, 8000, 0, 0.4)], 58, single, timing)
    expect(miss.wrap == 14 and miss.best < 0 and miss.ambiguous, "K = 1 flags only a best score not above zero")

    # targets at several wrap counts, both window edges among them, reported at their own u with the flag clear
    for count, low, speeds in ((32, -16, (890, -890, -1056, 991, -1024, 960, 100, -100, 980, -980, 0, 31, -32, 500.4)),
                               (8, -4, (-288, 223, 0, 130, -130, 200.3))):
        profile = _vd_profile(vd_k_lo=low, vd_k_count=count)
        for index, u in enumerate(speeds):
            d = int(np.floor(u + 0.5)) % 64
            decision = _vd_decide([(u, 6000, 0, 0.3 * index)], d, profile, timing)
            reported = stages.signed_bin(d, 64) + decision.wrap * 64
            expect(reported == int(np.floor(u + 0.5)) and not decision.ambiguous,
                   f"K {count}: target at u {u} reported at {reported}, flag {decision.ambiguous}")


def check_vd_example():
    from .reference import VdTiming, measured_delays

    # the example of the specification: u = 890 at the VD profile, range bin 200
    timing = VdTiming()
    delays, steps, pair = measured_delays(timing, 128, 12)
    expect(np.allclose(delays * 1e6, 250 + 10 * np.arange(12)) and abs(pair - 600e-6) < 1e-12, "Delta_s and T_pair")
    profile = _vd_profile(n_log2=9)
    d = 890 % 64
    expect((d, stages.signed_bin(d, 64)) == (58, -6), "d and ds")
    ph = [0xCB55567E, 0x06AAAB98, 0x420000B2, 0x7D5555CC, 0xB8AAAAE6, 0xF4000000, 0x2F55551A, 0x6AAAAA34, 0xA5FFFF4E,
          0xE1555468, 0x1CAAA982, 0x57FFFE9C]
    idx = [813, 27, 264, 501, 739, 976, 189, 427, 664, 901, 115, 352]
    ph_s = [0x00000000, 0x76AAAA34, 0xED555468, 0x63FFFE9C, 0xDAAAA8D0, 0x51555304, 0xC7FFFD38, 0x3EAAA76C,
            0xB55551A0, 0x2BFFFBD4, 0xA2AAA608, 0x1955503C]
    idx_s = [0, 475, 949, 400, 875, 325, 800, 251, 725, 176, 651, 101]
    for s in range(12):
        phase = ((profile.vd_delay + s * profile.vd_delay_step) * 890) % (1 << 32)
        expect(phase == ph[s] and stages.phase_index(phase) == idx[s], f"slot {s}: ph {phase:#010x}")
        expect(abs(phase / 2 ** 32 - (890 * delays[s] / (pair * 64)) % 1) < 1e-6, f"slot {s}: B lead")
    expect(stages.vd_rotation_indexes(profile, 890, 12) == idx_s, "rotation indexes")
    expect([(s * profile.vd_slot_step * 890) % (1 << 32) for s in range(12)] == ph_s, "rotation phases")

    decision = _vd_decide([(890, 8000, 0, 0.3)], d, profile, timing, num_rx=16)
    expect(decision.indexes[decision.wraps.index(14)] == idx, "table indexes of k = 14")
    best = decision.scores[decision.wraps.index(14)]
    fractions = {k: decision.scores[decision.wraps.index(k)] / best for k in range(10, 16)}
    want = {10: 0.230, 11: -0.500, 12: 0.754, 13: -0.935, 14: 1.0, 15: -0.935}
    expect(all(abs(fractions[k] - want[k]) < 0.004 for k in want), f"score fractions {fractions}")
    expect(decision.wrap == 14 and decision.best == best and decision.second == decision.scores[decision.wraps.index(12)],
           "k* 14, S1 = S_14, S2 = S_12")
    expect(not decision.ambiguous and abs((best - decision.second) / best - 0.246) < 0.004, "gap 0.246, flag clear")
    shift2 = _vd_decide([(890, 8000, 0, 0.3)], d, profile.copy(vd_ambig_shift=2), timing, num_rx=16)
    expect(shift2.wrap == 14 and shift2.ambiguous, "vd_ambig_shift 2 flags it")

    # between bins the runner-up rises to 0.758 of the best, under the gap of vd_ambig_shift 3
    for offset in np.linspace(-0.5, 0.5, 21):
        between = _vd_decide([(890 + offset, 8000, 0, 0.3)], d, profile, timing)
        expect(between.wrap == 14 and not between.ambiguous and between.second / between.best < 0.759,
               f"u {890 + offset:.2f}: S2 at {between.second / between.best:.4f} of S1")

    # record word 0 of a single record in range bin 200
    det = stages.Detection(200, d, 1 << 20, 1 << 10)
    result = stages.AngleResult([stages.Peak(0, 5, 9, 5 * 256, 0)], False, 0, decision.ambiguous, decision, decision.wrap)
    expect(stages.records([det], [result])[0][0] == 0x003A38C8, "record word 0")

    # the review's sign case: u = +100 at d 36, ds -28; the conjugate table would take k = -1
    sign = _vd_decide([(100, 8000, 0, 1.1)], 36, profile, timing)
    expect(sign.wrap == 2 and not sign.ambiguous, f"u = +100 gives k* {sign.wrap}")
    conjugate = [sum(ci * int(TWIDDLE_RE[t]) + cq * int(TWIDDLE_IM[t]) for (ci, cq), t in zip(sign.normalized, slots))
                 for slots in sign.indexes]
    order = sorted(range(32), key=lambda i: -conjugate[i])
    matched = sign.scores[sign.wraps.index(2)]
    expect(sign.wraps[order[0]] == -1 and abs(conjugate[order[0]] / matched - 0.92) < 0.01
           and abs(conjugate[order[1]] / matched - 0.752) < 0.01,
           f"conjugate table: k {sign.wraps[order[0]]} at {conjugate[order[0]] / matched:.3f}")


def check_vd_limits():
    from .reference import VdTiming

    timing = VdTiming()
    profile = _vd_profile()

    # two targets in one cell at k = 0 and k = j, cross terms cancelling over the receive channels.
    # Equal powers tie two hypotheses mirrored about j / 2; the table gives the lower one.
    table = {1: ((-2, 3), True, 0, False), 2: ((0, 2), True, 0, False), 3: ((-2, 5), True, 0, False),
             4: ((2,), False, 0, True), 5: ((0, 5), True, 0, False), 6: ((2, 4), True, 0, False)}
    lowest = 0
    for j, (equal_wraps, equal_flag, weak_wrap, weak_flag) in table.items():
        for ds in (-6, 17):
            pair = [(ds, 6000, 0, 0.0), (ds + 64 * j, 6000, 1, 0.9)]
            equal = _vd_decide(pair, ds % 64, profile, timing)
            expect(equal.wrap in equal_wraps and equal.ambiguous == equal_flag,
                   f"j {j}, ds {ds}, equal powers: k* {equal.wrap} flag {equal.ambiguous}")
            lowest += equal.wrap == equal_wraps[0]
            pair[1] = (ds + 64 * j, 3000, 1, 0.9)
            weak = _vd_decide(pair, ds % 64, profile, timing)
            expect(weak.wrap == weak_wrap and weak.ambiguous == weak_flag,
                   f"j {j}, ds {ds}, second 6 dB down: k* {weak.wrap} flag {weak.ambiguous}")

    # a target at k = 16 outside the window -16 to 15
    for ds in (-6, 20):
        outside = _vd_decide([(ds + 16 * 64, 8000, 0, 0.2)], ds % 64, profile, timing)
        expect(outside.wrap == 14 and not outside.ambiguous and abs(outside.second / outside.best - 0.31) < 0.01,
               f"k = 16 gives k* {outside.wrap} with S2 at {outside.second / outside.best:.3f} of S1")

    # rates of T_B = 3 T_A alias k and k + 24
    three = VdTiming(period_b=60e-6)
    alias = _vd_profile(three)
    for u in (901, -635):
        decision = _vd_decide([(u, 8000, 0, 0.5)], u % 64, alias, three)
        expect(decision.wrap == -10 and decision.ambiguous, f"T_B = 3 T_A: u {u} gives k* {decision.wrap}")
    return f"equal pairs decided at the table's k* in {lowest} of 12 cases, at its mirror in the rest"


def check_vd_angle():
    from .reference import VdTiming

    build = Build(num_rx=4)
    rng = np.random.default_rng(85)
    profile = _vd_profile()
    chan_map = np.array([map_entry(0, v) for v in range(48)])
    chan_map[5] &= 0x7FFF
    cal_re = rng.integers(-16384, 16385, 48)
    cal_im = rng.integers(-16384, 16385, 48)

    # the walk rotates the A half by W[idx_s] of u_k* ahead of calibration, the B half only decides
    snap = _vd_snapshot([(-700.2, 9000, 0, 0.8)], VdTiming(), 4)
    snap_re = np.concatenate([snap[0], snap[2]])[None]
    snap_im = np.concatenate([snap[1], snap[3]])[None]
    d = int(np.floor(-700.2 + 0.5)) % 64
    result = stages.angle_vd(snap_re, snap_im, [d], cal_re, cal_im, chan_map, profile, 12, 4, keep_spectra=True)[0]
    u = stages.signed_bin(d, 64) + result.wrap * 64
    expect(u == -700 and not result.ambiguous, f"u {u}")
    for v in range(48):
        s = v // 4
        phase = (s * profile.vd_slot_step * u) % (1 << 32)
        t = ((phase + (1 << 21)) >> 22) % 1024
        w_re = math.floor(16384 * math.cos(2 * math.pi * t / 1024) + 0.5)
        w_im = math.floor(-16384 * math.sin(2 * math.pi * t / 1024) + 0.5)
        turned = fixed.cmul(int(snap[0][v]), int(snap[1][v]), w_re, w_im, 14)
        cell = fixed.cmul(turned[0], turned[1], int(cal_re[v]), int(cal_im[v]), 14)
        want = cell[:2] if v != 5 else (0, 0)
        expect((result.grid_re[0, v], result.grid_im[0, v]) == want, f"grid cell of channel {v}")

    # a rotation clip counts only on a valid channel
    loud_re = np.zeros((1, 96), dtype=np.int64)
    loud_im = np.zeros_like(loud_re)
    loud_re[0, 5], loud_im[0, 5] = -32768, -32768
    loud_re[0, 48 + 5], loud_im[0, 48 + 5] = 1000, 0
    unit = np.full(48, 16384)
    low = _vd_profile(vd_k_lo=2, vd_k_count=1)
    quiet = stages.angle_vd(loud_re, loud_im, [5], unit, unit * 0, chan_map, low, 12, 4)[0]
    expect(not quiet.overflow, "a clip on a channel with no map entry is not counted")
    loud_re[0, 4], loud_im[0, 4] = -32768, -32768
    loud_re[0, 48 + 4] = 1000
    clipped = stages.angle_vd(loud_re, loud_im, [5], unit, unit * 0, chan_map, low, 12, 4)[0]
    expect(stages.vd_rotation_indexes(low, 5 + 128, 12)[1] % 256 != 0 and clipped.overflow, "rotation clip counted")
    expect(stages.records([stages.Detection(1, 5, 9, 1)], [clipped])[0][0] & stages.FLAG_ANGLE_OVERFLOW, "bit 26")

    # record bits [15:10] and 27, header bit 14, TDM and DDM untouched
    det = stages.Detection(77, 40, 1 << 20, 1 << 10)
    result = stages.AngleResult([stages.Peak(0, 0, 9, 10, 0), stages.Peak(1, 1, 8, 7, 0)], False, 0, True, None, -16)
    words = stages.records([det], [result])
    expect(words[0][0] == 77 | 0b110000 << 10 | 40 << 16 | stages.FLAG_HAS_SECOND | stages.FLAG_AMBIGUOUS
           and words[1][0] == 77 | 0b110000 << 10 | 40 << 16 | 1 << 24 | stages.FLAG_AMBIGUOUS, f"VD records {words}")
    head = stages.header(1, 0, 0, 0, 0, _vd_profile(compress=1), 0, 1)
    expect(head[5] == 7 | 7 << 4 | 1 << 8 | 1 << 9 | 1 << 14, f"VD header word 5 {head[5]:#x}")
    expect(stages.header(1, 0, 0, 0, 0, _vd_profile(vd=0), 0)[5] == 7 | 7 << 4, "TDM header word 5")
    offset = stages.snapshot_offset(_vd_profile(), build, 3, 5)
    expect(offset == (3 * 128 * 48 * 4 + 10 * 48 * 4, 2 * 48 * 4), f"snapshot offset {offset}")
    offset = stages.snapshot_offset(_vd_profile(compress=1), Build(), 3, 5)
    expect(offset == (3 * 128 * 192 * 2 + 10 * 192 * 2, 2 * 192 * 2), f"compressed snapshot offset {offset}")


def _vd_setup(**changes):
    build = Build(num_rx=4, range_max=256, list_depth=64)
    profile = _vd_profile(**changes)
    tables = Tables(build=build)
    tables.set_range_window(0, hann_window(profile.n))
    tables.set_doppler_window(0, hann_window(profile.half))
    return build, profile, tables


# unwrapped speeds of the chain scene, one target every 11 range bins
VD_SCENE = (890, -890, -1056, 991, 100, -100, 980, -980, 0, 500.4)


def check_vd_chain():
    from .reference import VdTiming, accuracy, float_vd_cell, synth_vd

    build, profile, tables = _vd_setup()
    timing = VdTiming()
    targets = [Target(10 + 11 * i, u, 5.0 - 2 * i, 0.0, 1500.0) for i, u in enumerate(VD_SCENE)]
    re, im = synth_vd(targets, profile, tables, timing, build, noise=1.0, seed=9)
    expect(re.shape == (128 * 12, 4, 128), f"VD samples shaped {re.shape}")

    # the scene: phase of every sample from its own time, B loops starting T_B - T_A later in their period
    quiet = synth_vd(targets[:1], profile, tables, timing, build, noise=0.0)
    for c, x, k in ((0, 0, 0), (12 + 3, 1, 7), (25 * 12 + 11, 3, 127)):
        loop, slot = divmod(c, 12)
        start = (loop // 2) * 12 * 50e-6 + (loop % 2) * 12 * 20e-6 + slot * (30e-6 if loop % 2 else 20e-6)
        idle = (30e-6 if loop % 2 else 20e-6) - 16e-6
        time = start + idle + 2e-6 + k / 40e6
        v = slot * 4 + x
        turns = 10 * k / 128 + 890 * time / (600e-6 * 64) + 5.0 * (tables.chan_map[0][v] & 0x3F) / 64
        value = 1500 * np.exp(2j * np.pi * turns)
        expect(abs(quiet[0][c, x, k] - value.real) <= 0.5 and abs(quiet[1][c, x, k] - value.imag) <= 0.5,
               f"VD scene sample ({c}, {x}, {k})")

    result = run_frame(re, im, profile, tables, build, frame_number=4, slot=1)
    reference = float_chain(re, im, profile, tables, build)
    figures = accuracy(result, reference)
    expect(figures.passes() and result.power.shape == (128, 64), f"VD accuracy: {figures.report()}")
    expect(result.header[5] == 7 | 7 << 4 | 1 << 8 | 1 << 14 and result.header[1] == len(result.records),
           f"VD header {result.header}")
    expect(not result.tdm_overflow and profile.chirps(build) == 128 * 12, "no TDM correction, L NUM_TX chirps")
    cells = {(det.range_bin, det.doppler_bin): (det, angle) for det, angle in zip(result.detections, result.angles)}
    words = {(w[0] & 0x3FF, w[0] >> 16 & 0xFF): w[0] for w in result.records}
    for i, u in enumerate(VD_SCENE):
        r, d = 10 + 11 * i, int(np.floor(u + 0.5)) % 64
        expect((r, d) in cells, f"target u {u} not detected at ({r}, {d})")
        det, angle = cells[(r, d)]
        wrap = ((words[(r, d)] >> 10 & 0x3F) ^ 0x20) - 0x20
        estimate = float_vd_cell(reference.doppler_cube, r, d, profile, timing, tables.chan_map[0], 12, 4)
        expect(stages.signed_bin(d, 64) + 64 * wrap == int(np.floor(u + 0.5)) and wrap == angle.wrap
               and not words[(r, d)] & stages.FLAG_AMBIGUOUS, f"target u {u}: record k* {wrap}")
        expect(estimate.velocity == int(np.floor(u + 0.5)), f"float64 unwrapped bin {estimate.velocity} for u {u}")
        expect(abs(angle.peaks[0].azimuth - estimate.azimuth) <= 8 and abs(estimate.azimuth - (5 - 2 * i) * 256) <= 8,
               f"target u {u}: azimuth {angle.peaks[0].azimuth}, float64 {estimate.azimuth:.1f}")

    # the same frame with tdm_en set, and with the scaling bit the transforms do not have
    again = run_frame(re, im, profile.copy(tdm_en=1, tdm_step=700, doppler_scale=profile.doppler_scale | 0x40), tables,
                      build, frame_number=4, slot=1)
    expect(again.records == result.records and np.array_equal(again.power, result.power), "tdm_en and bit 6 ignored")

    # cube bytes: row 2d + h of the plane, and the snapshot read at its address
    data = result.doppler_cube_bytes()
    plane = 128 * 48 * 4
    for r, d, h, v in ((32, 32, 0, 7), (32, 32, 1, 47), (0, 63, 1, 0)):
        offset = r * plane + ((2 * d + h) * 48 + v) * 4
        sample = stages.unpack_samples(data[offset:offset + 4], (1,))
        expect(int(sample[0][0]) == result.doppler_cube[0][r, 2 * d + h, v], f"Doppler sample ({r}, {d}, {h}, {v})")
    det = cells[(32, 32)][0]
    offset, length = stages.snapshot_offset(profile, build, det.range_bin, det.doppler_bin)
    snap = stages.unpack_samples(data[offset:offset + length], (96,))
    again = stages.angle_vd(snap[0], snap[1], [det.doppler_bin], tables.cal_re[0], tables.cal_im[0], tables.chan_map[0],
                            profile, 12, 4)[0]
    expect(again.peaks == cells[(32, 32)][1].peaks and again.wrap == -16, "snapshot by address")
    expect(len(result.power_bytes()) == 128 * 64 * 4, "power map of L/2 words a row")

    # compressed: blocks of 16 channels of a row, snapshot of two rows of blocks
    packed = run_frame(re, im, profile.copy(compress=1), tables, build)
    expect(np.array_equal(packed.power, stages.power_map(*packed.doppler_cube, profile.power_shift, 2)), "power")
    offset, length = stages.snapshot_offset(packed.profile, build, 32, 32)
    blocks = packed.doppler_cube_bytes()[offset:offset + length]
    words_in = [bfp.block_from_bytes(blocks[32 * i:32 * i + 32]) for i in range(length // 32)]
    want, _ = bfp.encode_row(packed.doppler_cube[0][32, 64:66].reshape(-1), packed.doppler_cube[1][32, 64:66].reshape(-1))
    expect(length == 192 and words_in == want, "compressed snapshot of rows 64 and 65")
    packed_cells = {(d.range_bin, d.doppler_bin): a for d, a in zip(packed.detections, packed.angles)}
    for i, u in enumerate(VD_SCENE):
        cell = (10 + 11 * i, int(np.floor(u + 0.5)) % 64)
        expect(cell in packed_cells and stages.signed_bin(cell[1], 64) + 64 * packed_cells[cell].wrap
               == int(np.floor(u + 0.5)), f"compressed frame: target u {u}")
    return figures.report()


def check_vd_traffic():
    build = Build()
    profile = _vd_profile(n_log2=9)
    beats = traffic.frame_beats(profile, build, kept=10, records=13)
    expect(beats == [512 * 3072, 512 * (3072 + 8), 1 + 7, 512 * 3072, 10 * 48], f"raw VD frame {beats}")
    beats = traffic.frame_beats(profile.copy(compress=1), build, kept=10, records=13)
    expect(beats == [512 * 1536, 512 * (1536 + 8), 1 + 7, 512 * 1536, 10 * 24], f"compressed VD frame {beats}")
    small = traffic.frame_beats(_vd_profile(l_log2=6), Build(num_rx=4), kept=3, records=0)
    expect(small == [128 * 384, 128 * (384 + 4), 1, 128 * 384, 3 * 12], f"rx4 VD frame {small}")
    expect(traffic.frame_beats(profile.copy(vd=0), build, 10, 13)[1] == 512 * (3072 + 16), "TDM power row of L/8")


def run_all(quick=False):
    """Run every check, print one line each, return 0 when all pass."""
    checks = [
        ("round", check_round),
        ("sat16 and cmul", check_sat_and_cmul),
        ("twiddle table", check_twiddles),
        ("fft against transcription", lambda: check_fft_transcription(quick)),
        ("fft with a mask per transform", check_fft_masks),
        ("fft against numpy and energy", check_fft_against_numpy),
        ("fft order and overflow", check_fft_order_and_overflow),
        ("DC removal and window", check_dc_window),
        ("cube layout", check_cube_layout),
        ("block floating point", check_bfp),
        ("CFAR and list", check_cfar),
        ("interference repair against the rule text", check_repair_random),
        ("interference repair cases", check_repair_cases),
        ("TDM-MIMO correction", check_tdm),
        ("repair and TDM in the chain", check_chain_repair_tdm),
        ("angle peaks", check_peaks),
        ("angle grid", check_angle),
        ("lg and records", check_lg_and_records),
        ("ring", check_ring),
        ("memory traffic", check_traffic),
        ("ingress framing", check_ingress),
        ("chain and recording", check_chain_and_recording),
        ("compressed chain", check_compressed_chain),
        ("repair through an aborted frame", check_abort_repair),
        ("float64 figures", lambda: check_figures(quick)),
        ("DDM profile and registers", check_ddm_profile),
        ("DDM Doppler and folded power", check_ddm_doppler),
        ("DDM CFAR on rows of F cells", check_ddm_cfar),
        ("DDM gather, band decision and walk", check_ddm_angle),
        ("DDM chain, cube layout and ingress", check_ddm_chain),
        ("DDM memory traffic", check_ddm_traffic),
        ("DDM float64 scene and figures", lambda: check_ddm_figures(quick)),
        ("VD profile, registers and rules", check_vd_profile),
        ("VD Doppler transforms and power", check_vd_doppler),
        ("VD CFAR on rows of L/2 cells", check_vd_cfar),
        ("VD decision against the rule text", check_vd_decision),
        ("VD worked example and sign", check_vd_example),
        ("VD limits", check_vd_limits),
        ("VD walk, records and header", check_vd_angle),
        ("VD chain against float64", check_vd_chain),
        ("VD memory traffic", check_vd_traffic),
    ]
    failed = 0
    for name, check in checks:
        start = time.time()
        try:
            note = check()
            print(f"pass {name} ({time.time() - start:.1f} s){': ' + note if note else ''}")
        except Exception as error:  # a crash counts as a failed check, and the rest still run
            failed += 1
            print(f"FAIL {name}: {error}")
            traceback.print_exc()
    print("model self-test passed" if not failed else f"TEST FAILED {failed} model self-checks")
    return 1 if failed else 0
