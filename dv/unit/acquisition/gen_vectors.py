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
    ("grid_offset3", 8), ("grid_offset2", 8), ("grid_offset1", 8), ("grid_offset0", 8),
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
        job[f"grid_offset{k}"] = int(rng.integers(0, 256))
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

    # Job 9: peaks on rows 0 and 63 with the guard rows of R = 100 around them
    job = random_job(rng, 70, guard_rows=guard_rows(100), threshold=5 * 4096)
    parts = [burst(rng, job["preamble"], 64, job["guard_rows"] + row, bin_index, 1500)
             for row, bin_index in EDGE_PEAKS]
    store(words, 70, *snapshot(rng, 600, parts))
    jobs.append(("edge rows past the guard rows", job))

    return words, jobs


FS = 28_125_000
SECOND = FS


def doppler_word(hertz):
    return int(round(hertz * (1 << 32) / FS)) & 0xFFFFFFFF


def shifted_bursts(rng, job, carrier, row, bin_index, hypothesis, amplitude):
    """One burst per snapshot on the trajectory the engine follows for `hypothesis`."""
    coeff = model.coefficients(job, carrier)
    signed_bin = bin_index - 256 if bin_index >= 128 else bin_index
    parts = []
    for k in range(job["bursts"]):
        shift = (signed_bin * coeff["row_step"][k] + coeff["grid_term"][k] + (1 << 15)) >> 16
        delay = coeff["guard"] + row + shift
        tone = (bin_index + coeff["bin_shift"][k][hypothesis]) % model.MAP_BINS
        parts.append(burst(rng, job["preamble"], job["preamble_len"], delay, tone, amplitude))
    return parts


# Arrival shift that the guard rows cover, in input samples: 40 kHz over 3 s at 1.5 GHz
GUARD_SHIFT = 2250
WORST_CARRIER = 1_500_000_000
WORST_SPAN = 3 * SECOND


def guard_rows(decim):
    """Smallest G with 2 G R >= 2 GUARD_SHIFT + R."""
    return -(-(2 * GUARD_SHIFT + decim) // (2 * decim))


def worst_job(decim, grid_first, grid_last):
    """Four bursts over the longest span at the lowest carrier, centre 0, every hypothesis."""
    job = {"bursts": 4, "guard_rows": guard_rows(decim), "decim": decim, "hypotheses": 17,
           "centre_freq": 0}
    for k in range(4):
        offset = grid_last if k == 3 else grid_first
        job[f"first_time{k}"] = k * SECOND + offset
        job[f"grid_offset{k}"] = offset
    return job


def check_guard():
    """Return a complaint if a bin inside the Doppler limit is partial at the worst point."""
    worst = {}
    for decim in range(64, 257):
        guard = guard_rows(decim)
        if guard > model.MAX_GUARD_ROWS:
            return f"guard of {guard} rows at R = {decim} passes {model.MAX_GUARD_ROWS}"
        largest = 0
        for first, last in ((0, decim - 1), (decim - 1, 0)):
            coeff = model.coefficients(worst_job(decim, first, last), WORST_CARRIER)
            if coeff["span"][0] != WORST_SPAN + last - first:
                return f"span {coeff['span'][0]} at R = {decim}"
            bins = model.signed_bins()
            inside = (bins >= coeff["bin_low"]) & (bins <= coeff["bin_high"])
            width = FS / (256 * decim)
            if min(coeff["bin_high"], -coeff["bin_low"]) * width <= 40_000 - width:
                return f"search at R = {decim} ends short of 40 kHz"
            for k in range(3):
                shift = model.row_shift(coeff["row_step"][k], coeff["grid_term"][k])
                largest = max(largest, int(np.abs(shift[inside]).max()))
            if np.abs(coeff["bin_shift"]).max() > model.SHIFT_MAX:
                return f"bin shift past {model.SHIFT_MAX} at R = {decim}"
        if largest > guard:
            return f"row shift {largest} past {guard} guard rows at R = {decim}"
        worst[decim] = largest
    print(f"gen_vectors: worst point needs {worst[64]}, {worst[128]} and {worst[256]} rows "
          f"at R = 64, 128 and 256, guard rows {guard_rows(64)}, {guard_rows(128)} and "
          f"{guard_rows(256)}, every R from 64 to 256 covered")
    return None


# With R = 69 and this centre, R (limit + 2 centre) + 1 is a multiple of 2^25, so the
# lowest bin inside the limit changes if the sum is off by one
EDGE_DECIM = 69
EDGE_CENTRE = 213_452


def combine_job(rng, buffers, bursts, decim, spacing, carrier, grid=None, **fields):
    """Job on snapshots `spacing` apart. Without `grid` the window starts jitter and every
    snapshot starts on its window; with it, snapshot k starts grid[k] samples late."""
    start = int(rng.integers(0, 1 << 47))
    job = random_job(rng, buffers[bursts - 1], bursts=bursts, **fields)
    job["buffer"][:bursts] = buffers[:bursts]
    job["decim"] = decim
    job["guard_rows"] = fields.get("guard_rows", guard_rows(decim))
    for k in range(4):
        if grid is None:
            offset = 0
            late = int(rng.integers(0, decim)) if k else 0
        else:
            offset = grid[k] if k < bursts else 0
            late = offset
        job[f"first_time{k}"] = (start + k * spacing + late) % (1 << 48) if k < bursts else 0
        job[f"grid_offset{k}"] = offset
    job["carrier"] = carrier
    return job


def random_grid(rng, decim, bursts):
    return [int(rng.integers(0, decim)) for _ in range(bursts)]


def grid_rows(job, k):
    """Rows that the grid offsets alone move burst k, rounded half up, from exact fractions."""
    last = job["bursts"] - 1
    diff = job[f"grid_offset{last}"] - job[f"grid_offset{k}"]
    return (2 * diff + job["decim"]) // (2 * job["decim"])


def build_combine(rng):
    """Multi-burst jobs of the combine build, snapshots placed directly."""
    words = [0] * WMEM_WORDS
    for index in range(WMEM_WORDS):
        words[index] = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
    jobs = []

    def place(job, parts_per_burst, sigma):
        for k in range(job["bursts"]):
            store(words, job["buffer"][k], *snapshot(rng, sigma, parts_per_burst[k]))

    def grid_case(buffers, decim, offset, carrier):
        """Four bursts whose later snapshots start `offset` samples off the grid."""
        job = combine_job(rng, buffers, 4, decim, SECOND, carrier, grid=[0] + [offset] * 3,
                          hypotheses=17, centre_freq=0, threshold=5 * 4096)
        still = [burst(rng, job["preamble"], job["preamble_len"],
                       job["guard_rows"] + GRID_ROW + grid_rows(job, k), 0, 1200)
                 for k in range(4)]
        moving = shifted_bursts(rng, job, job["carrier"], 20, 30, 11, 700)
        place(job, [[still[k], moving[k]] for k in range(4)], 600)
        return job

    def single_case(buffers, decim, row, bin_index):
        """One burst, whose unused pipelines must stay idle after a four-burst job."""
        job = combine_job(rng, buffers, 1, decim, SECOND, 1_600_000_000, grid=[decim - 1],
                          hypotheses=5, centre_freq=doppler_word(-3_000), threshold=5 * 4096)
        place(job, [[burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + row,
                           bin_index, 1500)]], 600)
        job["planted"] = (row, bin_index)
        return job

    # Grid jobs: four bursts, then one burst, in copies not written before
    jobs.append(("later bursts R / 2 off the grid", grid_case([64, 65, 66, 67], 128, 64,
                                                              1_600_000_000)))
    jobs.append(("one burst after four", single_case([68, 69, 70, 71], 80, 12, 20)))
    jobs.append(("later bursts R - 1 off the grid", grid_case([72, 73, 74, 75], 100, 99,
                                                              1_500_000_000)))
    jobs.append(("one burst after four, R = 256", single_case([76, 77, 78, 79], 256, 60, 200)))

    # Job 0: four bursts 1 s apart at +400 Hz/s, R = 64, all hypotheses
    job = combine_job(rng, [24, 25, 26, 27], 4, 64, SECOND, 1_600_000_000,
                      grid=random_grid(rng, 64, 4), hypotheses=17, centre_freq=0,
                      threshold=5 * 4096)
    parts = shifted_bursts(rng, job, job["carrier"], 30, 20, 16, 700)
    place(job, [[p] for p in parts], 600)
    jobs.append(("four bursts at +400 Hz/s, R = 64", job))

    # Job 1: search centre +30 kHz, rate 0, satellite at the centre
    job = combine_job(rng, [28, 29, 30, 31], 4, 128, SECOND, 1_600_000_000, hypotheses=17,
                      centre_freq=doppler_word(30_000), threshold=5 * 4096)
    parts = [burst(rng, job["preamble"], 64, job["guard_rows"] + 40, 0, 700) for _ in range(4)]
    place(job, [[p] for p in parts], 600)
    jobs.append(("centre +30 kHz, four bursts in one cell", job))

    # Job 2: edge rows, and shifts beyond G at R = 256
    job = combine_job(rng, [32, 33, 34, 35], 4, 256, SECOND, 1_500_000_000, hypotheses=5,
                      centre_freq=doppler_word(-1_000), cfar_guard=1, ref_log2=3,
                      threshold=5 * 4096)
    edge_low = shifted_bursts(rng, job, job["carrier"], 0, 3, 8, 900)
    edge_high = shifted_bursts(rng, job, job["carrier"], 63, 216, 8, 900)
    outer = [burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + 30, 120, 900)
             for _ in range(4)]
    place(job, [[edge_low[k], edge_high[k], outer[k]] for k in range(4)], 500)
    jobs.append(("edge rows, shifts beyond G", job))

    # Job 3: two bursts 0.9 s apart at -300 Hz/s, R = 200, centre -20 kHz
    job = combine_job(rng, [36, 37, 38, 39], 2, 200, 9 * SECOND // 10, 1_700_000_000,
                      grid=random_grid(rng, 200, 2), hypotheses=13,
                      centre_freq=doppler_word(-20_000), threshold=5 * 4096)
    parts = shifted_bursts(rng, job, job["carrier"], 10, 246, 2, 900)
    place(job, [[p] for p in parts], 600)
    jobs.append(("two bursts at -300 Hz/s, R = 200", job))

    # Job 4: three bursts, two satellites in one Doppler bin, bins that wrap
    job = combine_job(rng, [40, 41, 42, 43], 3, 96, SECOND, 1_600_000_000,
                      grid=random_grid(rng, 96, 3), hypotheses=17,
                      centre_freq=doppler_word(5_000), threshold=5 * 4096)
    first = shifted_bursts(rng, job, job["carrier"], 20, 255, 11, 800)
    second = shifted_bursts(rng, job, job["carrier"], 50, 255, 5, 800)
    place(job, [[first[k], second[k]] for k in range(3)], 600)
    jobs.append(("two satellites in one bin", job))

    # Job 5: noise only at a low threshold, so the list fills
    job = combine_job(rng, [44, 45, 46, 47], 4, 64, SECOND, 1_600_000_000, hypotheses=17,
                      centre_freq=0, cfar_guard=0, ref_log2=1, threshold=4096 + 1024)
    place(job, [[] for _ in range(4)], 1500)
    jobs.append(("full list from noise", job))

    # Job 6: one burst with the combine built
    job = combine_job(rng, [48, 49, 50, 51], 1, 160, SECOND, 1_600_000_000, hypotheses=3,
                      centre_freq=doppler_word(12_000), threshold=5 * 4096)
    place(job, [[burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + 5, 20,
                       1500)]], 600)
    jobs.append(("one burst", job))

    # Job 7: snapshots out of order, so every shift but bin 0's is out of range
    job = combine_job(rng, [52, 53, 54, 55], 2, 64, SECOND, 1_600_000_000, hypotheses=1,
                      centre_freq=0, threshold=5 * 4096)
    job["first_time0"], job["first_time1"] = job["first_time1"], job["first_time0"]
    parts = [[burst(rng, job["preamble"], 64, job["guard_rows"] + 33, 0, 1000),
              burst(rng, job["preamble"], 64, job["guard_rows"] + 10, 50, 1000)]
             for _ in range(2)]
    place(job, parts, 600)
    jobs.append(("snapshots out of order", job))

    # Job 8: four bursts 1 s apart at -400 Hz/s, R = 256, bin shifts of three
    job = combine_job(rng, [56, 57, 58, 59], 4, 256, SECOND, 1_700_000_000,
                      grid=random_grid(rng, 256, 4), hypotheses=17,
                      centre_freq=doppler_word(-35_000), threshold=5 * 4096)
    parts = shifted_bursts(rng, job, job["carrier"], 45, 10, 0, 800)
    place(job, [[p] for p in parts], 600)
    jobs.append(("four bursts at -400 Hz/s, R = 256", job))

    # Job 9: low Doppler limit exactly on a bin boundary at odd R, bursts either side of it
    job = combine_job(rng, [60, 61, 62, 63], 1, EDGE_DECIM, SECOND, 1_600_000_000,
                      hypotheses=1, centre_freq=EDGE_CENTRE, threshold=5 * 4096)
    inside = burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + 12, 231, 1500)
    outside = burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + 40, 230, 1500)
    place(job, [[inside, outside]], 600)
    jobs.append(("Doppler limit on a bin boundary", job))

    # Jobs 10 and 11: the worst point of the guard, bursts at both ends of the search
    for decim, buffers in ((256, [80, 81, 82, 83]), (64, [84, 85, 86, 87])):
        job = combine_job(rng, buffers, 4, decim, SECOND, WORST_CARRIER,
                          grid=[0, 0, 0, decim - 1], hypotheses=17, centre_freq=0,
                          threshold=5 * 4096)
        high, low = WORST_BINS[decim]
        rising = shifted_bursts(rng, job, job["carrier"], WORST_ROWS[0], high, 16, 900)
        falling = shifted_bursts(rng, job, job["carrier"], WORST_ROWS[1], low, 0, 900)
        place(job, [[rising[k], falling[k]] for k in range(4)], 600)
        jobs.append((f"worst point of the guard, R = {decim}", job))

    # Job 12: one burst on each edge row with the combine built, in a tracking buffer
    # because every pool buffer holds a snapshot of another job
    job = combine_job(rng, [23], 1, 64, SECOND, 1_600_000_000, grid=[17],
                      hypotheses=17, centre_freq=doppler_word(8_000), threshold=5 * 4096)
    parts = [burst(rng, job["preamble"], job["preamble_len"], job["guard_rows"] + row,
                   bin_index, 1500) for row, bin_index in EDGE_PEAKS]
    place(job, [parts], 600)
    jobs.append(("one burst on rows 0 and 63", job))

    return words, jobs


# Bins at the ends of the +-40 kHz search at the worst point, and the rows of their bursts
WORST_BINS = {256: (93, 256 - 93), 64: (23, 256 - 23)}
WORST_ROWS = (20, 45)
EDGE_PEAKS = [(0, 10), (63, 240)]


# Strongest peak each build must find, where a burst was planted
PLANTED_TOP = {
    (0, 0): (20, 37), (0, 6): (27, 0),
    (1, 0): (30, 20), (1, 1): (40, 0), (1, 3): (10, 246), (1, 6): (5, 20), (1, 7): (33, 0),
    (1, 8): (45, 10), (1, 9): (12, 231),
}
PLANTED_EDGES = [(0, 3), (63, 250), (30, 0), (45, 255)]


GRID_ROW = 50
GRID_JOBS = 4


def check_grid(index, result, job):
    """Return a complaint if a grid job's bursts do not add in their planted cells."""
    peaks = result["peaks"]
    found = [(peak["row"], peak["bin"]) for peak in peaks]
    if job["bursts"] == 1:
        if not found or found[0] != (job["planted"]):
            return f"job {index}: strongest peak {found[:1]}, planted {job['planted']}"
        return None
    guard = result["coeff"]["guard"]
    total = sum(int(m[guard + GRID_ROW + grid_rows(job, k), 0])
                for k, m in enumerate(result["maps"]))
    moved = [grid_rows(job, k) for k in range(4)]
    if moved != [1, 0, 0, 0]:
        return f"job {index}: grid moves the bursts by {moved} rows"
    if result["cells"][GRID_ROW, 0] != total or not found or found[0] != (GRID_ROW, 0):
        return f"job {index}: cell {result['cells'][GRID_ROW, 0]}, sum of bursts {total}, " \
               f"peaks {found}"
    if (20, 30) not in found:
        return f"job {index}: moving burst not found, peaks {found}"
    return None


def check_planted(combine_en, index, result, job):
    """Return a complaint if the model misses a planted burst."""
    if combine_en:
        if index < GRID_JOBS:
            return check_grid(index, result, job)
        index -= GRID_JOBS
    peaks = result["peaks"]
    found = [(peak["row"], peak["bin"]) for peak in peaks]
    top = PLANTED_TOP.get((combine_en, index))
    if top is not None and (not found or found[0] != top):
        return f"job {index}: strongest peak {found[:1]}, planted {top}"
    if combine_en == 0:
        if index == 1 and not set(PLANTED_EDGES) <= set(found):
            return f"job 1: peaks {found}, planted {PLANTED_EDGES}"
        if index == 2 and peaks[0]["value"] != peaks[1]["value"]:
            return "job 2: no tie between the two strongest peaks"
        if index == 9 and not set(EDGE_PEAKS) <= set(found[:2]):
            return f"job 9: peaks {found}, planted {EDGE_PEAKS}"
        return None
    coeff = result["coeff"]
    if index == 0:
        # Rate tie at R = 64: the hypothesis nearest the centre with the same shifts wins
        same = [h for h in range(17)
                if all(coeff["bin_shift"][k][h] == coeff["bin_shift"][k][16] for k in range(4))]
        nearest = min(same, key=lambda h: (abs(h - 8), h))
        if peaks[0]["hypothesis"] != nearest or nearest == 16:
            return f"job 0: hypothesis {peaks[0]['hypothesis']}, ties {same}"
    if index == 1:
        # Every burst adds in the same cell
        total = sum(int(m[coeff["guard"] + 40, 0]) for m in result["maps"])
        if result["cells"][40, 0] != total or peaks[0]["hypothesis"] != 8:
            return f"job 1: cell {result['cells'][40, 0]}, sum of bursts {total}"
        if not result["blocked"][:, 20].all() or result["blocked"][:, 11].any():
            return "job 1: Doppler limit not at +40 kHz"
    if index == 2:
        if not {(0, 3), (63, 216)} <= set(found) or any(b == 120 for _, b in found):
            return f"job 2: peaks {found}"
        if not result["blocked"][:, 120].all():
            return "job 2: bin 120 not partial"
    if index == 4 and not {(20, 255), (50, 255)} <= set(found):
        return f"job 4: peaks {found}"
    if index == 5 and len(peaks) != 8:
        return f"job 5: {len(peaks)} peaks"
    if index == 7 and any(b == 50 for _, b in found):
        return f"job 7: peaks {found}"
    if index == 8 and (peaks[0]["hypothesis"] != 0 or
                       max(abs(int(s)) for s in coeff["bin_shift"][:, 0]) != 3):
        return f"job 8: hypothesis {peaks[0]['hypothesis']}, shifts {coeff['bin_shift'][:, 0]}"
    if index in (10, 11):
        # Every planted burst is found, and the high bin needs every guard row
        high, low = WORST_BINS[job["decim"]]
        planted = {(WORST_ROWS[0], high), (WORST_ROWS[1], low)}
        shift = max(abs(int(model.row_shift(coeff["row_step"][k], coeff["grid_term"][k])[high]))
                    for k in range(3))
        if not planted <= set(found) or result["blocked"][:, [high, low]].any():
            return f"job {index}: peaks {found}, planted {sorted(planted)}"
        if shift != coeff["guard"]:
            return f"job {index}: bin {high} moves {shift} rows with {coeff['guard']} guard rows"
    if index == 12 and not set(EDGE_PEAKS) <= set(found[:2]):
        return f"job 12: peaks {found}, planted {EDGE_PEAKS}"
    if index == 9:
        edge = (model.DOPPLER_LIMIT + 2 * job["centre_freq"]) * job["decim"] + 1
        if edge % (1 << 25) or coeff["bin_low"] != -25:
            return f"job 9: low limit {coeff['bin_low']} is not on a bin boundary"
        if any(b == 230 for _, b in found) or not result["blocked"][:, 230].all() \
                or result["blocked"][:, 231].any():
            return f"job 9: peaks {found}, bins 230 and 231 not either side of the limit"
    return None


def write_build(out, combine_en, words, jobs):
    """Window memory, jobs, maps and expected results of one build."""
    tag = f"c{combine_en}"
    with open(os.path.join(out, f"wmem_{tag}.hex"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{word:016x}\n" for word in words)
    with open(os.path.join(out, f"jobs_{tag}.hex"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{pack_job(job):0{(JOB_BITS + 3) // 4}x}\n" for _, job in jobs)
    lines = []
    found = []
    maps = []
    combined = []
    info = [f"{len(jobs)} {JOB_BITS}\n"]
    for index, (name, job) in enumerate(jobs):
        carrier = job.get("carrier", 1_600_000_000)
        result = model.run_job(words, job, combine_en, carrier)
        cells = result["cells"]
        cycles = model.job_cycles(job, combine_en)
        bursts, guard, _, _ = model.job_geometry(job, combine_en)
        info.append(f"{cycles} {bursts} {guard} {carrier} {job['hypotheses'] if combine_en else 1}\n")
        stride = np.zeros((model.MAX_BURSTS, MAP_ROWS_MAX, model.MAP_BINS) if combine_en else
                          (1, model.MAP_ROWS, model.MAP_BINS), dtype=np.int64)
        for k, cell_map in enumerate(result["maps"]):
            stride[k, :cell_map.shape[0]] = cell_map
        maps.append(stride)
        combined.append((result["blocked"].astype(np.int64) << 37) |
                        (result["hypothesis"] << 32) | cells)
        for row, col in zip(*np.nonzero(result["detections"])):
            found.append(f"{index:x} {row:x} {col:x} {int(result['hypothesis'][row, col]):x} "
                         f"{int(cells[row, col]):x} {int(result['mean'][row, col]):x}\n")
        peaks = result["peaks"]
        top = peaks[0] if peaks else None
        print(f"gen_vectors: build {combine_en} job {index} ({name}): {len(peaks)} peaks, "
              f"top {(top['row'], top['bin'], top['hypothesis']) if top else None}, "
              f"largest cell {cells.max()}, {cycles} cycles")
        complaint = check_planted(combine_en, index, result, job)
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
    with open(os.path.join(out, f"expect_{tag}.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    with open(os.path.join(out, f"detections_{tag}.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{len(found):x}\n")
        handle.writelines(found)
    with open(os.path.join(out, f"map_{tag}.hex"), "w", encoding="utf-8") as handle:
        for stride in maps:
            handle.write("\n".join(f"{int(v):08x}" for v in stride.reshape(-1)))
            handle.write("\n")
    with open(os.path.join(out, f"combined_{tag}.hex"), "w", encoding="utf-8") as handle:
        for cells in combined:
            handle.write("\n".join(f"{int(v):010x}" for v in cells.reshape(-1)))
            handle.write("\n")
    with open(os.path.join(out, f"jobs_{tag}.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(info)
    return 0


MAP_ROWS_MAX = model.MAP_ROWS + 2 * model.MAX_GUARD_ROWS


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

    # Check the guard rows at the worst point and write them for every R
    complaint = check_guard()
    if complaint:
        print(f"gen_vectors: {complaint}")
        return 1
    with open(os.path.join(args.out, "guard.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{decim} {guard_rows(decim)}\n" for decim in range(64, 257))

    words, jobs = build(rng)
    if write_build(args.out, 0, words, jobs):
        return 1
    words, jobs = build_combine(np.random.default_rng(SEED + 2))
    if write_build(args.out, 1, words, jobs):
        return 1
    print(f"gen_vectors: vectors of both builds written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
