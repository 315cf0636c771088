#!/usr/bin/env python3
"""Failure checks of the coverage runner"""

import errno
import os
import subprocess
import sys
import tempfile
import textwrap

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run_coverage  # noqa: E402 pylint: disable=wrong-import-position

# Stand-in simulator, its behaviour chosen by FAKE_SIM
FAKE_SIM = textwrap.dedent("""\
    #!/usr/bin/env python3
    import os, signal, sys, time
    mode = os.environ["FAKE_SIM"]
    data = [a.split("+", 4)[4] for a in sys.argv if a.startswith("+verilator+coverage+file+")][0]
    if mode == "hang":
        time.sleep(30)
    if mode == "crash":
        print("1 passed, 0 failed", flush=True)
        os.kill(os.getpid(), signal.SIGSEGV)
    if mode != "no_data":
        with open(data, "w") as handle:
            handle.write("# SystemC::Coverage-3\\n")
    if mode == "error_line":
        print("%Error: ctr_tb.sv:10: Assertion failed in ctr_tb")
    if mode != "no_summary":
        print("4 passed, 0 failed")
    sys.exit(1 if mode == "exit_1" else 0)
""")

RUN_CASES = {
    "pass": True,
    "hang": False,
    "crash": False,
    "no_data": False,
    "no_summary": False,
    "error_line": False,
    "exit_1": False,
}


def check(name, condition, failures):
    print(f"{'ok  ' if condition else 'FAIL'} {name}", flush=True)
    if not condition:
        failures.append(name)


def run_cases(folder, failures):
    binary = os.path.join(folder, "fake_sim")
    with open(binary, "w", encoding="utf-8") as handle:
        handle.write(FAKE_SIM)
    os.chmod(binary, 0o755)
    test = {"name": "fake", "seed": 1, "random": "", "timeout": 3, "prep": []}
    for mode, expected in RUN_CASES.items():
        os.environ["FAKE_SIM"] = mode
        out = os.path.join(folder, mode)
        os.makedirs(out, exist_ok=True)
        passed, detail, _ = run_coverage.run_one(test, binary, out, [])
        check(f"run {mode}: {'passes' if expected else 'fails'} ({detail})", passed == expected,
              failures)

    # Preparation step that exceeds its time
    test = dict(test, prep=["sleep 30"])
    check("preparation time-out fails",
          run_coverage.prepare(test, os.path.join(folder, "prep")) is False, failures)


def exits(function, *args):
    try:
        function(*args)
    except SystemExit as stop:
        return stop.code not in (None, 0)
    return False


def parse_cases(folder, failures):
    info = os.path.join(folder, "bad.info")
    with open(info, "w", encoding="utf-8") as handle:
        handle.write("TN:\nSF:rtl/ctr_top.sv\nDA:10,1\nXX:what\nend_of_record\n")
    check("unknown lcov record stops the report", exits(run_coverage.read_info, info), failures)
    with open(info, "w", encoding="utf-8") as handle:
        handle.write("TN:\nSF:rtl/ctr_top.sv\nDA:10\nend_of_record\n")
    check("short lcov line stops the report", exits(run_coverage.read_info, info), failures)
    data = os.path.join(folder, "bad.dat")
    with open(data, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\ngarbage\n")
    check("unknown coverage point line stops the report",
          exits(run_coverage.read_points, data), failures)

    class Args:
        verilator_coverage = os.path.join(folder, "no_such_tool")
    check("missing merge tool stops the report",
          exits(run_coverage.merge, Args, [data], os.path.join(folder, "merged")), failures)


def report_cases(folder, failures):
    # A report without the outcomes of the runs counts each test as not run
    out = os.path.join(folder, "report")
    os.makedirs(os.path.join(out, "run", "mult.plain"), exist_ok=True)
    with open(os.path.join(out, "run", "mult.plain", "coverage.dat"), "w",
              encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n"
                     "C '\x01t\x02line\x01page\x02v_line/ctr_mult\x01f\x02rtl/ctr_mult.sv"
                     "\x01l\x0212\x01n\x020\x01S\x0212\x01h\x02ctr_mult_tb.dut\x01' 3\n")
    command = [sys.executable, os.path.join(HERE, "run_coverage.py"), "--out", out,
               "--report-only", "--only", "^mult\\.plain$", "dv/tests/unit.txt"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, check=False, cwd=os.path.join(HERE, "..", ".."))
    check(f"report without the runs' outcomes fails (exit {result.returncode})",
          result.returncode != 0 and "NOT RUN mult.plain" in result.stdout, failures)


def disk_cases(folder, failures):
    # Keep the executable, the logs and the coverage data, and nothing else
    obj = os.path.join(folder, "obj")
    os.makedirs(os.path.join(obj, "sub"))
    for name in ("sim", "build.log", "command.txt", "Vtop.o", "Vtop__ALL.a", "Vtop.cpp",
                 "Vtop__pch.h.fast.gch", os.path.join("sub", "x.o")):
        with open(os.path.join(obj, name), "w", encoding="utf-8") as handle:
            handle.write("x" * 10)
    run_coverage.prune(obj, run_coverage.BUILD_KEPT)
    check("build folder keeps the executable and its logs alone",
          sorted(os.listdir(obj)) == sorted(run_coverage.BUILD_KEPT), failures)

    # Name the free space when a write finds the disk full
    full = OSError(errno.ENOSPC, "No space left on device")
    detail = run_coverage.describe_error(full, folder)
    check(f"full disk is named with its free space ({detail})",
          "no space left" in detail and "GB free" in detail, failures)

    def write():
        raise full
    check("full disk ends the run with exit 1", run_coverage.guarded(write, folder) == 1,
          failures)


def main():
    failures = []
    with tempfile.TemporaryDirectory() as folder:
        run_cases(folder, failures)
        parse_cases(folder, failures)
        report_cases(folder, failures)
        disk_cases(folder, failures)
    print(f"{len(failures)} failed" if failures else "all checks passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
