#!/usr/bin/env python3
"""Apply each listed fault to a copy of the tree and run the test that must catch it."""

import argparse
import os
import re
import shutil
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "scripts"))
import run_tests  # noqa: E402


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().rstrip("\n").split("\t")
        for line in handle:
            if line.strip():
                rows.append(dict(zip(header, line.rstrip("\n").split("\t"))))
    return rows


def apply_fault(row, target):
    """Replace the row's statement, at its line or, if it moved, at its one exact match."""
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def run_mutant(row, tests, sim, out_root, keep=False):
    """Run one fault; unless keep is set, delete the copy when it ends."""
    work = os.path.abspath(os.path.join(out_root, row["id"]))
    outcome = None
    try:
        outcome = test_and_judge(row, tests, sim, work)
    finally:
        if not keep:
            prune(work, row["test"], outcome is not None and outcome[1] == "killed")
    return outcome


def prune(work, test, killed):
    """Delete the copied tree, and all but the log of a killed fault's run."""
    for folder in ("rtl", "dv"):
        shutil.rmtree(os.path.join(work, folder), ignore_errors=True)
    run = os.path.join(work, "run", test)
    if killed and os.path.isdir(run):
        for entry in os.listdir(run):
            path = os.path.join(run, entry)
            if entry == "sim.log":
                continue
            if os.path.isdir(path):
                shutil.rmtree(path)
            else:
                os.remove(path)


def test_and_judge(row, tests, sim, work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    if not apply_fault(row, os.path.join(work, row["file"])):
        return row, "gone", "line no longer found once in the file"
    matching = [t for t in tests if t["name"] == row["test"]]
    if not matching:
        return row, "error", f"no test named {row['test']}"
    # Run in the copy; the output folder is absolute, so nothing else depends on the cwd
    _, passed, detail, seconds = run_tests.run_one(dict(matching[0]), sim,
                                                   os.path.join(work, "run"), cwd=work)
    detail = f"{detail}, {seconds:.0f}s"
    log = os.path.join(work, "run", row["test"], "sim.log")
    text = open(log, encoding="utf-8", errors="replace").read() if os.path.exists(log) else ""
    if passed:
        return row, "survived", detail
    if "wall-clock time-out" in detail:
        return row, "timeout", detail
    compile_error = re.search(r"^\S+:\d+: error:", text, re.MULTILINE)
    if "preparation failed" in detail or (compile_error and "Time:" not in text):
        return row, "build-error", detail
    return row, "killed", detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--lists", nargs="+", default=["dv/tests/unit.txt", "dv/tests/tests.txt"])
    parser.add_argument("--durations", default="dv/tests/durations.txt",
                        help="recorded seconds per test, to start the longest first")
    parser.add_argument("--units", default="", help="comma-separated units to run, all if empty")
    parser.add_argument("--ids", default="", help="comma-separated fault ids to run, all if empty")
    parser.add_argument("--random-state", default="",
                        help="simulator options for a random initial state, {seed} replaced")
    parser.add_argument("--keep", action="store_true",
                        help="keep each fault's copy of the tree after its run")
    args = parser.parse_args()
    run_tests.RANDOM_STATE = args.random_state

    tests = []
    for path in args.lists:
        tests += run_tests.read_list(path)
    rows = read_table(args.table)
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in wanted]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    if not rows:
        print("FAILED: no deliberate fault selected")
        return 1
    settled = [r for r in rows if r.get("verdict") and not r["verdict"].startswith("open")]
    rows = [r for r in rows if not r.get("verdict") or r["verdict"].startswith("open")]
    for row in settled:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} not run, {row['verdict']}")
    waived = sum(1 for r in settled if r["verdict"].startswith("waived"))
    if waived > 2:
        print(f"{waived} mutants waived, more than the two allowed")
        return 1

    # Start the mutants whose tests run longest first
    durations = run_tests.read_durations(args.durations)
    rows.sort(key=lambda r: -durations.get(r["test"], float("inf")))
    print(f"running {len(rows)} mutants on {args.jobs} jobs, longest test first", flush=True)
    print(f"disk: {run_tests.free_space(args.out)}", flush=True)
    killed = survived = other = known = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, r, tests, args.sim, args.out, args.keep): r
                   for r in rows}
        for future in as_completed(futures):
            try:
                row, outcome, detail = future.result()
            except Exception as error:  # pylint: disable=broad-except
                row, outcome, detail = (futures[future], "error",
                                        f"runner error: {run_tests.describe_error(error, args.out)}")
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}: {detail}",
                  flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome == "survived" and row.get("verdict", "").startswith("open"):
                known += 1
                print(f"{row['id']} is a known issue: {row['verdict']}")
            elif outcome == "survived":
                survived += 1
            else:
                other += 1
    print(f"mutants: {killed} killed, {survived} survived, {known} known survivors, "
          f"{other} not run to a verdict")
    print(f"{killed} passed, {survived + other} failed")
    return 0 if survived + other == 0 else 1


if __name__ == "__main__":
    sys.exit(run_tests.guarded(main, "."))
