#!/usr/bin/env python3
"""Acquisition load run: one top-level simulation per weight set, in parallel."""

import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FILE_LISTS = ["rtl/ctr.f", "dv/tb/ctr_tb.f", "dv/tb/ctr_probe.f"]
PROGRESS = re.compile(r"^(\d+): load: sample (\d+)")
SHARE = re.compile(r"load: window (\d+) client (\d+) cycles (\d+) share ([\d.]+) target ([\d.]+) "
                   r"error (-?[\d.]+)%")
BUSY = re.compile(r"load: window (\d+) samples (\d+) to (\d+), engine busy .*\(([\d.]+)%\)")
T4 = re.compile(r"load: T4 over (\d+) capture jobs under load: worst ([\d.]+) ms, mean ([\d.]+) ms")
MISSED = re.compile(r"load: windows without their record: (\d+) channels short, (\d+) sequence gaps")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed", re.M)
MEASURED = re.compile(r"load: measured samples (\d+) to (\d+)")
RESULT = re.compile(r"load: result client (\d+) cycles (\d+) sample (\d+)")
T4_JOB = re.compile(r"load: capture job .* T4 ([\d.]+) ms under load")
SAMPLES_PER_MS = 28_125
SHARE_LIMIT = 0.05
T4_LIMIT_MS = 20.0


def sliding_shares(text, weights, span_ms, step_ms):
    """Worst share error of each client over every span_ms window, in step_ms steps."""
    measured = MEASURED.search(text)
    results = [(int(s), int(c), int(n)) for c, n, s in RESULT.findall(text)]
    if not measured or not results:
        return None
    first, last = int(measured.group(1)), int(measured.group(2))
    span, step = span_ms * SAMPLES_PER_MS, step_ms * SAMPLES_PER_MS
    targets = [w / sum(weights) for w in weights]
    worst = [0.0] * len(weights)
    count = 0
    for start in range(first, last - span + 1, step):
        busy = [0] * len(weights)
        for sample, client, cycles in results:
            if start <= sample < start + span:
                busy[client] += cycles
        total = sum(busy)
        count += 1
        for client, target in enumerate(targets):
            share = busy[client] / total if total else 0.0
            worst[client] = max(worst[client], abs(share - target) / target)
    return (count, worst) if count else None


def t4_spread(text):
    """Worst, mean and percentiles of the capture jobs' T4 under load, in ms."""
    values = sorted(float(v) for v in T4_JOB.findall(text))
    if not values:
        return None
    pick = lambda q: values[min(len(values) - 1, int(q * len(values)))]
    return len(values), values[-1], sum(values) / len(values), pick(0.5), pick(0.9), pick(0.99)


def run(command, log_path, label):
    """Run one simulation, copy its output to the log and time its progress lines."""
    started = time.time()
    first = None
    last = None
    print(f"load {label}: {' '.join(command)}", flush=True)
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            log.write(line)
            log.flush()
            match = PROGRESS.match(line)
            if match:
                now = (time.time(), int(match.group(1)))
                first = first or now
                last = now
                print(f"load {label}: {line.strip()} ({now[0] - started:.0f} s)", flush=True)
            elif "load:" in line and "sample" not in line[:20] and not line.startswith(
                    ("load: result", "load: capture job")):
                print(f"load {label}: {line.strip()}", flush=True)
        process.wait()
    rate = None
    if first and last and last[0] > first[0]:
        rate = (last[1] - first[1]) / (last[0] - first[0])
    return process.returncode, rate, time.time() - started


def summarize(label, log_path, returncode, rate, seconds):
    text = log_path.read_text(encoding="utf-8")
    lines = [f"weights {label}: simulator exit {returncode}, {seconds:.0f} s wall clock"]
    if rate:
        lines.append(f"  simulated {rate:.0f} cycles per second once running")
    for match in BUSY.finditer(text):
        lines.append(f"  window {match.group(1)}: samples {match.group(2)} to {match.group(3)}, "
                     f"engine busy {match.group(4)}%")
    lines.append("  window  client  share    target   error")
    shares = SHARE.findall(text)
    for window, client, _cycles, share, target, error in shares:
        lines.append(f"  {window:>6}  {client:>6}  {share:<8} {target:<8} {error:>6}%")
    weights = [int(w) for w in label.split(":")]
    sliding = sliding_shares(text, weights, 100, 1)
    if sliding:
        count, worst = sliding
        lines.append(f"  every 100 ms window in 1 ms steps ({count} windows): worst share error "
                     + ", ".join(f"client {c} {100 * e:.2f}%" for c, e in enumerate(worst)))
    else:
        lines.append("  sliding 100 ms windows: no engine results or no measured span in the log")
    spread = t4_spread(text)
    if spread:
        lines.append("  T4 of {} capture jobs under load: worst {:.3f} ms, mean {:.3f} ms, "
                     "median {:.3f} ms, 90% {:.3f} ms, 99% {:.3f} ms".format(*spread))
    t4 = T4.search(text)
    lines.append(f"  T4: {t4.group(1)} jobs, worst {t4.group(2)} ms, mean {t4.group(3)} ms"
                 if t4 else "  T4: not reported")
    missed = MISSED.search(text)
    lines.append(f"  missed windows: {missed.group(1)} channels short, {missed.group(2)} sequence gaps"
                 if missed else "  missed windows: not reported")
    shortened = [line for line in text.splitlines() if "SHORTENED" in line]
    lines += [f"  {line.strip()}" for line in shortened]
    counts = SUMMARY.findall(text)
    passed = (returncode == 0 and counts and counts[-1][1] == "0" and int(counts[-1][0]) > 0
              and shares and t4 and missed and sliding and spread
              and max(sliding[1]) <= SHARE_LIMIT and spread[1] <= T4_LIMIT_MS)
    lines.append(f"  {'PASS' if passed else 'FAIL'}" + (f" ({counts[-1][0]} passed, {counts[-1][1]} failed)"
                                                        if counts else " (no summary line)"))
    return passed, "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="", help="simulator command, given the file lists")
    parser.add_argument("--binary", default="", help="prebuilt simulation binary instead of --sim")
    parser.add_argument("--out", required=True)
    parser.add_argument("--windows", type=int, default=2)
    parser.add_argument("--window-samples", type=int, default=2_812_500)
    parser.add_argument("--period", type=int, default=32768)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--parallel", type=int, default=2, help="weight sets run at once")
    parser.add_argument("weights", nargs="+")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    plusargs = [f"+LOAD_WINDOWS={args.windows}", f"+LOAD_WINDOW_SAMPLES={args.window_samples}",
                f"+PERIOD={args.period}", "+TEST=load", "+TIMEOUT=4000000000"]
    print(f"load: {len(args.weights)} weight sets, {args.windows} windows of {args.window_samples} "
          f"samples each ({args.window_samples / 28125.0:.2f} ms)", flush=True)

    def one(weights):
        label = weights
        log_path = out / f"load_{weights.replace(':', '_')}.log"
        if args.binary:
            command = [args.binary, f"+verilator+seed+{args.seed}"]
        else:
            command = shlex.split(args.sim)
            for file_list in FILE_LISTS:
                command += ["-f", file_list]
            command += ["--top", "ctr_tb", "--seed", str(args.seed)]
        command += plusargs + [f"+LOAD_WEIGHTS={weights}"]
        returncode, rate, seconds = run(command, log_path, label)
        return summarize(label, log_path, returncode, rate, seconds)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        results = list(pool.map(one, args.weights))
    report = "\n".join(text for _, text in results)
    (out / "load.txt").write_text(report + "\n", encoding="utf-8")
    print(report)
    failed = not all(passed for passed, _ in results)
    print("load: FAIL" if failed else "load: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
