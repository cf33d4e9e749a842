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
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ERROR_RE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")

# Registers and memories start random from the run's seed, so a test sees a
# different power-up state on every seed. Warnings of the testbench build do
# not stop it: the RTL has its own lint.
BUILD_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique"]
RUN_FLAGS = ["+verilator+rand+reset+2"]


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


def build(verilator, work, test, threads, timeout):
    """Build one testbench, returning the executable or None and the problem."""
    obj = work / build_key(test)
    obj.mkdir(parents=True, exist_ok=True)
    command = [verilator, *BUILD_FLAGS, "--top-module", test["top"], "-Mdir", str(obj),
               "-o", "simv", "-j", str(threads)]
    for file_list in test["file_lists"]:
        command += ["-f", file_list]
    command += [f"-G{param}" for param in test["params"]]
    with open(obj / "build.log", "w", encoding="utf-8") as log:
        code = call(command, log, timeout)
        if code is None:
            log.write(f"build timed out after {timeout} s\n")
            return None, f"build timed out after {timeout} s"
    if code != 0:
        return None, f"build failed with exit {code}, log in {obj}/build.log"
    return obj / "simv", ""


def run(executable, test, timeout):
    seed = test["seed"]
    command = [str(executable), *RUN_FLAGS, f"+verilator+seed+{seed}", *test["plusargs"]]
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
    args = parser.parse_args()

    tests = json.loads(Path(args.manifest).read_text(encoding="utf-8"))
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)

    # The top-level testbench compiles to many large C++ files, so every build
    # gets half the cores for its compiler and the one with most tests starts
    # first. The few files of a unit testbench leave the rest to the others.
    threads = max(1, args.jobs // 2)
    order = sorted(groups, key=lambda key: -len(groups[key]))

    def one(test, executable, problem):
        if executable is None:
            build_log = work / build_key(test) / "build.log"
            text = build_log.read_text(encoding="utf-8", errors="replace")
            Path(test["log"]).write_text(text + problem + "\n", encoding="utf-8")
            result = f"fail {problem}"
        else:
            result = run(executable, test, args.timeout)
        Path(test["result"]).write_text(result + "\n", encoding="utf-8")

    # The runs of a testbench start as soon as its own build is done
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        builds = {pool.submit(build, args.verilator, work, groups[key][0], threads,
                              args.build_timeout): key for key in order}
        runs = []
        for done in as_completed(builds):
            executable, problem = done.result()
            runs += [pool.submit(one, test, executable, problem) for test in groups[builds[done]]]
        for done in runs:
            done.result()
    return 0


if __name__ == "__main__":
    sys.exit(main())
