#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the test lists."""

import argparse
import contextlib
import hashlib
import heapq
import itertools
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
import threading
from concurrent.futures import ThreadPoolExecutor

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from run_tests import (  # noqa: E402 pylint: disable=wrong-import-position
    BUILD_PARAMS, SUMMARY, describe_error, free_space, guarded, read_durations, select)
import verilate  # noqa: E402 pylint: disable=wrong-import-position

COMPILE_PREFIXES = ("+incdir+", "+define+", "-G", "-D")
ERROR_LINE = re.compile(r"%Error|Assertion failed")
BUILD_KEPT = ("sim", "build.log", "command.txt")
RUN_KEPT = ("sim.log", "prep.log", "coverage.dat")
CPU_LINE = re.compile(r"Verilator: cpu ([0-9.]+) s on")


def log(message):
    print(message, flush=True)


class Slots:
    """Cores shared by builds and runs, given to the most urgent waiting task first."""

    def __init__(self, count):
        self.free = count
        self.cond = threading.Condition()
        self.waiting = []
        self.order = itertools.count()

    @contextlib.contextmanager
    def hold(self, want, priority):
        """Hold up to want cores, and at least one, while the body runs."""
        entry = (-priority, next(self.order))
        with self.cond:
            heapq.heappush(self.waiting, entry)
            while self.waiting[0] != entry or self.free < 1:
                self.cond.wait()
            heapq.heappop(self.waiting)
            granted = min(want, self.free)
            self.free -= granted
            self.cond.notify_all()
        try:
            yield granted
        finally:
            with self.cond:
                self.free += granted
                self.cond.notify_all()


def expand_list(path, seen=None):
    """Return the source files named by a file list, nested lists included."""
    seen = seen if seen is not None else set()
    files = []
    if path in seen:
        return files
    seen.add(path)
    with open(path, encoding="utf-8") as handle:
        tokens = shlex.split(handle.read(), comments=True)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f" and index + 1 < len(tokens):
            files += expand_list(tokens[index + 1], seen)
            index += 1
        elif not token.startswith(("+", "-")):
            files.append(os.path.normpath(token))
        index += 1
    return files


def unit_of(test):
    """Name the unit by the folder of the test's first file list."""
    folder = os.path.dirname(test["lists"][0])
    parts = folder.split(os.sep)
    if len(parts) >= 3 and parts[:2] == ["dv", "unit"]:
        return parts[2]
    return "top" if parts[:2] == ["dv", "tb"] or test["top"] == "ctr_tb" else folder


def split_args(test, out):
    """Separate build options from run-time plusargs."""
    build, run = [], []
    for arg in test["args"]:
        arg = arg.replace("{out}", out)
        (build if arg.startswith(COMPILE_PREFIXES) else run).append(arg)
    return build, run


# Build

def build_command(args, test, build_args, obj):
    command = [args.verilator, "--main", "--exe", "--timing", "--assert",
               "--coverage-line", "--coverage-user", "-Wno-fatal",
               "--top-module", test["top"], "--Mdir", obj, "-o", "sim"]
    command += BUILD_PARAMS[test["build"]]
    for file_list in test["lists"]:
        command += ["-f", file_list]
    command += build_args
    return command


def sources_of(command):
    """Source files a build reads, for the up-to-date check."""
    files = []
    for index, token in enumerate(command):
        if token == "-f" and index + 1 < len(command):
            files += expand_list(command[index + 1]) + [command[index + 1]]
        elif token.endswith((".sv", ".svh", ".v", ".vlt")):
            files.append(token)
    for token in command:
        if token.startswith("+incdir+"):
            folder = token[len("+incdir+"):]
            if os.path.isdir(folder):
                files += [os.path.join(folder, name) for name in os.listdir(folder)
                          if name.endswith((".sv", ".svh"))]
    return files


def build_one(args, key, test, build_args, slots, priority):
    """Generate and compile one testbench; return (ok, binary, figures, reused)."""
    obj = os.path.join(args.out, "obj", key)
    os.makedirs(obj, exist_ok=True)
    command = build_command(args, test, build_args, obj)
    binary = os.path.join(obj, "sim")
    stamp = os.path.join(obj, "command.txt")

    # Reuse a binary built by the same command from sources that have not changed since
    if os.path.exists(binary) and os.path.exists(stamp):
        with open(stamp, encoding="utf-8") as handle:
            same = handle.read() == shlex.join(command)
        built = os.path.getmtime(binary)
        if same and all(os.path.getmtime(f) < built for f in sources_of(command)
                        if os.path.exists(f)):
            return True, binary, {}, True

    if os.path.exists(stamp):
        os.remove(stamp)
    figures = {}
    with open(os.path.join(obj, "build.log"), "w", encoding="utf-8") as handle:
        # Generate on one core, then compile on as many as are free, up to the build jobs
        with slots.hold(1, priority):
            ok, figures["generate"], figures["generate_cpu"] = verilate.generate(command, handle)
        if ok:
            with slots.hold(1, priority):
                library_wall, library_cpu = runtime_library(args, obj, test["top"], handle)
            # Compile at -O1, because gcc at Verilator's default -Os spent over ten minutes on
            # single files of this design's generated C++ where -O1 took seconds
            with slots.hold(args.build_jobs, priority) as granted:
                figures["jobs"] = granted
                ok, figures["compile"], figures["compile_cpu"] = verilate.compile_model(
                    obj, test["top"], granted, args.opt_fast, args.plain_mb, handle)
            figures["compile"] += library_wall
            figures["compile_cpu"] += library_cpu
    ok = ok and os.path.exists(binary)
    if ok:
        with open(stamp, "w", encoding="utf-8") as handle:
            handle.write(shlex.join(command))
        if not args.keep_objects:
            prune(obj, BUILD_KEPT)
    return ok, binary, figures, False


RUNTIME_LOCK = threading.Lock()
RUNTIME_BUSY = {}


def runtime_library(args, obj, top, log_handle):
    """Put the Verilator run-time library objects into a build folder before its compile.

    Every testbench compiles the same run-time library (about 22 CPU seconds),
    so the first build compiles it into a store named by a hash of its compile
    commands, the compiler's version and the library's sources, and the others
    copy it from there. Return the wall and CPU seconds spent here."""
    makefile = f"V{top}.mk"

    def ask(*targets):
        result = subprocess.run(["make", "-C", obj, "-f", makefile, "--no-print-directory",
                                 *targets], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, check=False)
        return result.stdout if result.returncode == 0 else None

    listing = ask("-s", "debug-make")
    names = []
    for line in (listing or "").splitlines():
        if line.startswith(("VM_GLOBAL_FAST:", "VM_GLOBAL_SLOW:")):
            names += [name + ".o" for name in line.split(":", 1)[1].split()]
    for name in names:
        if os.path.exists(os.path.join(obj, name)):
            os.remove(os.path.join(obj, name))
    commands = ask("-n", *names) if names else None
    compiler = subprocess.run(["c++", "--version"], stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, check=False).stdout
    if not commands or not compiler:
        log_handle.write("runtime: library objects not listed, compiled with the model\n")
        return 0.0, 0.0
    sources = re.findall(r"\S+\.cpp", commands)
    stamp = commands + compiler + "".join(
        f"{path} {os.path.getmtime(path)} {os.path.getsize(path)}\n" for path in sources
        if os.path.exists(path))
    store = os.path.join(args.out, "runtime", hashlib.sha1(stamp.encode()).hexdigest()[:16])

    # Compile once per store; builds that need it meanwhile wait here
    with RUNTIME_LOCK:
        busy = RUNTIME_BUSY.setdefault(store, threading.Lock())
    with busy:
        if not all(os.path.exists(os.path.join(store, name)) for name in names):
            code, wall, cpu = verilate.run_timed(
                ["make", "-C", obj, "-f", makefile, "--no-print-directory", *names], log_handle)
            if code != 0:
                log_handle.write("runtime: library objects failed, compiled with the model\n")
                return wall, cpu
            part = f"{store}.part"
            shutil.rmtree(part, ignore_errors=True)
            os.makedirs(part)
            for name in names:
                shutil.copyfile(os.path.join(obj, name), os.path.join(part, name))
            shutil.rmtree(store, ignore_errors=True)
            os.rename(part, store)
            log_handle.write(f"runtime: {' '.join(names)} compiled in {wall:.0f}s "
                             f"({cpu:.0f}s CPU), kept in {store}\n")
            return wall, cpu

    # Date the copies after the generated makefile, on which make has them depend
    now = time.time()
    for name in names:
        shutil.copyfile(os.path.join(store, name), os.path.join(obj, name))
        os.utime(os.path.join(obj, name), (now, now))
    log_handle.write(f"runtime: {' '.join(names)} copied from {store}\n")
    log_handle.flush()
    return 0.0, 0.0


def prune(folder, kept):
    """Delete all but the kept files of a folder; return the megabytes freed."""
    freed = 0
    for entry in os.scandir(folder):
        if entry.name in kept:
            continue
        if entry.is_dir(follow_symlinks=False):
            for root, _, names in os.walk(entry.path):
                freed += sum(os.path.getsize(os.path.join(root, name)) for name in names)
            shutil.rmtree(entry.path)
        else:
            freed += entry.stat(follow_symlinks=False).st_size
            os.remove(entry.path)
    return freed / 1e6


# Run

def prepare(test, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "prep.log"), "w", encoding="utf-8") as handle:
        for step in test["prep"]:
            command = step.replace("{out}", out)
            handle.write(f"$ {command}\n")
            handle.flush()
            try:
                result = subprocess.run(command, shell=True, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=test["timeout"],
                                        check=False)
            except subprocess.TimeoutExpired:
                handle.write("wall-clock time-out\n")
                return False
            if result.returncode != 0:
                return False
    return True


def run_one(test, binary, out, run_args):
    data = os.path.join(out, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+error+limit+1000000",
               f"+verilator+coverage+file+{data}"]
    if test["random"]:
        seed, _, _ = test["random"].partition(":")
        # Randomize the whole model, because the initial state cannot be given per module
        command[1] = f"+verilator+seed+{seed}"
        command.append("+verilator+rand+reset+2")
    command += run_args
    start = time.time()
    with open(os.path.join(out, "sim.log"), "w", encoding="utf-8") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=test["timeout"], check=False)
        except subprocess.TimeoutExpired:
            handle.write("wall-clock time-out\n")
            return False, "wall-clock time-out", time.time() - start
        handle.write(result.stdout)
    seconds = time.time() - start
    passed = failed = None
    errors = 0
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            passed, failed = int(match.group(1)), int(match.group(2))
        if ERROR_LINE.search(line):
            errors += 1
    if not os.path.exists(data):
        return False, f"no coverage data (exit {result.returncode})", seconds
    if result.returncode != 0:
        return False, f"simulator exit {result.returncode}", seconds
    if passed is None:
        return False, "no summary line", seconds
    if failed or not passed or errors:
        return False, f"{passed} passed, {failed} failed, {errors} error lines", seconds
    cpu = CPU_LINE.search(result.stdout)
    return True, f"{passed} checks passed" + (f", {cpu.group(1)} s CPU" if cpu else ""), seconds


# Coverage data

def merge(args, files, target):
    command = [args.verilator_coverage, "--write", target + ".dat", "--write-info",
               target + ".info"] + files
    for written in (target + ".dat", target + ".info"):
        if os.path.exists(written):
            os.remove(written)
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, check=False)
    except OSError as error:
        sys.exit(f"coverage merge could not run: {describe_error(error, target)}")
    if result.returncode != 0:
        sys.exit(f"coverage merge failed, {free_space(target)}: {result.stdout}")
    for written in (target + ".dat", target + ".info"):
        if not os.path.exists(written):
            sys.exit(f"coverage merge wrote no {written}")


LCOV_RECORDS = ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRF:", "BRH:")


def read_info(path):
    """Line and branch hit counts per source file from an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            try:
                if text.startswith("SF:"):
                    current = os.path.normpath(text[3:])
                elif text.startswith("DA:"):
                    line, count = text[3:].split(",")[:2]
                    lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
                elif text.startswith("BRDA:"):
                    line, block, branch, count = text[5:].split(",")
                    key = (int(line), block, branch)
                    hits = 0 if count == "-" else int(count)
                    branches[current][key] = branches[current].get(key, 0) + hits
                elif not text or text == "end_of_record" or text.startswith(LCOV_RECORDS):
                    continue
                else:
                    raise ValueError("unknown record")
                if current is None:
                    raise ValueError("record before the first source file")
            except ValueError as error:
                sys.exit(f"{path}:{number}: cannot read {text!r} ({error})")
    return lines, branches


def read_points(path):
    """Hit counts of user cover points by hierarchical name."""
    points = defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("# ") and number == 1:
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            if not text.startswith("C '") or not count.isdigit():
                sys.exit(f"{path}:{number}: cannot read the coverage point {text[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            name = fields.get("h") or fields.get("o", "")
            points[name] += int(count)
    return points


def find_lines(path, spec):
    """Resolve FIRST[-LAST] or /TEXT/+COUNT to a line range of a file."""
    if spec.startswith("/"):
        text, _, count = spec[1:].rpartition("/")
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                if text in line:
                    return number, number + int(count.lstrip("+") or 0)
        sys.exit(f"exclusion text {text!r} not found in {path}")
    first, _, last = spec.partition("-")
    return int(first), int(last or first)


def read_exclusions(path):
    """Excluded line ranges per file: FILE LINES KIND reason."""
    exclusions = defaultdict(list)
    if not path:
        return exclusions
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = shlex.split(text)
            fields = fields[:3] + [" ".join(fields[3:])]
            if len(fields) < 4 or fields[2] not in ("line", "branch", "both") or not fields[3]:
                sys.exit(f"{path}:{number}: needs file, lines, line|branch|both and a reason")
            first, last = find_lines(fields[0], fields[1])
            exclusions[os.path.normpath(fields[0])].append((first, last, fields[2]))
    return exclusions


def excluded(ranges, line, kind):
    return any(first <= line <= last and what in (kind, "both") for first, last, what in ranges)


def file_figures(lines, branches, exclusions, path):
    ranges = exclusions.get(path, [])
    line_hits = [count for line, count in lines.get(path, {}).items()
                 if not excluded(ranges, line, "line")]
    branch_hits = [count for key, count in branches.get(path, {}).items()
                   if not excluded(ranges, key[0], "branch")]
    skipped = (len(lines.get(path, {})) - len(line_hits),
               len(branches.get(path, {})) - len(branch_hits))
    return ((sum(1 for c in line_hits if c), len(line_hits)),
            (sum(1 for c in branch_hits if c), len(branch_hits)), skipped)


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else 100.0


def read_cover_points(path):
    """Cover points of the test plan: NAME PATTERN description."""
    points = []
    if not path:
        return points
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: needs name, pattern and description")
            points.append((fields[0], re.compile(fields[1]), fields[2]))
    return points


# Report

def read_known_misses(path):
    known = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                text = line.strip()
                if text and not text.startswith("#"):
                    name, _, reason = text.partition(" ")
                    if not reason.strip():
                        sys.exit(f"{path}: {name} needs a reason")
                    known[name] = reason.strip()
    return known


def missed_points(lines, branches, exclusions, path):
    """Line numbers of the missed lines and of the lines holding missed branches."""
    ranges = exclusions.get(path, [])
    missed_lines = sorted(line for line, count in lines.get(path, {}).items()
                          if not count and not excluded(ranges, line, "line"))
    missed_branches = defaultdict(int)
    for (line, _block, _branch), count in branches.get(path, {}).items():
        if not count and not excluded(ranges, line, "branch"):
            missed_branches[line] += 1
    return missed_lines, dict(missed_branches)


def report_known_lines(handle, paths, lines, branches, exclusions, known):
    """List every missed line and branch of the files below the floor, with its listed reason."""
    handle.write("\nMissed lines and branches of the known files below the floor\n")
    unexplained = 0
    for path in sorted(paths):
        missed_lines, missed_branches = missed_points(lines, branches, exclusions, path)
        for line in sorted(set(missed_lines) | set(missed_branches)):
            what = []
            if line in missed_lines:
                what.append("line")
            if line in missed_branches:
                what.append(f"{missed_branches[line]} branch" + ("es" if missed_branches[line] > 1 else ""))
            reason = known.get(f"{path}:{line}")
            if reason is None:
                unexplained += 1
            handle.write(f"{path}:{line:<5} {', '.join(what):22} "
                         f"{reason if reason is not None else 'NO REASON LISTED'}\n")
    return unexplained


def report_files(handle, title, paths, lines, branches, exclusions, target, compiled,
                 known=None, check_total=False, below_known=None):
    handle.write(f"\n{title}\n")
    handle.write(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}  excl  result\n")
    misses = 0
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for path in sorted(paths):
        line_pair, branch_pair, skipped = file_figures(lines, branches, exclusions, path)
        if path not in compiled:
            result = "NOT RUN"
            misses += 1
        elif path not in lines and path not in branches:
            result = "no points"
        elif percent(line_pair) < target or percent(branch_pair) < target:
            if known is not None and path in known:
                result = "BELOW, known"
                if below_known is not None:
                    below_known.append(path)
            else:
                result = "BELOW"
                misses += 1
        else:
            result = "ok"
        line_sum = [line_sum[0] + line_pair[0], line_sum[1] + line_pair[1]]
        branch_sum = [branch_sum[0] + branch_pair[0], branch_sum[1] + branch_pair[1]]
        handle.write(f"{path:34} {line_pair[0]:>6}/{line_pair[1]:<6} {percent(line_pair):6.1f} "
                     f"{branch_pair[0]:>6}/{branch_pair[1]:<6} {percent(branch_pair):6.1f}  "
                     f"{skipped[0] + skipped[1]:>4}  {result}\n")
    total_low = check_total and (percent(line_sum) < target or percent(branch_sum) < target)
    handle.write(f"{'total':34} {line_sum[0]:>6}/{line_sum[1]:<6} {percent(line_sum):6.1f} "
                 f"{branch_sum[0]:>6}/{branch_sum[1]:<6} {percent(branch_sum):6.1f}"
                 f"{'  BELOW' if total_low else ''}\n")
    return misses + (1 if total_low else 0)


def estimates(args, builds):
    """Expected seconds of each build and test, from this runner's record or the simulator's."""
    recorded = read_durations(args.record_file)
    fallback = read_durations(args.durations)
    for entry in builds.values():
        top = entry["test"]["top"] == "ctr_tb"
        entry["estimate"] = recorded.get("build:" + entry["key"], 1800 if top else 120)
        for test, _, _ in entry["tests"]:
            test["estimate"] = recorded.get(test["name"], fallback.get(test["name"], 60))
        # Start the builds whose longest chain of build and run ends last
        entry["priority"] = entry["estimate"] + max(t["estimate"] for t, _, _ in entry["tests"])


def save_results(path, results):
    """Write the outcomes over those of earlier passes into the same folder; return them all."""
    merged = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            merged = {name: tuple(value) for name, value in json.load(handle).items()}
    merged.update(results)
    with open(path + ".new", "w", encoding="utf-8") as handle:
        json.dump(merged, handle, indent=1)
    os.replace(path + ".new", path)
    return merged


def run_all(args, builds):
    """Build every testbench once and run its tests, the longest chains first."""
    estimates(args, builds)
    slots = Slots(args.jobs)
    results = {}
    figures = {}
    lock = threading.Lock()
    wall_start = time.time()
    log(f"coverage: {sum(len(e['tests']) for e in builds.values())} tests in {len(builds)} "
        f"builds on {args.jobs} jobs, builds with the longest chains first")

    def run_test(entry, test, out, run_args, binary):
        with slots.hold(1, -test["estimate"] if args.shortest_first else test["estimate"]):
            try:
                if not entry["prepared"].get(test["name"], True) or (
                        test["name"] not in entry["prepared"] and not prepare(test, out)):
                    passed, detail, seconds = False, f"preparation failed, log {out}/prep.log", 0.0
                else:
                    passed, detail, seconds = run_one(test, binary, out, run_args)
            except OSError as error:
                passed, detail, seconds = False, describe_error(error, out), 0.0
        # Keep the logs and coverage data of a passed run, and all of a failed one
        if passed and not args.keep_objects:
            prune(out, RUN_KEPT)
        log(f"{'PASS' if passed else 'FAIL'} {test['name']} {detail} {seconds:.0f}s")
        with lock:
            results[test["name"]] = (passed, detail)
            figures[test["name"]] = seconds
            # Keep each outcome at once, so that a pass stopped part way still reports it
            if not args.build_only:
                save_results(os.path.join(args.out, "results.json"), {test["name"]: (passed, detail)})

    def build_and_run(entry, pool):
        # Prepare first the tests whose generated files are compiled in
        entry["prepared"] = {}
        for test, out, _ in entry["tests"]:
            if any(out in arg for arg in entry["args"]):
                entry["prepared"][test["name"]] = prepare(test, out)
        ok, binary, built, reused = build_one(args, entry["key"], entry["test"], entry["args"],
                                              slots, entry["priority"])
        if reused:
            log(f"REUSED {entry['key']}, {len(entry['tests'])} tests")
        else:
            log(f"{'BUILT' if ok else 'BUILD FAILED'} {entry['key']} generated in "
                f"{built.get('generate', 0):.0f}s ({built.get('generate_cpu', 0):.0f}s CPU), "
                f"compiled on {built.get('jobs', 0)} jobs in {built.get('compile', 0):.0f}s "
                f"({built.get('compile_cpu', 0):.0f}s CPU), {len(entry['tests'])} tests"
                + ("" if ok else f", log {args.out}/obj/{entry['key']}/build.log, "
                   f"{free_space(args.out)}"))
            with lock:
                figures["build:" + entry["key"]] = built.get("generate", 0) + built.get("compile", 0)
        runs = []
        for test, out, run_args in entry["tests"]:
            if ok and args.build_only:
                with lock:
                    results[test["name"]] = (None, "built, not run")
            elif ok:
                runs.append(pool.submit(run_test, entry, test, out, run_args, binary))
            else:
                with lock:
                    results[test["name"]] = (False, "build failed, log "
                                             f"{args.out}/obj/{entry['key']}/build.log")
        return runs

    # Every build and run waits for cores in its own thread
    workers = len(builds) + sum(len(e["tests"]) for e in builds.values())
    with ThreadPoolExecutor(max_workers=workers) as pool:
        build_futures = [pool.submit(build_and_run, entry, pool) for entry in builds.values()]
        for future in build_futures:
            for run in future.result():
                run.result()
    wall = time.time() - wall_start
    log(f"coverage: builds and simulations took {wall:.0f}s of wall time on {args.jobs} jobs")

    # Keep the seconds of this run, to order the next
    if args.record:
        recorded = read_durations(args.record_file)
        recorded.update({name: round(seconds) for name, seconds in figures.items()
                         if seconds > 0})
        with open(args.record_file, "w", encoding="utf-8") as handle:
            handle.write("# Generated by dv/coverage/run_coverage.py --record\n")
            handle.write("# Seconds of each coverage build and run, to start the longest "
                         "chains first\n")
            for name, seconds in sorted(recorded.items(), key=lambda item: -item[1]):
                handle.write(f"{name} {seconds:.0f}\n")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="*", default=["dv/tests/unit.txt"])
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="most compile jobs of one build, all jobs when 0")
    parser.add_argument("--opt-fast", default="-O1",
                        help="C++ optimization of the model's fast code")
    parser.add_argument("--plain-mb", type=float, default=4.0,
                        help="fast-path files over this size compile at -O0")
    parser.add_argument("--only", default="")
    parser.add_argument("--durations", default="dv/tests/durations.txt",
                        help="the simulator's seconds per test, for tests not yet recorded here")
    parser.add_argument("--record-file", default="dv/coverage/durations.txt",
                        help="seconds per coverage build and run, to start the longest first")
    parser.add_argument("--record", action="store_true",
                        help="keep this run's seconds in the record file")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--rtl-list", default="rtl/ctr.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--known-misses", default="dv/coverage/known_misses.txt",
                        help="files below the floor and cover points not hit, each listed "
                             "with its reason; reported but not failing the run")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--build-only", action="store_true",
                        help="build every testbench of the selection and run nothing, so "
                             "that a later run finds them up to date")
    parser.add_argument("--shortest-first", action="store_true",
                        help="run the shortest tests first, after the builds, so that a run "
                             "cut short still holds the most tests")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the coverage data of an earlier run")
    parser.add_argument("--keep-objects", action="store_true",
                        help="keep the compiled objects and generated C++ of each build, and "
                             "every file of a passed run, instead of the executable, the logs "
                             "and the coverage data alone")
    args = parser.parse_args()
    args.build_jobs = args.build_jobs or args.jobs

    # Take a list whole, as PATH:set=NAME its tests of that set, or as PATH:PATTERN its tests
    # whose names match
    tests = []
    for spec in args.lists:
        tests += select(spec)
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    if not tests:
        sys.exit("no tests selected")
    os.makedirs(args.out, exist_ok=True)

    # Name each build by what is compiled into it
    builds = {}
    for test in tests:
        out = os.path.abspath(os.path.join(args.out, "run", test["name"]))
        build_args, run_args = split_args(test, out)
        key_text = "|".join([test["top"], test["build"], *test["lists"], *build_args])
        key = builds.setdefault(key_text, {"key": f"{test['name']}", "test": test,
                                           "args": build_args, "tests": []})["key"]
        builds[key_text]["tests"].append((test, out, run_args))
        test["key"] = key
        test["unit"] = unit_of(test)

    results = {}
    log(f"disk: {free_space(args.out)}")
    if not args.report_only:
        results = run_all(args, builds)
    if args.build_only:
        failed = sorted(name for name, (passed, _) in results.items() if passed is False)
        log(f"coverage: {len(builds)} builds ready" if not failed else
            f"coverage: builds failed for {' '.join(failed)}")
        return 1 if failed else 0

    # Keep the outcomes beside those of earlier passes into the same folder, so that a pass
    # narrowed by --only and a later report-only pass can show every test's last outcome
    results = save_results(os.path.join(args.out, "results.json"), results)

    # Merge all data and each unit's data
    data = {}
    for test in tests:
        path = os.path.join(args.out, "run", test["name"], "coverage.dat")
        if os.path.exists(path):
            data.setdefault(test["unit"], []).append(path)
    if not data:
        sys.exit("no coverage data")
    merged = os.path.join(args.out, "merged")
    merge(args, [p for paths in data.values() for p in paths], merged)
    lines, branches = read_info(merged + ".info")
    exclusions = read_exclusions(args.exclusions)
    rtl_files = [f for f in expand_list(args.rtl_list) if f.startswith("rtl" + os.sep)]

    report_path = os.path.join(args.out, "report.txt")
    misses = 0
    with open(report_path, "w", encoding="utf-8") as handle:
        handle.write(f"Coverage of the RTL, target {args.target:.0f}% of lines and branches\n")
        handle.write("\nTests\n")
        for test in tests:
            passed, detail = results.get(test["name"], (None, "not run in this pass"))
            state = "PASS" if passed else ("NOT RUN" if passed is None else "FAIL")
            handle.write(f"{state:7} {test['name']:36} {detail}\n")
            if not passed:
                misses += 1

        # Figures of each unit from its own tests
        compiled = set()
        for unit in sorted(data):
            unit_merged = os.path.join(args.out, f"unit_{unit}")
            merge(args, data[unit], unit_merged)
            unit_lines, unit_branches = read_info(unit_merged + ".info")
            unit_files = set()
            for test in tests:
                if test["unit"] == unit:
                    for file_list in test["lists"]:
                        unit_files.update(f for f in expand_list(file_list)
                                          if f.startswith("rtl" + os.sep) and f.endswith(".sv"))
            report_files(handle, f"Unit {unit}", unit_files, unit_lines, unit_branches,
                         exclusions, args.target, unit_files)
            compiled.update(unit_files)

        # Every RTL file of the design from all tests
        known = read_known_misses(args.known_misses)
        below_known = []
        misses += report_files(handle, "Design (all tests merged)", rtl_files, lines, branches,
                               exclusions, args.target, compiled, known, check_total=True,
                               below_known=below_known)
        unexplained = report_known_lines(handle, below_known, lines, branches, exclusions, known)

        # Cover points of the test plan
        points = read_points(merged + ".dat")
        handle.write("\nCover points\n")
        for name, pattern, description in read_cover_points(args.cover_points):
            hits = [count for point, count in points.items() if pattern.search(point)]
            if not hits:
                state, misses = "ABSENT", misses + 1
            elif sum(hits) == 0 and name in known:
                state = "MISSED, known"
            elif sum(hits) == 0:
                state, misses = "MISSED", misses + 1
            else:
                state = f"{sum(hits)} hits"
            handle.write(f"{name:34} {state:>12}  {description}\n")
        if known:
            handle.write("\nKnown misses, each with its reason\n")
            for name, reason in known.items():
                if ":" not in name:
                    handle.write(f"{name:34} {reason}\n")
        if unexplained:
            handle.write(f"\n{unexplained} missed lines of known files have no reason listed in "
                         f"{args.known_misses}\n")
        handle.write(f"\n{'TARGET MET' if misses == 0 else f'TARGET NOT MET ({misses} misses)'}\n")

    with open(report_path, encoding="utf-8") as handle:
        print(handle.read(), end="")
    log(f"report in {report_path}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(guarded(main, "."))
