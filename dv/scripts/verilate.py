#!/usr/bin/env python3
"""Verilate a testbench and compile it, the largest generated files unoptimized."""

import argparse
import os
import subprocess
import sys
import time


def run_timed(command, log):
    """Run a command into the log; return its exit code, wall seconds and CPU seconds."""
    start = time.time()
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    with subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT) as process:
        # Wait through wait4, because its usage figures include gcc under make
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def generate(command, log=sys.stdout):
    """Run Verilator's command without its build step; return (ok, wall, CPU)."""
    code, wall, cpu = run_timed(command, log)
    log.write(f"verilate: C++ generated in {wall:.0f}s wall, {cpu:.0f}s CPU\n")
    log.flush()
    return code == 0, wall, cpu


def compile_model(obj, top, jobs, opt_fast="-O1", plain_mb=4.0, log=sys.stdout):
    """Compile the generated C++ on jobs processes; return (ok, wall, CPU)."""
    # Compile the largest fast-path files at -O0, because gcc spends minutes on each.
    # They include the plain header, because gcc refuses a header precompiled at -O1.
    plain = [name[:-4] + ".o" for name in sorted(os.listdir(obj))
             if name.endswith(".cpp") and "__Slow" not in name
             and os.path.getsize(os.path.join(obj, name)) > plain_mb * 1e6]
    with open(os.path.join(obj, "plain.mk"), "w", encoding="utf-8") as handle:
        handle.write(f"include V{top}.mk\n")
        for target in plain:
            handle.write(f"{target}: override OPT_FAST := -O0\n")
            handle.write(f"{target}: override VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) "
                         "$(VK_PCH_H)\n")
    log.write(f"verilate: {len(plain)} files over {plain_mb:g} MB compile at -O0: "
              f"{' '.join(plain)}\n")
    log.flush()
    make = ["make", "-C", obj, "-f", "plain.mk", f"-j{jobs}", f"OPT_FAST={opt_fast}"]
    code, wall, cpu = run_timed(make, log)
    log.write(f"verilate: compiled on {jobs} jobs in {wall:.0f}s wall, {cpu:.0f}s CPU\n")
    log.flush()
    return code == 0, wall, cpu


def build(command, obj, top, jobs, opt_fast="-O1", plain_mb=4.0, log=sys.stdout):
    """Generate and compile; True when the binary is made."""
    ok, _, _ = generate(command, log)
    if ok:
        ok, _, _ = compile_model(obj, top, jobs, opt_fast, plain_mb, log)
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--mdir", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--opt-fast", default="-O1")
    parser.add_argument("--plain-mb", type=float, default=4.0,
                        help="fast-path files over this size compile at -O0")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("options", nargs=argparse.REMAINDER,
                        help="Verilator's options after --, without --binary or --build")
    args = parser.parse_args()
    options = [o for o in args.options if o != "--"]
    command = [args.verilator, "--main", "--exe", "--timing", "--top-module", args.top,
               "--Mdir", args.mdir] + options
    os.makedirs(args.mdir, exist_ok=True)
    return 0 if build(command, args.mdir, args.top, args.jobs, args.opt_fast,
                      args.plain_mb) else 1


if __name__ == "__main__":
    sys.exit(main())
