#!/usr/bin/env python3
"""Run the SymbiYosys proofs and covers, and report each one's result."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

FORMAL_DIR = os.path.dirname(os.path.abspath(__file__))

# Job, task and what a pass of it shows
JOBS = [
    ("ctr_dma_ring", "prove", "HEAD within TAIL + size, every record written or counted as dropped, "
     "channel bits follow the queued records"),
    ("ctr_dma_ring", "reach", "the ring assumptions reach full-ring drops and errors"),
    ("ctr_dma", "prove", "writes inside the ring in slot order, at most 4 bursts per ID"),
    ("ctr_dma", "order", "records reach the bus once, in offer order"),
    ("ctr_dma", "reach", "the DMA assumptions reach drops, errors and 4 bursts in flight"),
    ("ctr_correlator", "prove", "tracking first, a wait of one job at most"),
    ("ctr_correlator", "reach", "a tracking job waits behind a verification job"),
    ("ctr_bufpool", "prove", "owner kept per buffer, frees credit the owner"),
    ("ctr_bufpool", "bounded", "quota kept, no buffer granted twice"),
    ("ctr_bufpool", "reach", "refusals, four-buffer grants and full quotas"),
]


def kind_of(job, task):
    """Describe a task from its mode, engine and depth in the .sby file."""
    settings = {}
    with open(os.path.join(FORMAL_DIR, f"{job}.sby"), encoding="utf-8") as handle:
        for line in handle:
            match = re.match(rf"{task}:\s*(mode|depth|abc|smtbmc)\s*(\S*)", line)
            if match:
                settings[match.group(1)] = match.group(2)
    depth = settings.get("depth", "20")
    if settings.get("mode") == "prove":
        if "abc" in settings:
            return "unbounded (PDR)"
        return f"unbounded (k-induction, k={depth})"
    if settings.get("mode") == "bmc":
        return f"bounded, depth {depth}"
    return f"cover, depth {depth}"

DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def run_job(job, task, out):
    folder = os.path.join(out, f"{job}_{task}")
    command = ["sby", "-f", "-d", folder, f"{job}.sby", task]
    start = time.time()
    result = subprocess.run(command, cwd=FORMAL_DIR, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, check=False)
    with open(folder + ".log", "w", encoding="utf-8") as handle:
        handle.write(result.stdout)
    status = "ERROR"
    for line in result.stdout.splitlines():
        match = DONE.search(line)
        if match:
            status = match.group(1)
    failed = [line.split("summary:", 1)[1].strip() for line in result.stdout.splitlines()
              if "summary:" in line and ("failed assertion" in line or "unreached cover" in line)]
    return status, failed, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    jobs = [j for j in JOBS if re.search(args.only, f"{j[0]}_{j[1]}")]
    print(f"formal: {len(jobs)} runs on {args.jobs} jobs", flush=True)

    def one(entry):
        job, task, what = entry
        kind = kind_of(job, task)
        print(f"start {job} {task}", flush=True)
        status, failed, seconds = run_job(job, task, out)
        print(f"{'PASS' if status == 'PASS' else 'FAIL'} {job} {task} {status} {seconds:.0f}s",
              flush=True)
        return job, task, kind, what, status, failed, seconds

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, jobs))

    # Anything but a pass, an undecided proof included, fails the target
    failures = 0
    with open(os.path.join(out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{'job':16} {'task':6} {'result':7} {'kind':29} {'time':>6}  shows\n")
        for job, task, kind, what, status, failed, seconds in results:
            handle.write(f"{job:16} {task:6} {status:7} {kind:29} {seconds:5.0f}s  {what}\n")
            for line in failed:
                handle.write(f"    {line}\n")
            failures += status != "PASS"
        handle.write(f"\n{len(results) - failures} passed, {failures} failed\n")
    with open(os.path.join(out, "report.txt"), encoding="utf-8") as handle:
        print(handle.read(), end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
