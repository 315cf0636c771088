# Acquisition engine, bit-exact

from dataclasses import dataclass

import numpy as np

from .constants import MAP_BINS, MAP_ROWS, PREAMBLE_SPAN, SEGMENT_LEN, SEGMENTS

TWIDDLES = {
    0: (16384, 0),
    1: (15137, -6270),
    2: (11585, -11585),
    3: (6270, -15137),
    4: (0, -16384),
    6: (-11585, -11585),
    9: (-15137, 6270),
}
BITREV4 = [int(f"{p:04b}"[::-1], 2) for p in range(16)]
JOB_CYCLES = 64 * 256 + 1024


def _twiddle_tables():
    exponents = [(p & 3) * ((p >> 3 & 1) + 2 * (p >> 2 & 1)) for p in range(16)]
    wre = np.array([TWIDDLES[e][0] for e in exponents], dtype=np.int64)
    wim = np.array([TWIDDLES[e][1] for e in exponents], dtype=np.int64)
    return wre, wim


TWIDDLE_RE, TWIDDLE_IM = _twiddle_tables()
OUTPUT_ORDER = np.argsort(BITREV4)


def fft16(re, im):
    """16-point radix-2^2 DIF along the last axis with the engine's twiddle rounding."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)

    # Stage one butterflies
    ur = np.concatenate([re[..., :8] + re[..., 8:], re[..., :8] - re[..., 8:]], axis=-1)
    ui = np.concatenate([im[..., :8] + im[..., 8:], im[..., :8] - im[..., 8:]], axis=-1)

    # Rotate u[12..15] by -j
    ur[..., 12:], ui[..., 12:] = ui[..., 12:].copy(), -ur[..., 12:].copy()

    # Stage two butterflies
    vr = np.empty_like(ur)
    vi = np.empty_like(ui)
    for half in (0, 8):
        a, b = slice(half, half + 4), slice(half + 4, half + 8)
        vr[..., a], vr[..., b] = ur[..., a] + ur[..., b], ur[..., a] - ur[..., b]
        vi[..., a], vi[..., b] = ui[..., a] + ui[..., b], ui[..., a] - ui[..., b]

    # Round the twiddle products
    tr = (vr * TWIDDLE_RE - vi * TWIDDLE_IM + 8192) >> 14
    ti = (vr * TWIDDLE_IM + vi * TWIDDLE_RE + 8192) >> 14

    # Stage three butterflies
    yr = np.empty_like(tr)
    yi = np.empty_like(ti)
    for group in range(4):
        base = 4 * group
        a, b = slice(base, base + 2), slice(base + 2, base + 4)
        yr[..., a], yr[..., b] = tr[..., a] + tr[..., b], tr[..., a] - tr[..., b]
        yi[..., a], yi[..., b] = ti[..., a] + ti[..., b], ti[..., a] - ti[..., b]
    last = slice(3, 16, 4)
    yr[..., last], yi[..., last] = yi[..., last].copy(), -yr[..., last].copy()

    # Stage four butterflies
    zr = np.empty_like(yr)
    zi = np.empty_like(yi)
    zr[..., 0::2], zr[..., 1::2] = yr[..., 0::2] + yr[..., 1::2], yr[..., 0::2] - yr[..., 1::2]
    zi[..., 0::2], zi[..., 1::2] = yi[..., 0::2] + yi[..., 1::2], yi[..., 0::2] - yi[..., 1::2]

    # Reorder to natural frequency order
    return zr[..., OUTPUT_ORDER], zi[..., OUTPUT_ORDER]


def reference(preamble, preamble_len, span=PREAMBLE_SPAN):
    """Wipe reference: +1, -1, or 0 past the preamble, one value per decimated sample."""
    length = min(preamble_len, 64)
    symbols = np.arange(span) // 4
    bits = np.array([(preamble >> int(s)) & 1 for s in symbols], dtype=np.int64)
    return np.where(symbols < length, 2 * bits - 1, 0)


def bin_of(coarse, fine):
    return (16 * coarse + fine - 16 * (fine >= 8)) % MAP_BINS


BIN_INDEX = np.array([[bin_of(k, q) for q in range(16)] for k in range(16)]).reshape(-1)


def acquisition_map(snap_i, snap_q, preamble, preamble_len, guard_rows):
    """Map of 64 rows by 256 bins (int64 squared magnitudes)."""
    ref = reference(preamble, preamble_len)
    rows = np.arange(MAP_ROWS)[:, None] + guard_rows + np.arange(PREAMBLE_SPAN)[None, :]
    wi = np.asarray(snap_i, dtype=np.int64)[rows] * ref
    wq = np.asarray(snap_q, dtype=np.int64)[rows] * ref

    # Segment FFT then scale
    xr, xi = fft16(wi.reshape(MAP_ROWS, SEGMENTS, SEGMENT_LEN), wq.reshape(MAP_ROWS, SEGMENTS, SEGMENT_LEN))
    xr, xi = (xr + 4) >> 3, (xi + 4) >> 3

    # Cross-segment FFT per coarse offset then scale
    yr, yi = fft16(np.swapaxes(xr, 1, 2), np.swapaxes(xi, 1, 2))
    yr, yi = (yr + 32) >> 6, (yi + 32) >> 6
    power = (yr * yr + yi * yi).reshape(MAP_ROWS, 256)
    cells = np.empty_like(power)
    cells[:, BIN_INDEX] = power
    return cells


def cfar_pass(cells, guard, ref_log2, threshold):
    """Threshold test and noise mean of every cell, bins wrapping."""
    side = 1 << min(ref_log2, 6)
    total = np.zeros_like(cells)
    for d in range(guard + 1, guard + side + 1):
        total += np.roll(cells, d, axis=1) + np.roll(cells, -d, axis=1)
    noise = total >> (int(np.log2(side)) + 1)
    return cells * 4096 > noise * threshold, noise


def local_maxima(cells):
    keep = np.ones_like(cells, dtype=bool)
    left = np.roll(cells, 1, axis=1)
    right = np.roll(cells, -1, axis=1)
    keep &= (cells > left) & (cells >= right)

    # Compare with the rows above and below, which do not wrap
    for shift in (1, 0, -1):
        above = np.roll(cells, shift, axis=1)
        keep[1:] &= cells[1:] > above[:-1]
        keep[:-1] &= cells[:-1] >= above[1:]
    return keep


@dataclass
class Peak:
    row: int
    bin: int
    hypothesis: int
    value: int
    noise: int


def peak_list(cells, guard, ref_log2, threshold, hypothesis=8, limit=8):
    passed, noise = cfar_pass(cells, guard, ref_log2, threshold)
    found = passed & local_maxima(cells)
    rows, bins = np.nonzero(found)
    order = sorted(range(len(rows)), key=lambda n: (-int(cells[rows[n], bins[n]]), rows[n] * 256 + bins[n]))
    return [Peak(int(rows[n]), int(bins[n]), hypothesis, int(cells[rows[n], bins[n]]), int(noise[rows[n], bins[n]]))
            for n in order[:limit]]


def search(snap_i, snap_q, preamble, preamble_len, guard_rows, cfar_guard, cfar_ref_log2, cfar_threshold):
    cells = acquisition_map(snap_i, snap_q, preamble, preamble_len, guard_rows)
    return peak_list(cells, cfar_guard, cfar_ref_log2, cfar_threshold), cells


# Ramp combine

SAMPLE_RATE_INT = 28_125_000
RATE_PER_HYPOTHESIS = 1_166_016
DOPPLER_LIMIT = 12_216_795
SPAN_LIMIT = (1 << 27) - 1


def signed_bins():
    bins = np.arange(MAP_BINS, dtype=np.int64)
    return np.where(bins < 128, bins, bins - 256)


def job_cycles(guard, combine=True):
    return (64 + 2 * guard) * 256 + 1280 if combine else 64 * 256 + 1024


def burst_maps(snapshots, preamble, preamble_len, guard):
    """Map rows -G to 63 + G of every burst, row r at index r + G."""
    ref = reference(preamble, preamble_len)
    maps = []
    for snap_i, snap_q in snapshots:
        rows = np.arange(MAP_ROWS + 2 * guard)[:, None] + np.arange(PREAMBLE_SPAN)[None, :]
        wi = np.asarray(snap_i, dtype=np.int64)[rows] * ref
        wq = np.asarray(snap_q, dtype=np.int64)[rows] * ref
        count = MAP_ROWS + 2 * guard
        xr, xi = fft16(wi.reshape(count, SEGMENTS, SEGMENT_LEN), wq.reshape(count, SEGMENTS, SEGMENT_LEN))
        xr, xi = (xr + 4) >> 3, (xi + 4) >> 3
        yr, yi = fft16(np.swapaxes(xr, 1, 2), np.swapaxes(xi, 1, 2))
        yr, yi = (yr + 32) >> 6, (yi + 32) >> 6
        power = (yr * yr + yi * yi).reshape(count, 256)
        cells = np.empty_like(power)
        cells[:, BIN_INDEX] = power
        maps.append(cells)
    return maps


def combine_coefficients(first_times, decim, carrier_hz, grid_offsets=None):
    """Row steps a_k and grid terms c_k (16 fraction bits), rate steps d_k (24 fraction bits)."""
    last = first_times[-1]
    spans = [min((last - first) & ((1 << 48) - 1), SPAN_LIMIT) for first in first_times]
    divisor = (decim * decim * carrier_hz) >> 24
    quotient = min((SAMPLE_RATE_INT << 15) // divisor, (1 << 24) - 1)
    rows = [(span * quotient) >> 31 for span in spans]
    rates = [(span * decim * RATE_PER_HYPOTHESIS) >> 32 for span in spans]

    # Grid term of each burst relative to the last, in rows
    offsets = list(grid_offsets) if grid_offsets is not None else [0] * len(first_times)
    inverse = (1 << 24) // decim
    grids = [((offsets[-1] - offset) * inverse) >> 8 for offset in offsets]
    return rows, rates, grids


def hypotheses_in_use(count):
    count = min(max(count, 1), 17)
    first = 8 - count // 2
    return list(range(first, first + count))


def combined_map(maps, first_times, decim, guard, carrier_hz, centre_freq, hypotheses, grid_offsets=None):
    """Combined cells, winning hypothesis, and the cells that can never be detected."""
    row_steps, rate_steps, grid_terms = combine_coefficients(first_times, decim, carrier_hz, grid_offsets)
    signed = signed_bins()
    rows = np.arange(MAP_ROWS)[:, None]
    bins = np.arange(MAP_BINS)

    # Row shift of every burst per bin, and partial bins
    shifts = [(signed * step + grid + (1 << 15)) >> 16 for step, grid in zip(row_steps, grid_terms)]
    partial = np.zeros(MAP_BINS, dtype=bool)
    for shift in shifts:
        partial |= np.abs(shift) > guard
    blocked = 2 * np.abs(centre_freq * decim + signed * (1 << 24)) > DOPPLER_LIMIT * decim

    # Try hypotheses nearest the rate centre first so that ties keep them
    best = None
    winner = None
    for hypothesis in sorted(hypotheses_in_use(hypotheses), key=lambda h: (abs(h - 8), h)):
        total = np.zeros((MAP_ROWS, MAP_BINS), dtype=np.int64)
        for cells, shift, step in zip(maps, shifts, rate_steps):
            bin_shift = -(((hypothesis - 8) * step + (1 << 23)) >> 24)
            bin_shift = min(max(bin_shift, -3), 3)
            usable = np.abs(shift) <= guard
            row_index = np.clip(rows + shift[None, :] + guard, 0, cells.shape[0] - 1)
            picked = cells[row_index, (bins + bin_shift) % MAP_BINS]
            total += np.where(usable[None, :], picked, 0)
        if best is None:
            best, winner = total, np.full(total.shape, hypothesis, dtype=np.int64)
        else:
            better = total > best
            best = np.where(better, total, best)
            winner = np.where(better, hypothesis, winner)
    excluded = np.broadcast_to(partial | blocked, best.shape)
    return best, winner, excluded


def combined_peaks(cells, winner, excluded, guard_cells, ref_log2, threshold, limit=8):
    passed, noise = cfar_pass(cells, guard_cells, ref_log2, threshold)
    found = passed & local_maxima(cells) & ~excluded
    rows, bins = np.nonzero(found)
    order = sorted(range(len(rows)), key=lambda n: (-int(cells[rows[n], bins[n]]), rows[n] * 256 + bins[n]))
    return [Peak(int(rows[n]), int(bins[n]), int(winner[rows[n], bins[n]]), int(cells[rows[n], bins[n]]),
                 int(noise[rows[n], bins[n]])) for n in order[:limit]]


def engine_job(snapshots, first_times, preamble, preamble_len, decim, guard, carrier_hz, centre_freq,
               hypotheses, cfar_guard, cfar_ref_log2, cfar_threshold, combine=True, grid_offsets=None):
    """Peak list of one job. snapshots, first_times and grid_offsets are in burst order, the last burst last."""
    guard = min(guard, 36)
    if not combine:
        return search(snapshots[-1][0], snapshots[-1][1], preamble, preamble_len, guard, cfar_guard, cfar_ref_log2,
                      cfar_threshold)[0]
    decim = min(max(decim, 64), 256)
    maps = burst_maps(snapshots, preamble, preamble_len, guard)
    cells, winner, excluded = combined_map(maps, first_times, decim, guard, carrier_hz, centre_freq, hypotheses,
                                           grid_offsets)
    return combined_peaks(cells, winner, excluded, cfar_guard, cfar_ref_log2, cfar_threshold)
