"""Bit-exact model of the acquisition engine."""

import numpy as np

MAP_ROWS = 64
MAP_BINS = 256
BUFFER_SAMPLES = 392
BUFFER_WORDS = 196
MAX_PEAKS = 8
SINGLE_HYPOTHESIS = 8
JOB_CYCLES = MAP_ROWS * MAP_BINS + 1024
JOB_FILL = 1024
COMBINE_FILL = 1280
MAX_BURSTS = 4
MAX_GUARD_ROWS = 36
MAX_HYPOTHESES = 17
CENTRE_HYPOTHESIS = 8
SAMPLE_RATE = 28_125_000
RATE_STEP = 1_166_016
DOPPLER_LIMIT = 12_216_795
SPAN_MAX = (1 << 27) - 1
SHIFT_MAX = 3

TWIDDLES = {
    0: (16384, 0),
    1: (15137, -6270),
    2: (11585, -11585),
    3: (6270, -15137),
    4: (0, -16384),
    6: (-11585, -11585),
    9: (-15137, 6270),
}


def bitrev4(value):
    return int(f"{value:04b}"[::-1], 2)


BITREV = np.array([bitrev4(p) for p in range(16)])
EXPONENT = np.array([(p & 3) * (((p >> 3) & 1) + 2 * ((p >> 2) & 1)) for p in range(16)])
TW_RE = np.array([TWIDDLES[e][0] for e in EXPONENT], dtype=np.int64)
TW_IM = np.array([TWIDDLES[e][1] for e in EXPONENT], dtype=np.int64)


def fft16(re, im):
    """Radix-2^2 16-point FFT along the last axis, rounding only at the twiddle."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)

    # Steps 1 and 2
    ur = np.concatenate([re[..., :8] + re[..., 8:], re[..., :8] - re[..., 8:]], axis=-1)
    ui = np.concatenate([im[..., :8] + im[..., 8:], im[..., :8] - im[..., 8:]], axis=-1)
    ur[..., 12:], ui[..., 12:] = ui[..., 12:].copy(), -ur[..., 12:].copy()

    # Step 3
    vr = np.empty_like(ur)
    vi = np.empty_like(ui)
    for half in (0, 8):
        vr[..., half:half + 4] = ur[..., half:half + 4] + ur[..., half + 4:half + 8]
        vi[..., half:half + 4] = ui[..., half:half + 4] + ui[..., half + 4:half + 8]
        vr[..., half + 4:half + 8] = ur[..., half:half + 4] - ur[..., half + 4:half + 8]
        vi[..., half + 4:half + 8] = ui[..., half:half + 4] - ui[..., half + 4:half + 8]

    # Step 4
    tr = (vr * TW_RE - vi * TW_IM + 8192) >> 14
    ti = (vr * TW_IM + vi * TW_RE + 8192) >> 14

    # Steps 5 and 6
    yr = np.empty_like(tr)
    yi = np.empty_like(ti)
    for group in range(0, 16, 4):
        for m in (0, 1):
            a, b = group + m, group + 2 + m
            yr[..., a] = tr[..., a] + tr[..., b]
            yi[..., a] = ti[..., a] + ti[..., b]
            yr[..., b] = tr[..., a] - tr[..., b]
            yi[..., b] = ti[..., a] - ti[..., b]
        last = group + 3
        yr[..., last], yi[..., last] = yi[..., last].copy(), -yr[..., last].copy()

    # Step 7
    zr = np.empty_like(yr)
    zi = np.empty_like(yi)
    for first in range(0, 16, 2):
        zr[..., first] = yr[..., first] + yr[..., first + 1]
        zi[..., first] = yi[..., first] + yi[..., first + 1]
        zr[..., first + 1] = yr[..., first] - yr[..., first + 1]
        zi[..., first + 1] = yi[..., first] - yi[..., first + 1]

    # Step 8
    xr = np.empty_like(zr)
    xi = np.empty_like(zi)
    xr[..., BITREV] = zr
    xi[..., BITREV] = zi
    return xr, xi


def reference(preamble, preamble_len):
    n = np.arange(MAP_BINS)
    symbol = n >> 2
    length = min(preamble_len, 64)
    bits = np.array([(preamble >> int(s)) & 1 for s in symbol], dtype=np.int64)
    sign = np.where(bits == 1, 1, -1)
    return np.where(symbol < length, sign, 0).astype(np.int64)


def compute_map(snap_re, snap_im, preamble, preamble_len, first_index, rows=MAP_ROWS):
    """Map of `rows` rows by 256 bins, row r starting at snapshot sample first_index + r."""
    ref = reference(preamble, preamble_len)
    row = np.arange(rows)[:, None]
    index = first_index + row + np.arange(MAP_BINS)[None, :]
    wr = np.asarray(snap_re, dtype=np.int64)[index] * ref
    wi = np.asarray(snap_im, dtype=np.int64)[index] * ref

    # Segment FFTs, scaled by 2^-3
    xr, xi = fft16(wr.reshape(rows, 16, 16), wi.reshape(rows, 16, 16))
    xr = (xr + 4) >> 3
    xi = (xi + 4) >> 3
    assert np.abs(xr).max() < 2 ** 17 and np.abs(xi).max() < 2 ** 17

    # Cross-segment FFTs per coarse offset, scaled by 2^-6
    yr, yi = fft16(xr.transpose(0, 2, 1), xi.transpose(0, 2, 1))
    yr = (yr + 32) >> 6
    yi = (yi + 32) >> 6
    assert np.abs(yr).max() < 2 ** 15 and np.abs(yi).max() < 2 ** 15

    coarse = np.arange(16)[:, None]
    fine = np.arange(16)[None, :]
    bins = (16 * coarse + fine - 16 * (fine >= 8)) % MAP_BINS
    cells = np.zeros((rows, MAP_BINS), dtype=np.int64)
    cells[:, bins] = yr * yr + yi * yi
    return cells


def cfar_mean(cells, guard, ref_log2):
    """Noise mean of every cell along its row, bins wrapping."""
    log2 = min(ref_log2, 6)
    count = 1 << log2
    bins = np.arange(MAP_BINS)[:, None]
    offsets = np.arange(count)[None, :]
    left = (bins - guard - 1 - offsets) % MAP_BINS
    right = (bins + guard + 1 + offsets) % MAP_BINS
    total = cells[:, left].sum(axis=2) + cells[:, right].sum(axis=2)
    return total >> (log2 + 1)


def local_max(cells):
    """Local maximum with the tie rule; rows 0 and 63 skip the missing row."""
    up = np.roll(cells, 1, axis=1)
    down = np.roll(cells, -1, axis=1)
    result = (cells > up) & (cells >= down)
    above = cells[:-1]
    above_set = (cells[1:] > above) & (cells[1:] > np.roll(above, 1, axis=1)) & \
        (cells[1:] > np.roll(above, -1, axis=1))
    below = cells[1:]
    below_set = (cells[:-1] >= below) & (cells[:-1] >= np.roll(below, 1, axis=1)) & \
        (cells[:-1] >= np.roll(below, -1, axis=1))
    result[1:] &= above_set
    result[:-1] &= below_set
    return result


def detect(cells, guard, ref_log2, threshold, blocked=None):
    """Detections and noise means; blocked cells keep their value but are never detected."""
    mean = cfar_mean(cells, guard, ref_log2)
    passed = cells * 4096 > mean * threshold
    found = passed & local_max(cells)
    if blocked is not None:
        found &= ~blocked
    return found, mean


def peak_list(cells, detections, mean, hypothesis=None):
    """Eight strongest detections in scan order insertion, ties to the earlier."""
    peaks = []
    for row, col in zip(*np.nonzero(detections)):
        value = int(cells[row, col])
        position = sum(1 for p in peaks if p["value"] >= value)
        if position < MAX_PEAKS:
            peaks.insert(position, {
                "row": int(row),
                "bin": int(col),
                "hypothesis": SINGLE_HYPOTHESIS if hypothesis is None else int(hypothesis[row, col]),
                "value": value,
                "noise": int(mean[row, col]),
            })
            del peaks[MAX_PEAKS:]
    return peaks


def snapshot_from_words(words, buffer):
    """Samples of one buffer from 64-bit window memory words."""
    re = np.zeros(BUFFER_SAMPLES, dtype=np.int64)
    im = np.zeros(BUFFER_SAMPLES, dtype=np.int64)
    for k in range(BUFFER_WORDS):
        word = int(words[buffer * BUFFER_WORDS + k])
        for half in (0, 1):
            sample = (word >> (32 * half)) & 0xFFFFFFFF
            i_part = sample & 0xFFFF
            q_part = sample >> 16
            re[2 * k + half] = i_part - 0x10000 if i_part & 0x8000 else i_part
            im[2 * k + half] = q_part - 0x10000 if q_part & 0x8000 else q_part
    return re, im


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def job_geometry(job, combine_en):
    """Bursts, guard rows, decimation and hypotheses as the engine clamps them."""
    guard = min(job["guard_rows"], MAX_GUARD_ROWS)
    if not combine_en:
        return 1, guard, 64, 1
    bursts = job["bursts"]
    decim = min(max(job["decim"], 64), 256)
    hypotheses = min(max(job["hypotheses"], 1), MAX_HYPOTHESES)
    return bursts, guard, decim, hypotheses


def job_cycles(job, combine_en):
    if not combine_en:
        return JOB_CYCLES
    _, guard, _, _ = job_geometry(job, combine_en)
    return (MAP_ROWS + 2 * guard) * MAP_BINS + COMBINE_FILL


def leaf_hypothesis(leaf):
    """Hypothesis of a leaf of the maximum tree, nearest the rate centre first."""
    step = (leaf + 1) >> 1
    return CENTRE_HYPOTHESIS - step if leaf & 1 else CENTRE_HYPOTHESIS + step


def coefficients(job, carrier_freq):
    """Per-job shifts: row step per bin, bin shift per hypothesis and the Doppler bin range."""
    bursts, guard, decim, hypotheses = job_geometry(job, 1)
    last = bursts - 1
    span = []
    for k in range(MAX_BURSTS):
        if k < bursts:
            diff = (job[f"first_time{last}"] - job[f"first_time{k}"]) % (1 << 48)
            span.append(min(diff, SPAN_MAX))
        else:
            span.append(0)
    denominator = (decim * decim * carrier_freq) >> 24
    quotient = (SAMPLE_RATE << 15) // denominator if denominator else (1 << 40) - 1
    quotient = min(quotient, (1 << 24) - 1)
    row_step = [(t * quotient) >> 31 for t in span]
    inverse = (1 << 24) // decim
    grid = [job.get(f"grid_offset{k}", 0) for k in range(MAX_BURSTS)]
    grid_diff = [grid[last] - grid[k] if k < bursts else 0 for k in range(MAX_BURSTS)]
    grid_term = [(diff * inverse) >> 8 for diff in grid_diff]
    rate_step = [(t * decim * RATE_STEP) >> 32 for t in span]
    bin_shift = np.zeros((MAX_BURSTS, MAX_HYPOTHESES), dtype=np.int64)
    for k in range(MAX_BURSTS):
        for h in range(MAX_HYPOTHESES):
            shift = -(((h - CENTRE_HYPOTHESIS) * rate_step[k] + (1 << 23)) >> 24)
            bin_shift[k, h] = min(max(shift, -SHIFT_MAX), SHIFT_MAX)
    centre = signed(job["centre_freq"], 32) * decim
    limit = DOPPLER_LIMIT * decim
    bin_high = min(max((limit - 2 * centre) >> 25, -129), 128)
    bin_low = min(max(-((limit + 2 * centre) >> 25), -129), 128)
    return {
        "bursts": bursts, "guard": guard, "hypotheses": hypotheses, "span": span,
        "quotient": quotient, "row_step": row_step, "rate_step": rate_step,
        "inverse": inverse, "grid_term": grid_term,
        "bin_shift": bin_shift, "bin_low": bin_low, "bin_high": bin_high,
    }


def signed_bins():
    b = np.arange(MAP_BINS)
    return np.where(b < 128, b, b - MAP_BINS)


def row_shift(row_step, grid_term):
    """Row shift of every bin for one burst, rounded once."""
    return (signed_bins() * row_step + grid_term + (1 << 15)) >> 16


def combine(maps, coeff):
    """Combined map, winning hypothesis and blocked flag of rows 0 to 63."""
    guard = coeff["guard"]
    rows = np.arange(MAP_ROWS)[:, None, None]
    bins = np.arange(MAP_BINS)[None, :, None]
    leaves = [leaf_hypothesis(leaf) for leaf in range(MAX_HYPOTHESES)]
    total = np.zeros((MAP_ROWS, MAP_BINS, MAX_HYPOTHESES), dtype=np.int64)
    partial = np.zeros((MAP_ROWS, MAP_BINS), dtype=bool)
    for k in range(coeff["bursts"]):
        shift = row_shift(coeff["row_step"][k], coeff["grid_term"][k])
        outside = np.abs(shift) > guard
        partial[:, outside] = True
        source_row = np.clip(rows + guard + shift[None, :, None], 0, maps[k].shape[0] - 1)
        source_bin = (bins + coeff["bin_shift"][k][leaves][None, None, :]) % MAP_BINS
        cells = maps[k][source_row, source_bin]
        cells[:, outside, :] = 0
        total += cells
    total[:, :, coeff["hypotheses"]:] = 0
    winner = np.argmax(total, axis=2)
    value = np.take_along_axis(total, winner[:, :, None], axis=2)[:, :, 0]
    hypothesis = np.array(leaves)[winner]
    b = signed_bins()
    outside_doppler = (b < coeff["bin_low"]) | (b > coeff["bin_high"])
    blocked = partial | outside_doppler[None, :]
    return value, hypothesis, blocked


def run_job(words, job, combine_en, carrier_freq=1_600_000_000):
    """Maps, combined map, detections and peak list of one job."""
    bursts, guard, _, _ = job_geometry(job, combine_en)
    if not combine_en:
        buffer = job["buffer"][(job["bursts"] - 1) & 3]
        re, im = snapshot_from_words(words, buffer)
        cells = compute_map(re, im, job["preamble"], job["preamble_len"], guard)
        detections, mean = detect(cells, job["cfar_guard"], job["ref_log2"], job["threshold"])
        peaks = peak_list(cells, detections, mean)
        hypothesis = np.full(cells.shape, SINGLE_HYPOTHESIS, dtype=np.int64)
        blocked = np.zeros(cells.shape, dtype=bool)
        return {"maps": [cells], "cells": cells, "hypothesis": hypothesis, "blocked": blocked,
                "detections": detections, "mean": mean, "peaks": peaks}
    maps = []
    for k in range(bursts):
        re, im = snapshot_from_words(words, job["buffer"][k])
        maps.append(compute_map(re, im, job["preamble"], job["preamble_len"], 0,
                                MAP_ROWS + 2 * guard))
    coeff = coefficients(job, carrier_freq)
    cells, hypothesis, blocked = combine(maps, coeff)
    detections, mean = detect(cells, job["cfar_guard"], job["ref_log2"], job["threshold"], blocked)
    peaks = peak_list(cells, detections, mean, hypothesis)
    return {"maps": maps, "cells": cells, "hypothesis": hypothesis, "blocked": blocked,
            "detections": detections, "mean": mean, "peaks": peaks, "coeff": coeff}
