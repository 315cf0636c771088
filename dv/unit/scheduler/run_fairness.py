#!/usr/bin/env python3
"""Engine share and busy fraction under saturation, one simulation per build and weight set."""

import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
FILE_LIST = "dv/unit/scheduler/sched_tb.f"
TOP = "ctr_sched_tb"
BUILD_PARAMS = {
    "default": ["-GCOMBINE_EN=1", "-GCARRIER_PHASE_EN=1"],
    "reduced": ["-GCOMBINE_EN=0", "-GCARRIER_PHASE_EN=0"],
}
SHARE = re.compile(r"saturation: window (\d+) client (\d+) cycles (\d+) share ([\d.]+) "
                   r"target ([\d.]+) error ([\d.]+)%")
BUSY = re.compile(r"saturation: window (\d+) engine busy (\d+) of (\d+) cycles")
TRACKING = re.compile(r"saturation: window (\d+) worst tracking finish (\d+) cycles")


def run(sim, out, build, weights, windows, seed, report_only):
    name = f"{build}_{weights.replace(':', '_')}"
    log = out / f"fairness_{name}.log"
    returncode = None
    if not report_only:
        command = shlex.split(sim) + ["-f", FILE_LIST, "--top", TOP, "--seed", str(seed)]
        command += BUILD_PARAMS[build]
        command += ["+TEST=fairness", f"+WEIGHTS={weights}", f"+WINDOWS={windows}"]
        print(f"fairness: build {build}, weights {weights}, {windows} windows, log {log}",
              flush=True)
        with open(log, "w") as handle:
            returncode = subprocess.run(command, cwd=ROOT, stdout=handle,
                                        stderr=subprocess.STDOUT, check=False).returncode
    text = log.read_text() if log.exists() else ""
    passed = returncode in (0, None) and "ctr_sched_tb: PASS" in text
    shares = [m.groups() for m in SHARE.finditer(text)]
    busy = {int(m.group(1)): int(m.group(2)) / int(m.group(3)) for m in BUSY.finditer(text)}
    finishes = {int(m.group(1)): int(m.group(2)) for m in TRACKING.finditer(text)}
    print(f"fairness: build {build}, weights {weights} {'PASS' if passed else 'FAIL'}",
          flush=True)
    return build, weights, passed, shares, busy, finishes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="", help="simulator command")
    parser.add_argument("--out", required=True, help="folder for logs and the summary")
    parser.add_argument("--windows", type=int, default=2, help="100 ms windows per weight set")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="simulations run at once")
    parser.add_argument("--builds", nargs="+", default=list(BUILD_PARAMS),
                        choices=list(BUILD_PARAMS))
    parser.add_argument("--by-weights", action="store_true",
                        help="run both builds of a weight set before the next weight set")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the logs already in --out and run nothing")
    parser.add_argument("weights", nargs="+", help="weight sets such as 1:2:3:4")
    args = parser.parse_args()
    if not args.sim and not args.report_only:
        parser.error("--sim is needed unless --report-only is given")

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if args.by_weights:
        runs = [(build, weights) for weights in args.weights for build in args.builds]
    else:
        runs = [(build, weights) for build in args.builds for weights in args.weights]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda r: run(args.sim, out, r[0], r[1], args.windows, args.seed, args.report_only),
            runs))

    lines = ["build    weights    window  client  share    target   error    engine busy  "
             "worst tracking finish"]
    failed = False
    for build, weights, passed, shares, busy, finishes in results:
        if not passed or len(shares) != 4 * args.windows or len(busy) != args.windows:
            failed = True
        for window, client, _cycles, share, target, error in shares:
            fraction = busy.get(int(window))
            busy_text = f"{100.0 * fraction:.2f}%" if fraction is not None else "missing"
            finish = finishes.get(int(window), -1)
            lines.append(f"{build:<8} {weights:<10} {window:>6}  {client:>6}  {share:<8} "
                         f"{target:<8} {error:>6}%  {busy_text:>11}  {finish:>8}")
        lowest = min(busy.values()) if busy else None
        lowest_text = f"{100.0 * lowest:.2f}%" if lowest is not None else "missing"
        worst = max((abs(float(error)) for *_, error in shares), default=None)
        worst_text = f"{worst:.2f}%" if worst is not None else "missing"
        latest = max(finishes.values(), default=None)
        lines.append(f"{build:<8} {weights:<10} {'PASS' if passed else 'FAIL'}, "
                     f"{len(shares) // 4} of {args.windows} windows, worst share error "
                     f"{worst_text}, lowest engine busy fraction {lowest_text}, worst tracking "
                     f"finish " + (f"{latest} cycles" if latest is not None else "missing"))
    summary = "\n".join(lines)
    (out / "fairness.txt").write_text(summary + "\n")
    print(summary)
    print("fairness: FAIL" if failed else "fairness: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
