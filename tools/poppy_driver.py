#!/usr/bin/env python3
"""Run a test manifest in poppy: one run per test, one compile cache per distinct testbench."""

import argparse
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ERROR_RE = re.compile(r"^(ERROR|FATAL):")
BUILD_ERROR_RE = re.compile(r"^(\S+:\d+: error:|poppy: error:)", re.MULTILINE)

# One thread a run, because the driver already runs a test on every job.
# Extra threads per run nearly doubled the wall time of the top-level tests.
# A run ends at its 100th error: one error already fails it, and a mutant
# that trips an assertion on every cycle printed gigabytes before its test
# ended.
SIM_FLAGS = ["--threads", "1", "--build-threads", "1", "--stop-after-errors", "100"]


def bench_words(test):
    words = ["--top", test["top"]]
    for file_list in test["file_lists"]:
        words += ["-f", file_list]
    for param in test["params"]:
        words += ["-G", param]
    return words


def run_words(test):
    return bench_words(test) + ["--seed", str(test["seed"])] + test["plusargs"]


def bench_key(test):
    text = json.dumps(bench_words(test))
    return f"{test['top']}-{hashlib.sha1(text.encode()).hexdigest()[:8]}"


# A stream past this size keeps only its head and tail in the test's log. A
# failing mutant can print an assertion failure every cycle, gigabytes in all.
STREAM_KEEP = 32 * 1024 * 1024


def read_stream(path):
    """The stream's text, cut in the middle when it is long, and its first
    error line, found by reading the whole stream line by line."""
    size = path.stat().st_size
    first_error = None
    with path.open("r", encoding="utf-8", errors="replace") as stream:
        for line in stream:
            if ERROR_RE.match(line):
                first_error = line.rstrip("\n")
                break
    with path.open("rb") as stream:
        if size <= 2 * STREAM_KEEP:
            text = stream.read().decode("utf-8", errors="replace")
        else:
            head = stream.read(STREAM_KEEP).decode("utf-8", errors="replace")
            stream.seek(size - STREAM_KEEP)
            tail = stream.read().decode("utf-8", errors="replace")
            text = (head + f"\n[{size - 2 * STREAM_KEEP} bytes of this stream left out]\n"
                    + tail)
    return text, first_error


def verdict(code, text, timeout, first_error):
    if code is None:
        return f"fail timed out after {timeout} s"
    if code == 0:
        bad = [line for line in text.splitlines() if ERROR_RE.match(line)]
        if first_error is not None:
            bad.insert(0, first_error)
        return f"fail exit 0 but the log has {bad[0]!r}" if bad else "pass"
    if BUILD_ERROR_RE.search(text):
        return f"fail could not be built (exit status {code})"
    if code < 0:
        return f"fail ended by signal {-code}"
    return f"fail exit status {code}"


class Runner:
    """Runs the tests in manifest order on a pool of jobs. The first test of
    each testbench compiles it into the bench's cache, and the bench's other
    tests wait until the cache holds its image, so that a bench is compiled
    once and not on every job at the same time."""

    def __init__(self, args, tests, work):
        self.args = args
        self.pending = list(tests)
        self.work = work
        self.lock = threading.Condition()
        self.running = 0
        self.compiling = set()
        self.broken = {}
        self.uncached = set()
        self.failures = 0
        self.processes = set()

    def cache(self, test):
        return self.work / "cache" / bench_key(test)

    # The simulator writes an image under a name of its own and then links it
    # to its final name, so an image in the folder is whole
    def ready(self, test):
        key = bench_key(test)
        return (key in self.broken or key in self.uncached
                or any(self.cache(test).glob("*.image")))

    def next_test(self):
        """The first pending test whose bench is compiled, or whose bench no
        run is compiling yet. Called with the lock held."""
        for index, test in enumerate(self.pending):
            key = bench_key(test)
            if self.ready(test) or key not in self.compiling:
                del self.pending[index]
                if not self.ready(test):
                    self.compiling.add(key)
                return test
        return None

    def run(self, test):
        key = bench_key(test)
        if key in self.broken:
            Path(test["log"]).write_text(self.broken[key], encoding="utf-8")
            Path(test["result"]).write_text("fail could not be built (see the bench's first test)\n",
                                            encoding="utf-8")
            return False
        cache = self.cache(test)
        cache.mkdir(parents=True, exist_ok=True)
        command = [self.args.poppy, "sim", *SIM_FLAGS, "--cache", str(cache), *run_words(test)]
        compiles = key in self.compiling
        timeout = test.get("timeout", self.args.timeout)
        if compiles:
            timeout += self.args.build_timeout
        stream_path = self.work / "runs" / f"{test['index']}.out"
        stream_path.parent.mkdir(parents=True, exist_ok=True)
        start = time.monotonic()
        with stream_path.open("wb") as stream:
            # A session of its own, so that a timeout stops the whole run
            with subprocess.Popen(command, stdout=stream, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, start_new_session=True) as process:
                with self.lock:
                    self.processes.add(process)
                try:
                    code = process.wait(timeout=timeout)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    code = None
                with self.lock:
                    self.processes.discard(process)
        seconds = time.monotonic() - start
        text, first_error = read_stream(stream_path)
        header = f"$ {' '.join(command)}\n"
        Path(test["log"]).write_text(header + text, encoding="utf-8")
        result = verdict(code, text, timeout, first_error)
        Path(test["result"]).write_text(result + "\n", encoding="utf-8")
        if "seconds" in test:
            Path(test["seconds"]).write_text(f"{seconds:.0f}\n", encoding="utf-8")
        # A testbench that compiles in a few seconds gets no image, and its
        # other tests then compile it again each
        if compiles and not any(cache.glob("*.image")):
            if result.startswith("fail could not be built"):
                self.broken[key] = header + text
            else:
                self.uncached.add(key)
        stream_path.unlink()
        return result == "pass"

    def worker(self):
        while True:
            with self.lock:
                while True:
                    if not self.pending:
                        return
                    test = self.next_test()
                    if test is not None:
                        break
                    self.lock.wait(timeout=2)
            passed = self.run(test)
            with self.lock:
                self.compiling.discard(bench_key(test))
                self.failures += not passed
                self.lock.notify_all()

    def stop(self, number, frame):
        """Ends every run on a signal, since each run has a session of its own
        and would outlive the driver."""
        for process in list(self.processes):
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        os._exit(128 + number)

    def start(self):
        signal.signal(signal.SIGTERM, self.stop)
        signal.signal(signal.SIGINT, self.stop)
        signal.signal(signal.SIGHUP, self.stop)
        threads = [threading.Thread(target=self.worker) for _ in range(max(1, self.args.jobs))]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return 1 if self.failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("manifest")
    parser.add_argument("work")
    parser.add_argument("--poppy", default="poppy")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=1800)
    args = parser.parse_args()

    tests = json.loads(Path(args.manifest).read_text(encoding="utf-8"))
    for index, test in enumerate(tests):
        test["index"] = index
    # A cache of an earlier run may hold images of other sources, and then
    # no test would wait for its bench's compile
    work = Path(args.work)
    shutil.rmtree(work / "cache", ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    print(f"{args.poppy} sim {' '.join(SIM_FLAGS)}: {len(tests)} runs on {args.jobs} jobs",
          flush=True)
    return Runner(args, tests, work).start()


if __name__ == "__main__":
    sys.exit(main())
