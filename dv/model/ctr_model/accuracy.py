# Per-burst accuracy of the fixed-point path

import argparse
import sys
import time as clock

import numpy as np

from . import floating
from .channelizer import NcoUpdate, Slot
from .constants import SAMPLE_RATE, TIME_MASK, freq_word_hz, hz_to_freq_word
from .correlator import CORR_OK, correlate
from .scenario import BurstSource, LinearTrajectory, Scenario, quantize

TARGET_RATIO = 1.25
LEVELS = (40.0, 45.0, 50.0, 55.0)
LEAD_SAMPLES = 4000


def one_burst(rng, cn0_dbhz, preamble, preamble_len, decim, offsets, noise_lsb):
    """One burst through the fixed-point and floating-point paths; returns both estimates and the truth."""
    half = offsets // 2
    doppler = rng.uniform(-30000.0, 30000.0)
    arrival = LEAD_SAMPLES + half * decim + rng.uniform(-decim, decim)
    start = int(round(arrival)) - half * decim + int(rng.integers(-decim // 2, decim // 2 + 1))
    length = offsets + 255
    samples = start + (length + 20) * decim + 2000

    trajectory = LinearTrajectory(1.6e9, doppler, 0.0, reference_time=arrival / SAMPLE_RATE,
                                  phase_cycles=rng.uniform(0.0, 1.0))
    source = BurstSource(trajectory, preamble, preamble_len, decim, 10**9, arrival, payload_symbols=16,
                         bursts=1, seed=int(rng.integers(1 << 30)))
    scenario = Scenario([source], samples, cn0_dbhz=cn0_dbhz, noise_lsb=noise_lsb,
                        seed=int(rng.integers(1 << 30)))
    wave = scenario.render()
    x_i, x_q = quantize(wave)

    # Tune the NCO near the signal, as tracking would
    word = hz_to_freq_word(doppler + rng.uniform(-50.0, 50.0))

    # Fixed-point path
    slot = Slot(carrier_phase=False)
    slot.update(NcoUpdate(0, word, 0, decim))
    out = slot.run(x_i, x_q, samples)
    first = int(np.nonzero(((out.stamp - start) & TIME_MASK) < (1 << 47))[0][0])
    window_i = out.i[first:first + length]
    window_q = out.q[first:first + length]
    fixed = correlate(window_i, window_q, int(out.stamp[first]), preamble, preamble_len, decim, offsets)

    # Floating-point path on the unquantized input
    times, stamps, values = floating.channelize(wave, word, 0, decim)
    window = values[first:first + length]
    ideal = floating.correlate(window, decim, offsets, preamble, preamble_len)

    truth_toa = arrival + decim / 2.0
    return {
        "fixed_ok": fixed.status == CORR_OK,
        "float_ok": 0 < ideal["peak"] < offsets - 1,
        "fixed_time": fixed.toa / 64.0 - truth_toa,
        "float_time": float(stamps[first]) + ideal["offset"] * decim - truth_toa,
        "fixed_freq": freq_word_hz(word + fixed.resid_freq) - doppler,
        "float_freq": freq_word_hz(word) + ideal["resid_hz"] - doppler,
    }


def rms(values):
    values = np.asarray(values, dtype=np.float64)
    return float(np.sqrt(np.mean(values**2))) if len(values) else float("nan")


def measure(trials, levels=LEVELS, preamble=0x2B7E151628AED2A6, preamble_len=64, decim=64, offsets=16,
            noise_lsb=96.0, seed=1, log=print):
    rows = []
    rng = np.random.default_rng(seed)
    for cn0 in levels:
        started = clock.time()
        results = [one_burst(rng, cn0, preamble, preamble_len, decim, offsets, noise_lsb) for _ in range(trials)]

        # Keep bursts that both paths found inside the window
        kept = [r for r in results if r["fixed_ok"] and r["float_ok"]]
        crb_time, crb_freq = floating.crb_for_preamble(cn0, preamble, preamble_len, decim)
        row = {
            "cn0": cn0,
            "trials": trials,
            "kept": len(kept),
            "fixed_time": rms([r["fixed_time"] for r in kept]),
            "float_time": rms([r["float_time"] for r in kept]),
            "fixed_freq": rms([r["fixed_freq"] for r in kept]),
            "float_freq": rms([r["float_freq"] for r in kept]),
            "crb_time": crb_time,
            "crb_freq": crb_freq,
        }
        row["time_ratio"] = row["fixed_time"] / row["float_time"]
        row["freq_ratio"] = row["fixed_freq"] / row["float_freq"]
        rows.append(row)
        log(f"accuracy: {cn0:.0f} dB-Hz, {len(kept)} of {trials} bursts in {clock.time() - started:.1f} s")
    return rows


def table(rows):
    lines = [
        "C/N0   bursts  timing rms (samples)              Doppler rms (Hz)",
        "dB-Hz          fixed   float   ratio  CRB        fixed    float    ratio  CRB",
    ]
    for row in rows:
        lines.append(f"{row['cn0']:5.1f}  {row['kept']:4d}   {row['fixed_time']:6.2f}  {row['float_time']:6.2f}  "
                     f"{row['time_ratio']:5.3f}  {row['crb_time']:6.2f}     {row['fixed_freq']:7.1f}  "
                     f"{row['float_freq']:7.1f}  {row['freq_ratio']:5.3f}  {row['crb_freq']:7.1f}")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Doppler and timing RMS errors, fixed-point against floating-point.")
    parser.add_argument("--trials", type=int, default=200, help="bursts per C/N0 level")
    parser.add_argument("--out", help="file for the result table")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    rows = measure(args.trials, seed=args.seed)
    text = table(rows)
    missed = [row for row in rows if not (row["time_ratio"] <= TARGET_RATIO and row["freq_ratio"] <= TARGET_RATIO)]
    verdict = (f"target {TARGET_RATIO}: " + ("met" if not missed else
               "MISSED at " + ", ".join(f"{row['cn0']:.0f} dB-Hz" for row in missed)))
    print(text)
    print(verdict)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text + "\n" + verdict + "\n")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
