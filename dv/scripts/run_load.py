#!/usr/bin/env python3
"""Acquisition load run: one top-level simulation per weight set, in parallel."""

import argparse
import concurrent.futures
import math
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
T4_JOB = re.compile(r"load: capture job of client (\d+) channel (\d+), (\d+) bursts, (\d+) hypotheses, "
                    r"last close (\d+), result (\d+), T4 ([\d.]+) ms( under load)?")
NOTE = re.compile(r"^(\d+): load: sample (\d+), engine results (\d+), records ([\d ]+)$", re.M)
CONSOLE = re.compile(r"^load (\S+): (\d+): load: sample \d+.*\((\d+) s\)$", re.M)
ISSUED = re.compile(r"load: client (\d+) issued (\d+) searches")
SIMULATED = re.compile(r"load: (\d+) cycles simulated from the first sample")
TALLY = re.compile(r"load: client (\d+) records (\d+), measured (\d+), acquiring (\d+), low C/N0 (\d+), "
                   r"edge (\d+), aborted (\d+), not settled (\d+), other (\d+)")
RESTART = re.compile(r"^load: channel (\d+) restarted cold, first window at sample (\d+)", re.M)
ERROR = re.compile(r"^(ERROR|FATAL|%Error|%Fatal)", re.M)
SAMPLES_PER_MS = 28_125
CYCLES_PER_SAMPLE = 16
SHARE_LIMIT = 0.05
T4_LIMIT_MS = 20.0


def sliding_shares(text, weights, span_ms, step_ms):
    """Worst share error of each client over every span_ms window, in step_ms steps."""
    measured = MEASURED.search(text)
    results = [(int(s), int(c), int(n)) for c, n, s in RESULT.findall(text)]
    if not measured or not results:
        return None
    first, last = int(measured.group(1)), int(measured.group(2))

    # A log cut off before the run's end holds every result up to its last listed one
    if not T4.search(text):
        last = min(last, max(sample for sample, _, _ in results))
    span, step = span_ms * SAMPLES_PER_MS, step_ms * SAMPLES_PER_MS
    targets = [w / sum(weights) for w in weights]
    worst = [0.0] * len(weights)
    worst_start = [first] * len(weights)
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
            error = abs(share - target) / target
            if error > worst[client]:
                worst[client], worst_start[client] = error, start
    return (count, worst, worst_start, first, start + span) if count else None


def result_spacing(text):
    """Results closer together than the later job's cycles, and the longest idle gap in samples,
    over the measured span.

    A result is valid exactly its job's cycles after the one before it when the engine
    runs back to back, so a gap below cycles / 16 samples (less one sample of rounding)
    means that the cycles a result reports are not the engine time it took."""
    measured = MEASURED.search(text)
    results = [(int(s), int(n)) for _c, n, s in RESULT.findall(text)]
    first, last = (int(measured.group(1)), int(measured.group(2))) if measured else (0, 0)
    inside = [(s, n) for s, n in results if first <= s < last]
    short = 0
    idle = 0
    for (before, _), (after, cycles) in zip(inside, inside[1:]):
        gap = after - before
        if gap < cycles // CYCLES_PER_SAMPLE - 1:
            short += 1
        idle = max(idle, gap - cycles // CYCLES_PER_SAMPLE)
    return len(results), len(inside), short, idle


def t4_spread(text):
    """Worst, mean and nearest-rank percentiles of the capture jobs' T4 under load, in ms."""
    jobs = [job for job in T4_JOB.findall(text) if job[7]]
    values = sorted(float(job[6]) for job in jobs)
    if not values:
        return None

    def pick(fraction):
        return values[max(0, math.ceil(fraction * len(values)) - 1)]

    closes = [int(job[4]) for job in jobs]
    return (len(values), values[-1], sum(values) / len(values), pick(0.5), pick(0.9), pick(0.99),
            min(closes), max(closes))


def close_grid(text, period):
    """Offsets of each capture job's last close on the grid its channel was restarted with.

    A four-burst job of a channel restarted at sample F closes its last burst on F + k * period
    plus a fixed delay, so one offset for every job of a channel shows that the last closes, and
    with them the T4 figures, are on the programmed windows. The delay can differ by a few
    samples between channels, which sit on different channelizer slots."""
    starts = {}
    offsets = {}
    checked = 0
    events = sorted([(m.start(), "restart", m.groups()) for m in RESTART.finditer(text)]
                    + [(m.start(), "job", m.groups()) for m in T4_JOB.finditer(text)])
    for _, kind, fields in events:
        if kind == "restart":
            starts[int(fields[0])] = int(fields[1])
        elif int(fields[1]) in starts and int(fields[4]) > starts[int(fields[1])]:
            channel = int(fields[1])
            offsets.setdefault(channel, set()).add((int(fields[4]) - starts[channel]) % period)
            checked += 1
    return checked, {channel: sorted(values) for channel, values in sorted(offsets.items())}


def t4_jobs(text):
    """Capture jobs by bursts and hypotheses, and how many finished outside the measured span."""
    jobs = T4_JOB.findall(text)
    kinds = sorted({(int(j[2]), int(j[3])) for j in jobs})
    return len(jobs), sum(1 for j in jobs if not j[7]), kinds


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


def console_rate(console, label):
    """Simulated cycles per second between the first and last progress lines of the console."""
    points = [(int(cycle), int(seconds)) for name, cycle, seconds in CONSOLE.findall(console)
              if name == label]
    if len(points) < 2 or points[-1][1] <= points[0][1]:
        return None
    return (points[-1][0] - points[0][0]) / (points[-1][1] - points[0][1])


def summarize(label, text, returncode, rate, seconds, period):
    exit_text = "not known" if returncode is None else str(returncode)
    wall_text = "" if seconds is None else f", {seconds:.0f} s wall clock"
    lines = [f"weights {label}: simulator exit {exit_text}{wall_text}"]
    lines.append(f"  simulated {rate:.0f} cycles per second between the first and last progress "
                 "lines" if rate else "  simulation speed: not known")
    simulated = SIMULATED.search(text)
    if simulated:
        lines.append(f"  {int(simulated.group(1)):,} cycles simulated from the first sample")

    # Engine shares, by the results finished in each window
    for match in BUSY.finditer(text):
        lines.append(f"  window {match.group(1)}: samples {match.group(2)} to {match.group(3)}, "
                     f"engine busy {match.group(4)}%")
    lines.append("  window  client  share    target   error")
    weights = [int(w) for w in label.split(":")]
    shares = SHARE.findall(text)
    for window, client, _cycles, share, target, error in shares:
        lines.append(f"  {window:>6}  {client:>6}  {share:<8} {target:<8} {error:>6}%")
    sliding = sliding_shares(text, weights, 100, 1)
    if not T4.search(text):
        lines.append("  the log ends before the run's end, so only the windows it covers count")
        measured = MEASURED.search(text)
        results = [(int(s), int(c), int(n)) for c, n, s in RESULT.findall(text)]
        if measured and results:
            first = int(measured.group(1))
            inside = [r for r in results if r[0] >= first]
            busy = [sum(n for _, c, n in inside if c == client) for client in range(len(weights))]
            end = max(r[0] for r in results)
            lines.append(f"  so far, samples {first} to {end} ({(end - first) / SAMPLES_PER_MS:.1f} ms): "
                         + ", ".join(f"client {c} share {b / sum(busy):.4f} error "
                                     f"{100 * (b / sum(busy) - w / sum(weights)) / (w / sum(weights)):.2f}%"
                                     for c, (b, w) in enumerate(zip(busy, weights))))
    if sliding:
        count, worst, worst_start, first, end = sliding
        lines.append(f"  every 100 ms window in 1 ms steps ({count} windows, samples {first} to "
                     f"{end}): worst share error "
                     + ", ".join(f"client {c} {100 * e:.2f}% (from sample {s})"
                                 for c, (e, s) in enumerate(zip(worst, worst_start))))
    else:
        lines.append("  sliding 100 ms windows: no engine results or no measured span in the log")

    # Result spacing against the cycles each result reports
    listed, inside, short, idle = result_spacing(text)
    notes = NOTE.findall(text)
    reported = int(notes[-1][2]) if notes else None
    lines.append(f"  {listed} engine results listed, {inside} in the measured span, {short} of "
                 f"them closer than their job's cycles, longest idle gap {idle} samples")

    # Capture jobs
    spread = t4_spread(text)
    if spread:
        lines.append("  T4 of {} capture jobs under load: worst {:.3f} ms, mean {:.3f} ms, "
                     "median {:.3f} ms, 90% {:.3f} ms, 99% {:.3f} ms, last closes from sample "
                     "{} to {}".format(*spread))
    jobs, outside, kinds = t4_jobs(text)
    lines.append(f"  capture jobs: {jobs} in all, {outside} finished outside the measured span, "
                 "bursts x hypotheses " + (", ".join(f"{b}x{h}" for b, h in kinds) or "none"))
    checked, offsets = close_grid(text, period)
    if checked:
        spread = [channel for channel, values in offsets.items() if len(values) > 1]
        lines.append(f"  last closes of {checked} jobs of {len(offsets)} restarted channels on "
                     "their grids, offsets in samples: "
                     + ", ".join(f"channel {c} {'/'.join(str(v) for v in values)}"
                                 for c, values in offsets.items())
                     + (f"; channels {' '.join(str(c) for c in spread)} with more than one offset"
                        if spread else "; one offset for each channel"))
    else:
        lines.append("  last closes on the channel's grid: not checked, the log names no restart")
    t4 = T4.search(text)
    lines.append(f"  T4: {t4.group(1)} jobs, worst {t4.group(2)} ms, mean {t4.group(3)} ms"
                 if t4 else "  T4: not reported")

    # Records
    if notes:
        lines.append(f"  records taken by the rings at sample {notes[-1][1]}: "
                     + ", ".join(f"client {c} {n}" for c, n in enumerate(notes[-1][3].split())))
    missed = MISSED.search(text)
    lines.append(f"  missed windows: {missed.group(1)} of the never-restarted channels short, "
                 f"{missed.group(2)} sequence gaps in all rings"
                 if missed else "  missed windows: not reported")
    for client, total, measured, acquiring, low, edge, aborted, unsettled, other in TALLY.findall(text):
        lines.append(f"  client {client}: {total} records, {measured} measured, {acquiring} acquiring, "
                     f"{low} low C/N0, {edge} edge, {aborted} aborted, {unsettled} not settled, "
                     f"{other} other")
    issued = ISSUED.findall(text)
    if issued:
        lines.append("  searches issued: " + ", ".join(f"client {c} {n}" for c, n in issued))
    shortened = [line for line in text.splitlines() if "SHORTENED" in line]
    lines += [f"  {line.strip()}" for line in shortened]

    # Errors and the final count
    errors = [line.strip() for line in text.splitlines() if ERROR.match(line)]
    lines.append(f"  {len(errors)} error lines" + (": " + errors[0] if errors else ""))
    counts = SUMMARY.findall(text)
    if reported is not None and listed < reported:
        lines.append(f"  the log lists {listed} engine results, fewer than the {reported} of its "
                     "last progress line")
    passed = (returncode in (0, None) and counts and counts[-1][1] == "0" and int(counts[-1][0]) > 0
              and not errors and (reported is None or listed >= reported)
              and shares and t4 and missed and sliding and spread and short == 0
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
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the logs already in --out and run nothing")
    parser.add_argument("--console", default="",
                        help="console output of the earlier run, for its speed in report-only mode")
    parser.add_argument("weights", nargs="+")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    plusargs = [f"+LOAD_WINDOWS={args.windows}", f"+LOAD_WINDOW_SAMPLES={args.window_samples}",
                f"+PERIOD={args.period}", "+TEST=load", "+TIMEOUT=4000000000"]
    if not args.report_only:
        print(f"load: {len(args.weights)} weight sets, {args.windows} windows of "
              f"{args.window_samples} samples each ({args.window_samples / 28125.0:.2f} ms)",
              flush=True)
    console = ""
    if args.console:
        console = pathlib.Path(args.console).read_text(encoding="utf-8", errors="replace")

    def one(weights):
        label = weights
        log_path = out / f"load_{weights.replace(':', '_')}.log"
        if args.report_only:
            if not log_path.exists():
                return False, f"weights {label}: no log {log_path}\n  FAIL"
            text = log_path.read_text(encoding="utf-8", errors="replace")
            return summarize(label, text, None, console_rate(console, label), None, args.period)
        if args.binary:
            command = [args.binary, f"+verilator+seed+{args.seed}"]
        else:
            command = shlex.split(args.sim)
            for file_list in FILE_LISTS:
                command += ["-f", file_list]
            command += ["--top", "ctr_tb", "--seed", str(args.seed)]
        command += plusargs + [f"+LOAD_WEIGHTS={weights}"]
        returncode, rate, seconds = run(command, log_path, label)
        text = log_path.read_text(encoding="utf-8", errors="replace")
        return summarize(label, text, returncode, rate, seconds, args.period)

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
