#!/usr/bin/env python3
"""Write the acquisition unit test's window memory, jobs and expected results."""

import argparse
import os
import sys

import numpy as np

import acq_model as model

WMEM_WORDS = 88 * model.BUFFER_WORDS
SEED = 20261220

# Packed acq_job_t fields, most significant first
JOB_FIELDS = [
    ("channel", 5), ("client", 2), ("generation", 4), ("bursts", 3),
    ("buffer3", 7), ("buffer2", 7), ("buffer1", 7), ("buffer0", 7),
    ("first_time3", 48), ("first_time2", 48), ("first_time1", 48), ("first_time0", 48),
    ("nco_sample_time", 48), ("nco_phase", 32), ("nco_cycles", 32), ("nco_freq", 32),
    ("nco_rate", 32), ("last_close", 48), ("preamble", 64), ("preamble_len", 7),
    ("decim", 9), ("offsets", 7), ("guard_rows", 6), ("centre_freq", 32),
    ("centre_rate", 32), ("hypotheses", 5), ("cfar_guard", 3), ("ref_log2", 3),
    ("threshold", 16), ("verify_count", 3),
]
JOB_BITS = sum(width for _, width in JOB_FIELDS)


def pack_job(job):
    value = 0
    for name, width in JOB_FIELDS:
        field = job[name] if not name.startswith("buffer") else job["buffer"][int(name[-1])]
        assert 0 <= field < (1 << width), (name, field)
        value = (value << width) | field
    return value


def burst(rng, preamble, preamble_len, delay, bin_index, amplitude):
    """Preamble at snapshot sample `delay` with a tone of `bin_index` / 256 cycles a sample."""
    re = np.zeros(model.BUFFER_SAMPLES)
    im = np.zeros(model.BUFFER_SAMPLES)
    ref = model.reference(preamble, preamble_len).astype(float)
    n = np.arange(model.MAP_BINS)
    phase = 2 * np.pi * bin_index * n / model.MAP_BINS + rng.uniform(0, 2 * np.pi)
    re[delay:delay + model.MAP_BINS] = amplitude * ref * np.cos(phase)
    im[delay:delay + model.MAP_BINS] = amplitude * ref * np.sin(phase)
    return re, im


def snapshot(rng, sigma, bursts):
    re = rng.normal(0, sigma, model.BUFFER_SAMPLES) if sigma else np.zeros(model.BUFFER_SAMPLES)
    im = rng.normal(0, sigma, model.BUFFER_SAMPLES) if sigma else np.zeros(model.BUFFER_SAMPLES)
    for part_re, part_im in bursts:
        re = re + part_re
        im = im + part_im
    re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(im), -32768, 32767).astype(np.int64)
    return re, im


def store(words, buffer, re, im):
    for k in range(model.BUFFER_WORDS):
        word = 0
        for half in (1, 0):
            sample = ((int(im[2 * k + half]) & 0xFFFF) << 16) | (int(re[2 * k + half]) & 0xFFFF)
            word = (word << 32) | sample
        words[buffer * model.BUFFER_WORDS + k] = word


def random_job(rng, buffer, **fields):
    preamble = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
    job = {
        "channel": int(rng.integers(0, 24)), "client": int(rng.integers(0, 4)),
        "generation": int(rng.integers(0, 16)), "bursts": 1,
        "buffer": [int(rng.integers(24, 88)) for _ in range(4)],
        "nco_sample_time": int(rng.integers(0, 1 << 48)),
        "nco_phase": int(rng.integers(0, 1 << 32)), "nco_cycles": int(rng.integers(0, 1 << 32)),
        "nco_freq": int(rng.integers(0, 1 << 32)), "nco_rate": int(rng.integers(0, 1 << 32)),
        "last_close": int(rng.integers(0, 1 << 48)), "preamble": preamble,
        "preamble_len": 64, "decim": int(rng.integers(64, 257)), "offsets": 64,
        "guard_rows": 0, "centre_freq": int(rng.integers(0, 1 << 32)),
        "centre_rate": int(rng.integers(0, 1 << 32)), "hypotheses": int(rng.integers(1, 18)),
        "cfar_guard": 2, "ref_log2": 4, "threshold": 4 * 4096, "verify_count": 4,
    }
    for k in range(4):
        job[f"first_time{k}"] = int(rng.integers(0, 1 << 48))
    job.update(fields)
    job["buffer"][job["bursts"] - 1] = buffer
    return job


def build(rng):
    """Snapshots and jobs of the unit test, with the case each covers."""
    words = [0] * WMEM_WORDS
    for index in range(WMEM_WORDS):
        words[index] = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
    jobs = []

    # Job 0: one strong burst in noise, searched past guard rows
    job = random_job(rng, 30, guard_rows=36, threshold=6 * 4096)
    signal = burst(rng, job["preamble"], 64, 36 + 20, 37, 2000)
    store(words, 30, *snapshot(rng, 600, [signal]))
    jobs.append(("strong burst", job))

    # Job 1: peaks on rows 0 and 63 and on bins that wrap
    job = random_job(rng, 41, preamble_len=48, cfar_guard=3, ref_log2=3, threshold=5 * 4096)
    parts = [burst(rng, job["preamble"], 48, 0, 3, 1500),
             burst(rng, job["preamble"], 48, 63, 250, 1500),
             burst(rng, job["preamble"], 48, 30, 0, 1500),
             burst(rng, job["preamble"], 48, 45, 255, 1200)]
    store(words, 41, *snapshot(rng, 300, parts))
    jobs.append(("edge rows and wrapping bins", job))

    # Job 2: a noise-free snapshot of period 32 samples, so rows 32 apart tie
    pattern = int(rng.integers(0, 256))
    preamble = sum(pattern << (8 * k) for k in range(8))
    job = random_job(rng, 52, preamble=preamble, cfar_guard=1, ref_log2=2, threshold=2 * 4096)
    period = np.arange(32)
    chips = model.reference(preamble, 64)[(period - 5) % 32]
    phase = 2 * np.pi * 72 * period / model.MAP_BINS
    tile_re = np.round(1000 * chips * np.cos(phase)).astype(np.int64)
    tile_im = np.round(1000 * chips * np.sin(phase)).astype(np.int64)
    count = model.BUFFER_SAMPLES // 32 + 1
    store(words, 52, np.tile(tile_re, count)[:model.BUFFER_SAMPLES],
          np.tile(tile_im, count)[:model.BUFFER_SAMPLES])
    jobs.append(("equal values", job))

    # Job 3: noise only at a low threshold, so the list fills
    job = random_job(rng, 63, preamble_len=32, cfar_guard=0, ref_log2=1, threshold=4096 + 2048)
    store(words, 63, *snapshot(rng, 2000, []))
    jobs.append(("full list from noise", job))

    # Job 4: third of three bursts, the widest window, reference count clamped
    job = random_job(rng, 75, bursts=3, guard_rows=20, preamble_len=33, cfar_guard=7,
                     ref_log2=7, threshold=3 * 4096)
    signal = burst(rng, job["preamble"], 33, 20 + 50, 129, 30000)
    store(words, 75, *snapshot(rng, 900, [signal]))
    jobs.append(("three bursts, full scale", job))

    # Job 5: high threshold, no detection
    job = random_job(rng, 87, bursts=2, preamble_len=64, cfar_guard=0, ref_log2=6,
                     threshold=0xFFFF)
    store(words, 87, *snapshot(rng, 100, []))
    jobs.append(("nothing detected", job))

    # Job 6: full-scale preamble at sample 63, so the wipe reaches +32768
    job = random_job(rng, 24, bursts=4, guard_rows=63, preamble_len=64, threshold=4096)
    full = np.full(model.BUFFER_SAMPLES, -32768, dtype=np.int64)
    ref = model.reference(job["preamble"], 64)
    full[63:63 + model.MAP_BINS] = np.where(ref > 0, 32767, -32768)
    store(words, 24, full, full.copy())
    jobs.append(("full scale", job))

    # Jobs 7 and 8: faint noise, so small cell values tie often, also across the wrap
    for buffer, guard, ref_log2 in ((33, 1, 3), (58, 0, 1)):
        job = random_job(rng, buffer, cfar_guard=guard, ref_log2=ref_log2, threshold=4096)
        store(words, buffer, *snapshot(rng, 40, []))
        jobs.append(("faint noise, ties", job))

    return words, jobs


# Strongest peak each build must find, where a burst was planted
PLANTED_TOP = {
    (0, 0): (56, 37), (1, 0): (20, 37), (1, 4): (50, 129), (0, 6): (63, 0), (1, 6): (0, 0),
}
PLANTED_EDGES = [(0, 3), (63, 250), (30, 0), (45, 255)]


def check_planted(combine_en, index, peaks):
    """Return a complaint if the model misses a planted burst."""
    found = [(peak["row"], peak["bin"]) for peak in peaks]
    top = PLANTED_TOP.get((combine_en, index))
    if top is not None and (not found or found[0] != top):
        return f"job {index}: strongest peak {found[:1]}, planted {top}"
    if index == 1 and not set(PLANTED_EDGES) <= set(found):
        return f"job 1: peaks {found}, planted {PLANTED_EDGES}"
    if index == 2 and peaks[0]["value"] != peaks[1]["value"]:
        return "job 2: no tie between the two strongest peaks"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the generated files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    rng = np.random.default_rng(SEED)

    # Check the FFT structure against the DFT, within its rounding
    frames = np.random.default_rng(SEED + 1).integers(-32768, 32768, (2, 256, 16))
    fixed_re, fixed_im = model.fft16(frames[0], frames[1])
    error = np.abs(fixed_re + 1j * fixed_im - np.fft.fft(frames[0] + 1j * frames[1])).max()
    print(f"gen_vectors: fft16 differs from the DFT by at most {error:.2f}")
    if error > 8:
        return 1

    words, jobs = build(rng)

    with open(os.path.join(args.out, "wmem.hex"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{word:016x}\n" for word in words)
    with open(os.path.join(args.out, "jobs.hex"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{pack_job(job):0{(JOB_BITS + 3) // 4}x}\n" for _, job in jobs)

    for combine_en in (0, 1):
        maps = []
        lines = []
        found = []
        for index, (name, job) in enumerate(jobs):
            cells, peaks = model.run_job(words, job, combine_en)
            maps.append(cells)
            detections, mean = model.detect(cells, job["cfar_guard"], job["ref_log2"],
                                            job["threshold"])
            for row, col in zip(*np.nonzero(detections)):
                found.append(f"{index:x} {row:x} {col:x} {int(cells[row, col]):x} "
                             f"{int(mean[row, col]):x}\n")
            print(f"gen_vectors: build {combine_en} job {index} ({name}): "
                  f"{len(peaks)} peaks, largest cell {cells.max()}")
            complaint = check_planted(combine_en, index, peaks)
            if complaint:
                print(f"gen_vectors: build {combine_en} {complaint}")
                return 1
            lines.append(f"{len(peaks):x}\n")
            for slot in range(model.MAX_PEAKS):
                if slot < len(peaks):
                    peak = peaks[slot]
                    lines.append(f"{peak['row']:x} {peak['bin']:x} {peak['hypothesis']:x} "
                                 f"{peak['value']:x} {peak['noise']:x}\n")
                else:
                    lines.append("0 0 0 0 0\n")
        with open(os.path.join(args.out, f"expect_c{combine_en}.txt"), "w",
                  encoding="utf-8") as handle:
            handle.writelines(lines)
        with open(os.path.join(args.out, f"detections_c{combine_en}.txt"), "w",
                  encoding="utf-8") as handle:
            handle.write(f"{len(found):x}\n")
            handle.writelines(found)
        with open(os.path.join(args.out, f"map_c{combine_en}.hex"), "w",
                  encoding="utf-8") as handle:
            for cells in maps:
                handle.writelines(f"{int(v):08x}\n" for v in cells.reshape(-1))

    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{len(jobs)} {JOB_BITS} {model.JOB_CYCLES}\n")
    print(f"gen_vectors: {len(jobs)} jobs of {JOB_BITS} bits written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
