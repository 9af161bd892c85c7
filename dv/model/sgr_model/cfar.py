"""CFAR over a power map: Doppler CA/GO/SO, ordered-statistic range and local-peak tests."""

from dataclasses import dataclass

import numpy as np

from .fixed import U32_MAX
from .params import CFAR_CA, CFAR_GO, CFAR_SO


@dataclass
class CfarResult:
    """Per-cell outcome of every test, arrays shaped like the power map."""

    detected: np.ndarray
    noise: np.ndarray  # estimate carried by a detection, capped at 32 bits
    doppler_threshold: np.ndarray = None  # TD, uncapped, None with the test off
    range_threshold: np.ndarray = None  # TR, uncapped
    order_statistic: np.ndarray = None  # X of the range test
    peak: np.ndarray = None  # local-peak outcome


# DOPPLER TEST

def doppler_sums(power, guard, train):
    """(SL, SR) per cell: training sums left and right of the guard cells, wrapping in the row."""
    power = np.asarray(power, dtype=np.int64)
    left = np.zeros_like(power)
    right = np.zeros_like(power)
    for i in range(1, train + 1):
        left += np.roll(power, guard + i, axis=1)
        right += np.roll(power, -(guard + i), axis=1)
    return left, right


def doppler_threshold(power, profile):
    """TD per cell for the profile's mode."""
    left, right = doppler_sums(power, profile.cfar_gd, profile.cfar_td)
    if profile.cfar_mode == CFAR_CA:
        estimate = left + right
    elif profile.cfar_mode == CFAR_GO:
        estimate = 2 * np.maximum(left, right)
    elif profile.cfar_mode == CFAR_SO:
        estimate = 2 * np.minimum(left, right)
    else:
        raise ValueError(f"cfar_mode {profile.cfar_mode} is not a mode")
    return (profile.cfar_alpha_d * estimate) >> 8


# RANGE TEST

def range_sides(row, rows, guard, train):
    """Whether the leading and the trailing side of a row lie inside 0..rows-1."""
    return row - guard - train >= 0, row + guard + train <= rows - 1


def order_statistic(power, profile):
    """X per cell: the k-th smallest training cell of the range test, with the range-edge rule."""
    power = np.asarray(power, dtype=np.int64)
    rows = power.shape[0]
    guard, train, rank = profile.cfar_gr, profile.cfar_tr, profile.cfar_os_k
    if train < 1 or not 1 <= rank <= 2 * train:
        raise ValueError(f"range test needs cfar_tr >= 1 and 1 <= cfar_os_k <= 2 * cfar_tr ({train}, {rank})")
    result = np.zeros_like(power)
    for r in range(rows):
        lead, trail = range_sides(r, rows, guard, train)
        cells = []
        if lead:
            cells.append(power[r - guard - train:r - guard])
        if trail:
            cells.append(power[r + guard + 1:r + guard + train + 1])
        if not cells:
            raise ValueError(f"row {r} has no range training side (profile not valid)")
        k = rank if len(cells) == 2 else (rank + 1) >> 1
        result[r] = np.sort(np.concatenate(cells, axis=0), axis=0)[k - 1]
    return result


def range_threshold(power, profile):
    x = order_statistic(power, profile)
    return (profile.cfar_alpha_r * x) >> 8, x


# LOCAL-PEAK TEST

def local_peak(power):
    """Local-peak outcome per cell, rows outside the map ignored, Doppler wrapping."""
    power = np.asarray(power, dtype=np.int64)
    rows, loops = power.shape
    d = np.arange(loops)
    passed = np.ones(power.shape, dtype=bool)

    # same row: the wrapped neighbour index decides earlier or later
    for b in (-1, 1):
        neighbour = np.roll(power, -b, axis=1)
        earlier = ((d + b) % loops < d)[None, :]
        passed &= np.where(earlier, power > neighbour, power >= neighbour)

    # row above is always earlier, row below always later
    for b in (-1, 0, 1):
        above = np.roll(power, -b, axis=1)
        passed[1:] &= power[1:] > above[:-1]
        passed[:-1] &= power[:-1] >= above[1:]
    return passed


# ALL TESTS

def cfar(power, profile):
    """Every enabled test and the noise estimate of each cell. Returns a CfarResult."""
    power = np.asarray(power, dtype=np.int64)
    detected = np.ones(power.shape, dtype=bool)
    result = CfarResult(detected, np.zeros_like(power))
    estimate = None
    if profile.cfar_doppler_en:
        result.doppler_threshold = doppler_threshold(power, profile)
        detected &= power > result.doppler_threshold
        estimate = result.doppler_threshold
    if profile.cfar_range_en:
        result.range_threshold, result.order_statistic = range_threshold(power, profile)
        detected &= power > result.range_threshold
        estimate = result.range_threshold if estimate is None else np.maximum(estimate, result.range_threshold)
    if profile.cfar_peak_en:
        result.peak = local_peak(power)
        detected &= result.peak
    if estimate is not None:
        result.noise = np.minimum(estimate, U32_MAX)
    return result
