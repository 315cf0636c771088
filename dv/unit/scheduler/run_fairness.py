#!/usr/bin/env python3
"""Engine share under saturation, one simulation per weight set."""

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
SHARE = re.compile(r"saturation: window (\d+) client (\d+) cycles (\d+) share ([\d.]+) "
                   r"target ([\d.]+) error ([\d.]+)%")
TRACKING = re.compile(r"saturation: window (\d+) worst tracking finish (\d+) cycles")


def run(sim, out, weights, windows, seed):
    name = weights.replace(":", "_")
    log = out / f"fairness_{name}.log"
    command = shlex.split(sim) + ["-f", FILE_LIST, "--top", TOP, "--seed", str(seed),
                                  "+TEST=fairness", f"+WEIGHTS={weights}",
                                  f"+WINDOWS={windows}"]
    print(f"fairness: weights {weights}, {windows} windows, log {log}", flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    text = log.read_text()
    passed = result.returncode == 0 and "ctr_sched_tb: PASS" in text
    shares = [m.groups() for m in SHARE.finditer(text)]
    finishes = [int(m.group(2)) for m in TRACKING.finditer(text)]
    return weights, passed, shares, finishes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--out", required=True, help="folder for logs and the summary")
    parser.add_argument("--windows", type=int, default=2, help="100 ms windows per weight set")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("weights", nargs="+", help="weight sets such as 1:2:3:4")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(args.weights)) as pool:
        results = list(pool.map(lambda w: run(args.sim, out, w, args.windows, args.seed),
                                args.weights))

    lines = ["weights    window  client  share    target   error    worst tracking finish"]
    failed = False
    for weights, passed, shares, finishes in results:
        if not passed or len(shares) != 4 * args.windows:
            failed = True
        for window, client, _cycles, share, target, error in shares:
            finish = finishes[int(window)] if int(window) < len(finishes) else -1
            lines.append(f"{weights:<10} {window:>6}  {client:>6}  {share:<8} {target:<8} "
                         f"{error:>6}%  {finish:>8}")
        lines.append(f"{weights:<10} {'PASS' if passed else 'FAIL'}")
    summary = "\n".join(lines)
    (out / "fairness.txt").write_text(summary + "\n")
    print(summary)
    print("fairness: FAIL" if failed else "fairness: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
