#!/usr/bin/env python3
"""Prove surviving faults equivalent to the design, with eqy or a Yosys equivalence script."""

import argparse
import glob
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))
import run_mutants  # noqa: E402


def prepare(row, work):
    """Copy rtl/ as the gold design and again, with the fault applied, as the gate design."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "gold"))
    shutil.copytree("rtl", os.path.join(work, "gate"))
    return run_mutants.apply_fault(row, os.path.join(work, "gate",
                                                     os.path.relpath(row["file"], "rtl")))


def prove(script, row, out, jobs, timeout):
    work = os.path.abspath(os.path.join(out, row["id"]))
    if not prepare(row, work):
        return False, "statement no longer found once in the file"
    command = ["eqy", "-f", "-j", str(jobs), "-d", "proof", script]
    if script.endswith(".ys"):
        command = ["yosys", "-q", "-l", "yosys.log", "-s", script]
    try:
        result = subprocess.run(command, cwd=work, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=timeout,
                                check=False)
    except FileNotFoundError:
        return False, f"{command[0]} not found"
    except subprocess.TimeoutExpired:
        return False, f"no answer within {timeout} s"
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as log:
        log.write(result.stdout)
    if result.returncode == 0 and ("DONE (PASS" in result.stdout or script.endswith(".ys")):
        return True, "proved equivalent"
    return False, f"{command[0]} exit {result.returncode}, log {work}/eqy.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="fault ids, every script in this folder if none")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/eqy")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    paths = glob.glob(os.path.join(HERE, "*.eqy")) + glob.glob(os.path.join(HERE, "*.ys"))
    scripts = {os.path.splitext(os.path.basename(path))[0]: os.path.abspath(path) for path in paths}
    rows = {row["id"]: row for row in run_mutants.read_table(args.table)}
    claimed = [i for i, row in rows.items() if row.get("verdict", "").startswith("equivalent")]
    ids = args.ids or sorted(set(scripts) | set(claimed))

    # Run the proofs side by side, one partition job each
    known = [fault for fault in ids if fault in scripts and fault in rows]
    for fault in ids:
        if fault not in known:
            print(f"eqy: {fault} has no script or no table row", flush=True)

    def one(fault):
        row = rows[fault]
        print(f"eqy: {fault} {row['file']}:{row['line']} running", flush=True)
        start = time.time()
        ok, detail = prove(scripts[fault], row, args.out, 1, args.timeout)
        seconds = time.time() - start
        print(f"eqy: {fault} {'PASS' if ok else 'FAIL'} {detail} {seconds:.0f}s", flush=True)
        return ok

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(one, known))
    passed = sum(results)
    failed = len(ids) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
