#!/usr/bin/env python3
"""Run the simulation tests listed in a test list, in parallel."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

BUILD_PARAMS = {
    "default": ["-GCOMBINE_EN=1", "-GCARRIER_PHASE_EN=1"],
    "reduced": ["-GCOMBINE_EN=0", "-GCARRIER_PHASE_EN=0"],
    "plain": [],
}

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            if len(fields) < 5:
                sys.exit(f"{path}:{number}: needs name, builds, seed, top, file lists")
            name, builds, seed, top, lists = fields[:5]
            extra = fields[5:]
            prep = [x[5:] for x in extra if x.startswith("prep=")]
            timeout = [int(x[8:]) for x in extra if x.startswith("timeout=")]
            random_state = [x[7:] for x in extra if x.startswith("random=")]
            args = [x for x in extra if not x.startswith(("prep=", "timeout=", "random="))]
            for build in builds.split(","):
                if build not in BUILD_PARAMS:
                    sys.exit(f"{path}:{number}: unknown build {build}")
                tests.append({
                    "name": f"{name}.{build}",
                    "build": build,
                    "seed": seed,
                    "top": top,
                    "lists": lists.split(","),
                    "prep": prep,
                    "args": args,
                    "timeout": timeout[0] if timeout else 900,
                    "random": random_state[0] if random_state else "",
                })
    return tests


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


RANDOM_STATE = ""


def run_one(test, sim, out_root, cwd=None):
    out = os.path.join(out_root, test["name"])
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, "sim.log")
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        for step in test["prep"]:
            command = step.replace("{out}", out)
            log.write(f"$ {command}\n")
            log.flush()
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=test["timeout"], check=False, cwd=cwd)
            if result.returncode != 0:
                return test, False, f"preparation failed ({result.returncode})", time.time() - start
        command = shlex.split(sim)
        for file_list in test["lists"]:
            command += ["-f", file_list]
        command += ["--top", test["top"], "--seed", test["seed"]]
        command += BUILD_PARAMS[test["build"]]
        if test["random"]:
            if not RANDOM_STATE:
                return test, False, "no random-state option given", time.time() - start
            seed, _, module = test["random"].partition(":")
            command += shlex.split(RANDOM_STATE.format(seed=seed, module=module or "ctr_top"))
        command += [arg.replace("{out}", out) for arg in test["args"]]
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    timeout=test["timeout"], check=False, text=True, cwd=cwd)
        except subprocess.TimeoutExpired:
            log.write("wall-clock time-out\n")
            return test, False, "wall-clock time-out", time.time() - start
        log.write(result.stdout)
    passed_count = failed_count = None
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            passed_count, failed_count = int(match.group(1)), int(match.group(2))
    if result.returncode != 0:
        return test, False, f"simulator exit {result.returncode}", time.time() - start
    if passed_count is None:
        return test, False, "no summary line", time.time() - start
    if failed_count or not passed_count:
        return test, False, f"{passed_count} passed, {failed_count} failed", time.time() - start
    return test, True, f"{passed_count} checks passed", time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--only", default="")
    parser.add_argument("--random-state", default="",
                        help="simulator options for a random initial state, {seed} replaced")
    args = parser.parse_args()
    global RANDOM_STATE  # pylint: disable=global-statement
    RANDOM_STATE = args.random_state

    tests = []
    for path in args.lists:
        tests += read_list(path)
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    known = read_known(args.known)
    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)

    passed = failed = known_failed = 0
    unexpected = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.sim, args.out) for t in tests]
        for future in futures:
            test, ok, detail, seconds = future.result()
            name = test["name"]
            if ok:
                passed += 1
                note = " (listed as known failure, now passes)" if name in known else ""
                print(f"PASS {name} {detail} {seconds:.0f}s{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name} {detail} {seconds:.0f}s: {known[name]}", flush=True)
            else:
                failed += 1
                unexpected.append(name)
                print(f"FAIL {name} {detail} {seconds:.0f}s, log {args.out}/{name}/sim.log",
                      flush=True)
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
