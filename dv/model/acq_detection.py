#!/usr/bin/env python3
"""Detection of the four-burst ramp combine, fixed-point engine model against floating point."""

import argparse
import os
import sys
import time

import numpy as np
from scipy import stats

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from ctr_model import acquisition as model  # noqa: E402  pylint: disable=wrong-import-position
from ctr_model.constants import BUFFER_SAMPLES, MAP_BINS, MAP_ROWS, MAX_HYPOTHESES  # noqa: E402

FS = 28_125_000
CARRIER = 1_600_000_000
BURSTS = 4
SPACING = FS
PFA = 1e-3
PD = 0.9
TARGET_DB = 0.5
CFAR_GUARD = 2
CFAR_REF_LOG2 = 3
NOISE_LSB = 400.0
CENTRE_HYPOTHESIS = 8
SHIFT_MAX = 3


def guard_rows(decim):
    """Smallest G with 2 G R >= 4,500 + R, so 2,250 input samples of shift are covered."""
    return -(-(4500 + decim) // (2 * decim))


def make_job(decim, rng):
    start = int(rng.integers(0, 1 << 40))
    return {"decim": decim, "guard_rows": guard_rows(decim),
            "first_times": [start + k * SPACING for k in range(BURSTS)]}


def float_coefficients(job, grid_offsets):
    """Shifts of the floating-point combine, rounded only at the end."""
    decim = job["decim"]
    guard = job["guard_rows"]
    first_times = job["first_times"]
    span = np.array([(first_times[-1] - first) / FS for first in first_times])
    grid = np.array([grid_offsets[-1] - offset for offset in grid_offsets], dtype=float)
    bin_width = FS / decim / MAP_BINS
    bins = model.signed_bins()
    samples = bins[None, :] * bin_width * span[:, None] / CARRIER * FS + grid[:, None]
    row = np.floor(samples / decim + 0.5)
    rates = (np.arange(MAX_HYPOTHESES) - CENTRE_HYPOTHESIS) * 50.0
    shift = -np.floor(rates[None, :] * span[:, None] / bin_width + 0.5)
    shift = np.clip(shift, -SHIFT_MAX, SHIFT_MAX).astype(np.int64)
    outside = np.abs(bins * bin_width) > 40_000
    return row.astype(np.int64), shift, outside, guard


def grid_draw(rng, decim):
    """First sample of each snapshot on its slot's decimation grid, 0 to R - 1 after the asked start."""
    return [int(offset) for offset in rng.integers(0, decim, BURSTS)]


def float_map(re, im, preamble, rows):
    """The same two-stage 16-point transform in floating point."""
    ref = model.reference(preamble, 64).astype(float)
    index = np.arange(rows)[:, None] + np.arange(MAP_BINS)[None, :]
    wiped = (re[index] + 1j * im[index]) * ref
    segment = np.fft.fft(wiped.reshape(rows, 16, 16), axis=2)
    cross = np.fft.fft(segment, axis=1)
    coarse = np.arange(16)[None, :]
    fine = np.arange(16)[:, None]
    bins = (16 * coarse + fine - 16 * (fine >= 8)) % MAP_BINS
    cells = np.zeros((rows, MAP_BINS))
    cells[:, bins] = np.abs(cross) ** 2 / 2.0 ** 18
    return cells


def float_combine(maps, row, shift, outside, guard):
    rows = np.arange(MAP_ROWS)[:, None, None]
    bins = np.arange(MAP_BINS)[None, :, None]
    total = np.zeros((MAP_ROWS, MAP_BINS, MAX_HYPOTHESES))
    partial = np.zeros((MAP_ROWS, MAP_BINS), dtype=bool)
    for k, cells in enumerate(maps):
        far = np.abs(row[k]) > guard
        partial[:, far] = True
        source_row = np.clip(rows + guard + row[k][None, :, None], 0, cells.shape[0] - 1)
        source_bin = (bins + shift[k][None, None, :]) % MAP_BINS
        part = cells[source_row, source_bin]
        part[:, far, :] = 0
        total += part
    return total.max(axis=2), partial | outside[None, :]


def float_mean(cells):
    count = 1 << CFAR_REF_LOG2
    bins = np.arange(MAP_BINS)[:, None]
    offsets = np.arange(count)[None, :]
    left = (bins - CFAR_GUARD - 1 - offsets) % MAP_BINS
    right = (bins + CFAR_GUARD + 1 + offsets) % MAP_BINS
    return (cells[:, left].sum(axis=2) + cells[:, right].sum(axis=2)) / (2 * count)


def snapshots(rng, job, preamble, truth, amplitude, grid_offsets):
    """Noise and one burst per snapshot at the true delay and Doppler of each burst.

    The burst keeps one sub-row arrival on the centre trajectory, and each
    snapshot starts grid_offsets[k] input samples after the start it asked for,
    so the burst sits that much earlier in its rows.
    """
    decim = job["decim"]
    guard = job["guard_rows"]
    ref = model.reference(preamble, 64).astype(float)
    n = np.arange(MAP_BINS)
    arrival = rng.uniform(0.0, 1.0)
    out = []
    for k in range(BURSTS):
        span = (BURSTS - 1 - k) * SPACING / FS
        doppler = truth["doppler"] - truth["rate"] * span
        drift = (truth["doppler"] * span - truth["rate"] * span * span / 2) / CARRIER
        delay = guard + truth["row"] + arrival + (drift * FS - grid_offsets[k]) / decim
        start = int(np.floor(delay + 0.5))
        phase = 2 * np.pi * doppler * decim / FS * n + rng.uniform(0, 2 * np.pi)
        re = rng.normal(0, NOISE_LSB, BUFFER_SAMPLES)
        im = rng.normal(0, NOISE_LSB, BUFFER_SAMPLES)
        re[start:start + MAP_BINS] += amplitude * ref * np.cos(phase)
        im[start:start + MAP_BINS] += amplitude * ref * np.sin(phase)
        out.append((re, im))
    return out


def statistics(job, grid_offsets, preamble, snaps, truth_cell):
    """Largest CFAR ratio of the whole map and of the cells around the truth, both models."""
    guard = job["guard_rows"]
    rows = MAP_ROWS + 2 * guard
    quantized = []
    float_maps = []
    for re, im in snaps:
        q_re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
        q_im = np.clip(np.round(im), -32768, 32767).astype(np.int64)
        quantized.append((q_re, q_im))
        float_maps.append(float_map(re, im, preamble, rows))
    fixed_maps = model.burst_maps(quantized, preamble, 64, guard)
    cells, _, blocked = model.combined_map(fixed_maps, job["first_times"], job["decim"], guard, CARRIER, 0,
                                           MAX_HYPOTHESES, grid_offsets)
    _, mean = model.cfar_pass(cells, CFAR_GUARD, CFAR_REF_LOG2, 0)
    fixed_ratio = np.where(blocked, 0.0, cells / np.maximum(mean, 1))
    f_cells, f_blocked = float_combine(float_maps, *float_coefficients(job, grid_offsets))
    f_ratio = np.where(f_blocked, 0.0, f_cells / np.maximum(float_mean(f_cells), 1e-12))
    result = []
    for ratio in (fixed_ratio, f_ratio):
        if truth_cell is None:
            result.append(ratio.max())
        else:
            row, col = truth_cell
            rows_near = slice(max(row - 1, 0), min(row + 2, MAP_ROWS))
            cols_near = [(col + d) % MAP_BINS for d in (-1, 0, 1)]
            result.append(ratio[rows_near][:, cols_near].max())
    return result


def threshold(maxima):
    """Threshold with a 1e-3 chance per map, from a Gumbel fit to the noise maxima."""
    location, scale = stats.gumbel_r.fit(maxima)
    return stats.gumbel_r.ppf(1 - PFA, location, scale)


def crossing(cn0, pd):
    """C/N0 where Pd first reaches 0.9, linear between grid points."""
    for i in range(1, len(cn0)):
        if pd[i - 1] < PD <= pd[i]:
            return cn0[i - 1] + (PD - pd[i - 1]) * (cn0[i] - cn0[i - 1]) / (pd[i] - pd[i - 1])
    return float("nan")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=200, help="signal trials per C/N0 point")
    parser.add_argument("--noise-trials", type=int, default=400, help="noise-only maps")
    parser.add_argument("--decim", type=int, default=256)
    parser.add_argument("--cn0", type=float, nargs=3, default=[36.0, 43.0, 0.5],
                        metavar=("FIRST", "LAST", "STEP"), help="C/N0 grid in dB-Hz")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--out", default="", help="file for the report")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    began = time.time()

    job = make_job(args.decim, rng)
    fs_out = FS / args.decim
    bin_width = fs_out / MAP_BINS

    # Thresholds of both models from noise-only maps
    print(f"acq_detection: {args.noise_trials} noise-only maps at R = {args.decim}", flush=True)
    maxima = []
    for trial in range(args.noise_trials):
        preamble = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
        grid_offsets = grid_draw(rng, args.decim)
        snaps = snapshots(rng, job, preamble, {"doppler": 0.0, "rate": 0.0, "row": 0}, 0.0, grid_offsets)
        maxima.append(statistics(job, grid_offsets, preamble, snaps, None))
        if (trial + 1) % 100 == 0:
            print(f"acq_detection: {trial + 1} noise maps, {time.time() - began:.0f} s", flush=True)
    maxima = np.array(maxima)
    limits = [threshold(maxima[:, 0]), threshold(maxima[:, 1])]
    print(f"acq_detection: thresholds fixed {limits[0]:.2f}, float {limits[1]:.2f}", flush=True)

    # Detection over the C/N0 grid, the same draws for both models
    grid = np.arange(args.cn0[0], args.cn0[1] + args.cn0[2] / 2, args.cn0[2])
    hits = np.zeros((len(grid), 2), dtype=np.int64)
    for trial in range(args.trials):
        preamble = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
        truth = {"doppler": rng.uniform(-30, 30) * bin_width, "rate": rng.uniform(-400, 400),
                 "row": int(rng.integers(4, MAP_ROWS - 4))}
        grid_offsets = grid_draw(rng, args.decim)
        state = rng.bit_generator.state
        for point, cn0 in enumerate(grid):
            rng.bit_generator.state = state
            amplitude = NOISE_LSB * np.sqrt(2 * 10 ** (cn0 / 10) / fs_out)
            snaps = snapshots(rng, job, preamble, truth, amplitude, grid_offsets)
            column = int(np.floor(truth["doppler"] / bin_width + 0.5)) % MAP_BINS
            found = statistics(job, grid_offsets, preamble, snaps, (truth["row"], column))
            hits[point] += [found[0] > limits[0], found[1] > limits[1]]
        if (trial + 1) % 20 == 0:
            print(f"acq_detection: {trial + 1} signal trials, {time.time() - began:.0f} s",
                  flush=True)

    # Report Pd with Clopper-Pearson 95% intervals and the C/N0 at Pd 0.9
    lines = [f"Four-burst combine detection, R = {args.decim}, bursts 1 s apart, "
             f"rates uniform in +-400 Hz/s, 17 hypotheses, carrier {CARRIER / 1e9:.1f} GHz, "
             f"grid offsets uniform in 0 to R - 1 per snapshot",
             f"Pfa 1e-3 per map from {args.noise_trials} noise-only maps per model "
             f"(Gumbel fit to the map maximum of the CFAR ratio)",
             f"{args.trials} signal trials per C/N0 point, the same draws for both models",
             "C/N0 dB-Hz   Pd fixed (95% interval)      Pd float (95% interval)"]
    pd = hits / args.trials
    for point, cn0 in enumerate(grid):
        text = f"{cn0:8.2f}"
        for column in (0, 1):
            k = hits[point, column]
            low = stats.beta.ppf(0.025, k, args.trials - k + 1) if k else 0.0
            high = stats.beta.ppf(0.975, k + 1, args.trials - k) if k < args.trials else 1.0
            text += f"     {pd[point, column]:.3f} ({low:.3f} to {high:.3f})"
        lines.append(text)
    fixed_cn0 = crossing(grid, pd[:, 0])
    float_cn0 = crossing(grid, pd[:, 1])
    loss = fixed_cn0 - float_cn0
    verdict = "meets" if abs(loss) <= TARGET_DB else "misses"
    lines.append(f"C/N0 at Pd 0.9: fixed point {fixed_cn0:.2f} dB-Hz, floating point "
                 f"{float_cn0:.2f} dB-Hz, difference {loss:+.2f} dB ({verdict} the 0.5 dB target)")
    lines.append(f"run time {time.time() - began:.0f} s, seed {args.seed}")
    for line in lines:
        print(f"acq_detection: {line}")
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines) + "\n")
    return 0 if np.isfinite(loss) and abs(loss) <= TARGET_DB else 1


if __name__ == "__main__":
    sys.exit(main())
