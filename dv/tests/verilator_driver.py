#!/usr/bin/env python3
"""Run a test manifest in Verilator: one build per distinct testbench, then the runs."""

import argparse
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ERROR_RE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")

# Registers and memories start random from the run's seed, so a test sees a
# different power-up state on every seed. Warnings of the testbench build do
# not stop it: the RTL has its own lint.
VERILATE_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                  "--x-assign", "unique", "--x-initial", "unique"]
RUN_FLAGS = ["+verilator+rand+reset+2"]

# We verilate and then call make ourselves. With --build and -j, Verilator
# concatenates the C++ into as many files as there are jobs, and for cla_tb
# that gave four translation units of about 100 MB each that the compiler
# never finished. One file per unit compiles in parallel and in bounded
# memory. The top-level testbench is several hundred MB of C++, so it gets
# lighter optimisation than the default -Os. Coverage builds take the level
# of --coverage-opt for their fast and global code.
OPT_DEFAULT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def coverage_opt(level):
    return [f"OPT_FAST=-O{level}", "OPT_SLOW=-O0", f"OPT_GLOBAL=-O{level}"]

# Line coverage also places a point on each branch of an if or case, which
# the coverage report counts as branch coverage. The configuration file
# keeps points out of the testbench. Modules stay apart so that instances of
# one module share their code.
COVERAGE_CONFIG = Path(__file__).with_name("coverage.vlt")
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG), "-fno-inline"]


def call(command, log, timeout):
    """Run a command into a log, returning its exit code or None on a timeout."""
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    # A session of its own, so a timeout also stops the compilers a build starts
    with subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                          start_new_session=True) as process:
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def build_key(test):
    text = json.dumps([test["top"], test["file_lists"], test["params"]])
    return f"{test['top']}-{hashlib.sha1(text.encode()).hexdigest()[:8]}"


def build(verilator, work, test, threads, timeout, coverage, opt):
    """Build one testbench, returning the executable or None and the problem."""
    obj = work / build_key(test)
    obj.mkdir(parents=True, exist_ok=True)
    prefix = f"V{test['top']}"
    verilate = [verilator, *VERILATE_FLAGS, *(COVERAGE_FLAGS if coverage else []),
                "--top-module", test["top"], "--prefix", prefix, "-Mdir", str(obj),
                "-o", "simv", "--verilate-jobs", str(threads)]
    for file_list in test["file_lists"]:
        verilate += ["-f", file_list]
    verilate += [f"-G{param}" for param in test["params"]]
    compile_cpp = ["make", "-C", str(obj), "-f", f"{prefix}.mk", "-j", str(threads),
                   *(coverage_opt(opt) if coverage else OPT_DEFAULT)]
    start = time.monotonic()
    with open(obj / "build.log", "w", encoding="utf-8") as log:
        for step in (verilate, compile_cpp):
            left = timeout - (time.monotonic() - start)
            code = call(step, log, max(1, left))
            if code is None:
                log.write(f"build timed out after {timeout} s\n")
                return None, f"build timed out after {timeout} s"
            if code != 0:
                return None, f"build failed with exit {code}, log in {obj}/build.log"
        log.write(f"build took {time.monotonic() - start:.0f} s on {threads} jobs\n")
    return obj / "simv", ""


def run(executable, test, timeout, coverage):
    seed = test["seed"]
    command = [str(executable), *RUN_FLAGS, f"+verilator+seed+{seed}", *test["plusargs"]]
    if coverage:
        # Each run keeps its own data file beside its log, for the merge
        command.append(f"+verilator+coverage+file+{Path(test['log']).with_suffix('.dat')}")
    with open(test["log"], "w", encoding="utf-8") as log:
        code = call(command, log, timeout)
    if code is None:
        return f"fail timed out after {timeout} s"
    if code != 0:
        return f"fail exit status {code}"
    with open(test["log"], encoding="utf-8", errors="replace") as log:
        for line in log:
            if ERROR_RE.match(line):
                return f"fail exit 0 but the log has {line.strip()!r}"
    return "pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("manifest")
    parser.add_argument("work")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true",
                        help="measure line and branch coverage into <log>.dat")
    parser.add_argument("--coverage-opt", type=int, choices=(0, 1, 2), default=0,
                        help="compiler optimisation level of a coverage build")
    args = parser.parse_args()

    tests = json.loads(Path(args.manifest).read_text(encoding="utf-8"))
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)

    # The top-level testbench compiles to hundreds of C++ files, so every build
    # gets half the jobs for its compiler (all of them when it builds alone),
    # which also bounds the memory of the compilers. Builds start in order of
    # their number of tests.
    threads = max(1, args.jobs // max(1, min(2, len(groups))))
    order = sorted(groups, key=lambda key: -len(groups[key]))

    def one(test, executable, problem):
        if executable is None:
            build_log = work / build_key(test) / "build.log"
            text = build_log.read_text(encoding="utf-8", errors="replace") \
                if build_log.exists() else ""
            Path(test["log"]).write_text(text + problem + "\n", encoding="utf-8")
            result = f"fail {problem}"
        else:
            start = time.monotonic()
            result = run(executable, test, args.timeout, args.coverage)
            if "seconds" in test:
                Path(test["seconds"]).write_text(f"{time.monotonic() - start:.0f}\n",
                                                 encoding="utf-8")
        Path(test["result"]).write_text(result + "\n", encoding="utf-8")

    # A run of a testbench that is built goes ahead of the builds still
    # waiting, so tests start as soon as their own testbench is ready
    pending = [("build", key) for key in order]
    lock = threading.Condition()
    busy = [0]

    def worker():
        while True:
            with lock:
                while not pending and busy[0] > 0:
                    lock.wait()
                if not pending:
                    lock.notify_all()
                    return
                runs = [index for index, item in enumerate(pending) if item[0] == "run"]
                item = pending.pop(runs[0] if runs else 0)
                busy[0] += 1
            try:
                if item[0] == "build":
                    key = item[1]
                    try:
                        executable, problem = build(args.verilator, work, groups[key][0],
                                                    threads, args.build_timeout, args.coverage,
                                                    args.coverage_opt)
                    except OSError as err:
                        executable, problem = None, f"build could not run: {err}"
                    with lock:
                        pending.extend(("run", test, executable, problem)
                                       for test in groups[key])
                else:
                    one(*item[1:])
            finally:
                with lock:
                    busy[0] -= 1
                    lock.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    return 0


if __name__ == "__main__":
    sys.exit(main())
