#!/usr/bin/env python3
"""Detection of the four-burst ramp combine, fixed-point engine model against floating point."""

import argparse
import os
import sys
import time

import numpy as np
from scipy import stats

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "acquisition"))

import acq_model as model  # noqa: E402  pylint: disable=wrong-import-position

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


def leaves():
    return np.array([model.leaf_hypothesis(leaf) for leaf in range(model.MAX_HYPOTHESES)])


def make_job(decim, rng):
    start = int(rng.integers(0, 1 << 40))
    job = {"bursts": BURSTS, "guard_rows": -(-2304 // decim), "decim": decim,
           "hypotheses": model.MAX_HYPOTHESES, "centre_freq": 0}
    for k in range(4):
        job[f"first_time{k}"] = start + k * SPACING
    return job


def float_coefficients(job):
    """Shifts of the floating-point combine, rounded only at the end."""
    decim = job["decim"]
    guard = job["guard_rows"]
    span = np.array([(job["first_time3"] - job[f"first_time{k}"]) / FS for k in range(4)])
    bin_width = FS / decim / model.MAP_BINS
    bins = model.signed_bins()
    row = np.floor(bins[None, :] * bin_width * span[:, None] / CARRIER * FS / decim + 0.5)
    rates = (leaves() - model.CENTRE_HYPOTHESIS) * 50.0
    shift = -np.floor(rates[None, :] * span[:, None] / bin_width + 0.5)
    shift = np.clip(shift, -model.SHIFT_MAX, model.SHIFT_MAX).astype(np.int64)
    outside = np.abs(bins * bin_width) > 40_000
    return row.astype(np.int64), shift, outside, guard


def float_map(re, im, preamble, rows):
    """The same two-stage 16-point transform in floating point."""
    ref = model.reference(preamble, 64).astype(float)
    index = np.arange(rows)[:, None] + np.arange(model.MAP_BINS)[None, :]
    wiped = (re[index] + 1j * im[index]) * ref
    segment = np.fft.fft(wiped.reshape(rows, 16, 16), axis=2)
    cross = np.fft.fft(segment, axis=1)
    coarse = np.arange(16)[None, :]
    fine = np.arange(16)[:, None]
    bins = (16 * coarse + fine - 16 * (fine >= 8)) % model.MAP_BINS
    cells = np.zeros((rows, model.MAP_BINS))
    cells[:, bins] = np.abs(cross) ** 2 / 2.0 ** 18
    return cells


def float_combine(maps, row, shift, outside, guard):
    rows = np.arange(model.MAP_ROWS)[:, None, None]
    bins = np.arange(model.MAP_BINS)[None, :, None]
    total = np.zeros((model.MAP_ROWS, model.MAP_BINS, model.MAX_HYPOTHESES))
    partial = np.zeros((model.MAP_ROWS, model.MAP_BINS), dtype=bool)
    for k, cells in enumerate(maps):
        far = np.abs(row[k]) > guard
        partial[:, far] = True
        source_row = np.clip(rows + guard + row[k][None, :, None], 0, cells.shape[0] - 1)
        source_bin = (bins + shift[k][None, None, :]) % model.MAP_BINS
        part = cells[source_row, source_bin]
        part[:, far, :] = 0
        total += part
    return total.max(axis=2), partial | outside[None, :]


def float_mean(cells):
    count = 1 << CFAR_REF_LOG2
    bins = np.arange(model.MAP_BINS)[:, None]
    offsets = np.arange(count)[None, :]
    left = (bins - CFAR_GUARD - 1 - offsets) % model.MAP_BINS
    right = (bins + CFAR_GUARD + 1 + offsets) % model.MAP_BINS
    return (cells[:, left].sum(axis=2) + cells[:, right].sum(axis=2)) / (2 * count)


def snapshots(rng, job, preamble, truth, amplitude):
    """Noise and one burst per snapshot at the true delay and Doppler of each burst."""
    decim = job["decim"]
    guard = job["guard_rows"]
    ref = model.reference(preamble, 64).astype(float)
    n = np.arange(model.MAP_BINS)
    out = []
    for k in range(BURSTS):
        span = (BURSTS - 1 - k) * SPACING / FS
        doppler = truth["doppler"] - truth["rate"] * span
        drift = (truth["doppler"] * span - truth["rate"] * span * span / 2) / CARRIER
        delay = guard + truth["row"] + drift * FS / decim + rng.uniform(0.0, 1.0)
        start = int(np.floor(delay + 0.5))
        phase = 2 * np.pi * doppler * decim / FS * n + rng.uniform(0, 2 * np.pi)
        re = rng.normal(0, NOISE_LSB, model.BUFFER_SAMPLES)
        im = rng.normal(0, NOISE_LSB, model.BUFFER_SAMPLES)
        re[start:start + model.MAP_BINS] += amplitude * ref * np.cos(phase)
        im[start:start + model.MAP_BINS] += amplitude * ref * np.sin(phase)
        out.append((re, im))
    return out


def statistics(job, coeff, float_coeff, preamble, snaps, truth_cell):
    """Largest CFAR ratio of the whole map and of the cells around the truth, both models."""
    rows = model.MAP_ROWS + 2 * job["guard_rows"]
    fixed_maps = []
    float_maps = []
    for re, im in snaps:
        q_re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
        q_im = np.clip(np.round(im), -32768, 32767).astype(np.int64)
        fixed_maps.append(model.compute_map(q_re, q_im, preamble, 64, 0, rows))
        float_maps.append(float_map(re, im, preamble, rows))
    cells, _, blocked = model.combine(fixed_maps, coeff)
    mean = model.cfar_mean(cells, CFAR_GUARD, CFAR_REF_LOG2)
    fixed_ratio = np.where(blocked, 0.0, cells / np.maximum(mean, 1))
    f_cells, f_blocked = float_combine(float_maps, *float_coeff)
    f_ratio = np.where(f_blocked, 0.0, f_cells / np.maximum(float_mean(f_cells), 1e-12))
    result = []
    for ratio in (fixed_ratio, f_ratio):
        if truth_cell is None:
            result.append(ratio.max())
        else:
            row, col = truth_cell
            rows_near = slice(max(row - 1, 0), min(row + 2, model.MAP_ROWS))
            cols_near = [(col + d) % model.MAP_BINS for d in (-1, 0, 1)]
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
    coeff = model.coefficients(job, CARRIER)
    float_coeff = float_coefficients(job)
    fs_out = FS / args.decim
    bin_width = fs_out / model.MAP_BINS

    # Thresholds of both models from noise-only maps
    print(f"acq_detection: {args.noise_trials} noise-only maps at R = {args.decim}", flush=True)
    maxima = []
    for trial in range(args.noise_trials):
        preamble = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
        snaps = snapshots(rng, job, preamble, {"doppler": 0.0, "rate": 0.0, "row": 0}, 0.0)
        maxima.append(statistics(job, coeff, float_coeff, preamble, snaps, None))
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
                 "row": int(rng.integers(4, model.MAP_ROWS - 4))}
        state = rng.bit_generator.state
        for point, cn0 in enumerate(grid):
            rng.bit_generator.state = state
            amplitude = NOISE_LSB * np.sqrt(2 * 10 ** (cn0 / 10) / fs_out)
            snaps = snapshots(rng, job, preamble, truth, amplitude)
            column = int(np.floor(truth["doppler"] / bin_width + 0.5)) % model.MAP_BINS
            found = statistics(job, coeff, float_coeff, preamble, snaps, (truth["row"], column))
            hits[point] += [found[0] > limits[0], found[1] > limits[1]]
        if (trial + 1) % 20 == 0:
            print(f"acq_detection: {trial + 1} signal trials, {time.time() - began:.0f} s",
                  flush=True)

    # Report Pd with Clopper-Pearson 95% intervals and the C/N0 at Pd 0.9
    lines = [f"Four-burst combine detection, R = {args.decim}, bursts 1 s apart, "
             f"rates uniform in +-400 Hz/s, 17 hypotheses, carrier {CARRIER / 1e9:.1f} GHz",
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
