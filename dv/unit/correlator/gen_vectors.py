#!/usr/bin/env python3
"""Write the correlator testbench's memory image, jobs and expected results."""

import argparse
import math
import os
import random
import sys

sys.dont_write_bytecode = True

import numpy as np

import corr_model as model

WMEM_WORDS = 17248
BUFFER_SAMPLES = 392

CFG_FIELDS = [("preamble", 64), ("preamble_len", 7), ("decim", 9), ("offsets", 7)]
WINDOW_FIELDS = [("slot", 5), ("channel", 5), ("client", 2), ("generation", 4),
                 ("seq", 32), ("kind", 2), ("buffer", 7), ("burst", 2), ("start", 48),
                 ("length", 9), ("cfg", CFG_FIELDS)]
NCO_FIELDS = [("sample_time", 48), ("phase", 32), ("cycles", 32), ("freq", 32),
              ("rate", 32)]
CLOSE_FIELDS = [("window", WINDOW_FIELDS), ("aborted", 1), ("unsettled", 1),
                ("first_time", 48), ("close_time", 48), ("nco", NCO_FIELDS)]
JOB_FIELDS = [("close", CLOSE_FIELDS), ("verify", 1), ("bin", 8), ("first_row", 9)]
RESULT_FIELDS = [("close", CLOSE_FIELDS), ("verify", 1), ("bin", 8), ("status", 3),
                 ("peak_offset", 6), ("toa", 54), ("resid_freq", 32), ("angle", 16),
                 ("cn0", 16)]


def width(fields):
    return sum(width(w) if isinstance(w, list) else w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, field in fields:
        if isinstance(field, list):
            word = (word << width(field)) | pack(field, values[name])
        else:
            word = (word << field) | (values[name] & ((1 << field) - 1))
    return word


def hex_line(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.memory = [self.rng.getrandbits(64) for _ in range(WMEM_WORDS)]
        self.tracking = []
        self.verify = []
        self.next_pool = 24

    def close_event(self, buffer, cfg, kind=model.WIN_TRACK):
        rng = self.rng
        return {
            "window": {
                "slot": rng.randrange(32), "channel": rng.randrange(24),
                "client": rng.randrange(4), "generation": rng.randrange(16),
                "seq": rng.getrandbits(32), "kind": kind, "buffer": buffer,
                "burst": rng.randrange(4), "start": rng.getrandbits(48),
                "length": rng.randrange(512), "cfg": cfg,
            },
            "aborted": 0, "unsettled": 0,
            "first_time": rng.getrandbits(48), "close_time": rng.getrandbits(48),
            "nco": {"sample_time": rng.getrandbits(48), "phase": rng.getrandbits(32),
                    "cycles": rng.getrandbits(32), "freq": rng.getrandbits(32),
                    "rate": rng.getrandbits(32)},
        }

    def write_window(self, buffer, length, preamble, position, freq, amplitude,
                     sigma, phase):
        """Write a burst whose preamble starts at window sample `position`."""
        rng = self.np_rng
        payload = rng.integers(0, 2, 256)
        oversample = 8
        times = np.arange(BUFFER_SAMPLES * oversample) / oversample - position
        symbols = np.floor(times / 4).astype(int)
        chips = np.zeros_like(times)
        in_preamble = (symbols >= 0) & (symbols < length)
        bits = np.array([(preamble >> s) & 1 for s in range(64)])
        chips[in_preamble] = 2.0 * bits[symbols[in_preamble]] - 1.0
        after = symbols >= length
        chips[after] = 2.0 * payload[(symbols[after] - length) % 256] - 1.0
        chips = chips.reshape(BUFFER_SAMPLES, oversample).mean(axis=1)
        k = np.arange(BUFFER_SAMPLES)
        carrier = np.exp(1j * (phase + 2 * np.pi * freq * k))
        noise = sigma * (rng.standard_normal(BUFFER_SAMPLES)
                         + 1j * rng.standard_normal(BUFFER_SAMPLES)) / math.sqrt(2)
        signal = amplitude * chips * carrier + noise
        values_i = np.clip(np.round(signal.real), -32768, 32767).astype(int)
        values_q = np.clip(np.round(signal.imag), -32768, 32767).astype(int)
        for n in range(BUFFER_SAMPLES // 2):
            word = 0
            for half in range(2):
                sample = 2 * n + half
                raw = (int(values_i[sample]) & 0xFFFF) | ((int(values_q[sample]) & 0xFFFF) << 16)
                word |= raw << (32 * half)
            self.memory[buffer * model.BUFFER_WORDS + n] = word

    def add(self, port, release, buffer, decim, offsets, length, position=None,
            freq=0.0, bin_=0, first_row=0, amplitude=3000.0, sigma=800.0, kind=None,
            aborted=0, unsettled=0, preamble=None, offsets_field=None,
            length_field=None):
        preamble = self.rng.getrandbits(64) if preamble is None else preamble
        cfg = {"preamble": preamble,
               "preamble_len": length if length_field is None else length_field,
               "decim": decim,
               "offsets": offsets if offsets_field is None else offsets_field}
        if kind is None:
            kind = model.WIN_TRACK if port == "trk" else model.WIN_SNAPSHOT
        close = self.close_event(buffer, cfg, kind)
        close["aborted"] = aborted
        close["unsettled"] = unsettled
        if position is not None:
            self.write_window(buffer, min(length, 64), preamble, position, freq,
                              amplitude, sigma, self.rng.uniform(0, 2 * math.pi))
        job = {
            "close": close, "verify": 1 if port == "ver" else 0, "bin": bin_,
            "first_row": first_row,
            # Flat view for the model
            "buffer": buffer, "kind": kind, "aborted": aborted, "unsettled": unsettled,
            "cfg": cfg, "first_time": close["first_time"],
        }
        (self.tracking if port == "trk" else self.verify).append((release, job))

    def add_until(self, wanted, tries, port, release, buffer, *args, **kwargs):
        """Draw a window again until the model's result shows `wanted`."""
        jobs = self.tracking if port == "trk" else self.verify
        first = buffer * model.BUFFER_WORDS
        saved = self.memory[first:first + model.BUFFER_WORDS]
        for _ in range(tries):
            self.add(port, release, buffer, *args, **kwargs)
            if model.run_job(jobs[-1][1], self.memory).get(wanted):
                return
            jobs.pop()
            self.memory[first:first + model.BUFFER_WORDS] = saved
        raise RuntimeError(f"no window with {wanted} in {tries} draws")

    def add_peak_at(self, peak, tries, port, release, buffer, decim, offsets, length,
                    first_row=0, **kwargs):
        """Draw a window again until the model puts the peak at offset `peak`
        with at least one offset in the noise estimate."""
        jobs = self.tracking if port == "trk" else self.verify
        first = buffer * model.BUFFER_WORDS
        saved = self.memory[first:first + model.BUFFER_WORDS]
        for _ in range(tries):
            position = first_row + peak + self.rng.uniform(-0.3, 0.3)
            self.add(port, release, buffer, decim, offsets, length, position=position,
                     first_row=first_row, **kwargs)
            result = model.run_job(jobs[-1][1], self.memory)
            if result["peak_offset"] == peak and result["noise_count"] >= 1 and result["cn0"]:
                return
            jobs.pop()
            self.memory[first:first + model.BUFFER_WORDS] = saved
        raise RuntimeError(f"no window with its peak at {peak} in {tries} draws")

    def pool_buffer(self):
        buffer = self.next_pool
        self.next_pool += 1
        return buffer


def build(seed):
    b = Builder(seed)

    # A verification job first, so that tracking jobs arrive while it runs
    b.add("ver", 0, b.pool_buffer(), 100, 64, 50, position=37 + 30.6,
          freq=200 / 256 - 1 + 0.0008, bin_=200, first_row=37)
    b.add("ver", 40, b.pool_buffer(), 128, 40, 40, position=20 + 12.25,
          freq=5 / 256 - 0.002, bin_=5, first_row=20)

    # Tracking jobs, interior and both edges
    b.add("trk", 200, 0, 64, 64, 64, position=20.375, freq=0.001)
    b.add("trk", 200, 1, 128, 64, 32, position=-0.5, freq=-0.002)
    b.add("trk", 200, 2, 256, 64, 48, position=63.2, freq=0.0005)
    b.add("trk", 200, 3, 0, 64, 64, kind=model.WIN_EMPTY)
    b.add("trk", 200, 4, 64, 64, 64, position=10.0, aborted=1)
    b.add("trk", 200, 5, 64, 64, 64, position=40.7, freq=-0.0015)
    b.add("trk", 200, 6, 96, 64, 64, position=12.0, unsettled=1)
    b.add("trk", 200, 7, 160, 50, 60, position=25.9, freq=0.0)

    # Verification jobs that wait for the tracking queue
    b.add("ver", 300, b.pool_buffer(), 64, 64, 64, kind=model.WIN_EMPTY)
    b.add("ver", 300, b.pool_buffer(), 64, 64, 64, position=33.0, aborted=1)
    b.add("ver", 300, b.pool_buffer(), 80, 64, 64, position=60.0 + 44.5,
          freq=128 / 256 - 1 + 0.001, bin_=128, first_row=60)

    # Limits of the settings and a silent window
    b.add("trk", 20000, 8, 64, 1, 64, position=3.0, offsets_field=0)
    b.add("trk", 20000, 9, 200, 64, 64, position=30.0, offsets_field=100,
          length_field=70)
    b.add("trk", 20000, 10, 64, 64, 64, position=30.0, amplitude=0.0, sigma=0.0)
    b.add("trk", 20000, 11, 64, 64, 64, position=18.5, amplitude=30000.0, sigma=0.0,
          freq=0.0012)
    b.add("trk", 20000, 12, 64, 3, 32, position=1.0)

    # Rotation saturation, and a neighbour whose magnitude passes the peak's
    b.add_until("saturated", 20, "ver", 40000, b.pool_buffer(), 64, 64, 64,
                position=10 + 20.0, freq=32 / 256, bin_=32, first_row=10,
                amplitude=46000.0, sigma=0.0)
    b.add_until("clamped", 400, "trk", 40000, 13, 64, 64, 64, position=20.5,
                sigma=0.7, amplitude=0.6)

    # Random tracking and verification jobs
    for channel in range(14, 24):
        decim = b.rng.randrange(64, 257)
        offsets = b.rng.choice([64, 64, 32, 17, 63])
        length = b.rng.randrange(32, 65)
        position = b.rng.uniform(-2, offsets + 1)
        b.add("trk", 40000, channel, decim, offsets, length, position=position,
              freq=b.rng.uniform(-0.0015, 0.0015), sigma=b.rng.choice([100.0, 800.0, 3000.0]))
    for _ in range(4):
        decim = b.rng.randrange(64, 257)
        bin_ = b.rng.randrange(256)
        first_row = b.rng.randrange(0, 73)
        offsets = b.rng.choice([64, 48])
        position = first_row + b.rng.uniform(1, offsets - 2)
        freq = model.to_signed(bin_, 8) / 256 + b.rng.uniform(-0.001, 0.001)
        b.add("ver", 40000, b.pool_buffer(), decim, offsets, b.rng.randrange(32, 65),
              position=position, freq=freq, bin_=bin_, first_row=first_row)

    # The fewest offsets that FORMAT accepts, with the peak at both edges and in
    # the middle, where a single offset lies far enough away for the noise sum
    for peak in (0, 2, 4, 5, 7, 9):
        b.add_peak_at(peak, 50, "trk", 60000, b.pool_buffer(), b.rng.randrange(64, 257), 10,
                      b.rng.randrange(32, 65), freq=b.rng.uniform(-0.001, 0.001))
    for peak in (4, 5):
        bin_ = b.rng.randrange(256)
        b.add_peak_at(peak, 50, "ver", 60000, b.pool_buffer(), b.rng.randrange(64, 257), 10,
                      b.rng.randrange(32, 65), first_row=b.rng.randrange(0, 73), bin_=bin_,
                      freq=model.to_signed(bin_, 8) / 256 + b.rng.uniform(-0.001, 0.001))

    # Short preambles, whose phase vector spans two segments or a part of the second
    b.add("trk", 70000, b.pool_buffer(), 64, 16, 8, position=6.0, freq=0.01,
          amplitude=20000.0, sigma=50.0)
    b.add("trk", 70000, b.pool_buffer(), 96, 16, 5, position=4.3, freq=-0.006,
          amplitude=8000.0, sigma=200.0)
    b.add("ver", 70000, b.pool_buffer(), 128, 24, 13, position=9 + 7.6,
          freq=-3 / 256 - 0.004, bin_=253, first_row=9, amplitude=6000.0)
    return b


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    b = build(args.seed)

    job_bits = width(JOB_FIELDS)
    result_bits = width(RESULT_FIELDS)
    entry_bits = 32 + 8 + job_bits

    with open(os.path.join(args.outdir, "corr_mem.hex"), "w", encoding="utf-8") as handle:
        for word in b.memory:
            handle.write(f"{word:016x}\n")

    for port, jobs in (("trk", b.tracking), ("ver", b.verify)):
        print(f"gen_vectors: {len(jobs)} {port} jobs")
        with open(os.path.join(args.outdir, f"corr_{port}_jobs.hex"), "w",
                  encoding="utf-8") as jobs_file, \
             open(os.path.join(args.outdir, f"corr_{port}_exp.hex"), "w",
                  encoding="utf-8") as exp_file:
            for release, job in jobs:
                words = 0 if model.pass_status(job) is not None else model.word_count(job)
                entry = (release << (8 + job_bits)) | (words << job_bits) | pack(JOB_FIELDS, job)
                jobs_file.write(hex_line(entry, entry_bits) + "\n")
                result = model.run_job(job, b.memory)
                values = dict(job)
                values.update(result)
                exp_file.write(hex_line(pack(RESULT_FIELDS, values), result_bits) + "\n")
                print(f"gen_vectors: {port} buffer {job['buffer']:2d} status "
                      f"{result['status']} peak {result['peak_offset']:2d} toa frac "
                      f"{result['toa'] % 64:2d} resid {result['resid_freq']:9d} "
                      f"angle {result['angle']:5d} cn0 {result['cn0'] / 256:6.2f}")

    with open(os.path.join(args.outdir, "corr_vectors.svh"), "w", encoding="utf-8") as handle:
        handle.write("// Correlator test vectors, generated by gen_vectors.py\n\n")
        handle.write(f"localparam int unsigned TRK_JOBS = {len(b.tracking)};\n")
        handle.write(f"localparam int unsigned VER_JOBS = {len(b.verify)};\n")
        handle.write(f'localparam string VECTOR_DIR = "{os.path.abspath(args.outdir)}";\n')


if __name__ == "__main__":
    main()
