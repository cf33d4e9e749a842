#!/usr/bin/env python3
"""Run a test manifest in poppy: one batch, one compile per distinct testbench."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

RECORD_RE = re.compile(r"^(\d+)\s+(.*)$")
ERROR_RE = re.compile(r"^(ERROR|FATAL):")
BUILD_ERROR_RE = re.compile(r"^(\S+:\d+: error:|poppy: error:)", re.MULTILINE)


def row_words(test):
    words = ["--top", test["top"]]
    for file_list in test["file_lists"]:
        words += ["-f", file_list]
    for param in test["params"]:
        words += ["-G", param]
    words += ["--seed", str(test["seed"])]
    return words + test["plusargs"]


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


def verdict(record, text, timeout, first_error=None):
    if record is None:
        return "fail no record from the batch"
    if record == "V EXIT status=0":
        bad = [line for line in text.splitlines() if ERROR_RE.match(line)]
        if first_error is not None:
            bad.insert(0, first_error)
        return f"fail exit 0 but the log has {bad[0]!r}" if bad else "pass"
    if record == "V NONE timeout":
        return f"fail timed out after {timeout} s"
    match = re.match(r"V EXIT status=(\d+)$", record)
    if match and BUILD_ERROR_RE.search(text):
        return f"fail could not be built (exit status {match.group(1)})"
    if match:
        return f"fail exit status {match.group(1)}"
    return f"fail {record}"


def row_seconds(row):
    """Run time of one row: its folder changes when the run opens its streams,
    and the streams last change when it ends."""
    try:
        start = row.stat().st_ctime
        end = max((row / stream).stat().st_mtime for stream in ("stdout", "stderr"))
    except (OSError, ValueError):
        return None
    return max(0.0, end - start)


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
    work = Path(args.work)
    batch = work / "batch"
    shutil.rmtree(batch, ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)

    # Rows hold no quoting, so a test with a blank inside an argument fails here
    runnable = []
    for test in tests:
        if any(re.search(r"\s", word) for word in row_words(test)):
            Path(test["log"]).write_text("an argument holds a blank\n", encoding="utf-8")
            Path(test["result"]).write_text("fail an argument holds a blank\n", encoding="utf-8")
        else:
            runnable.append(test)
    tests = runnable
    if not tests:
        return 0
    lanes = work / "lanes.txt"
    lanes.write_text("".join(" ".join(row_words(t)) + "\n" for t in tests), encoding="utf-8")

    # The batch takes one wall limit for every row, so it gets the longest
    # limit of the manifest. Rows cannot be ended one by one, because the
    # batch starts a row again when its process is killed.
    batch_timeout = max(test.get("timeout", args.timeout) for test in tests)

    # One thread a run, because the batch already runs a row on every core.
    # Extra threads per run nearly doubled the wall time of the top-level tests.
    # A run ends at its 100th error: one error already fails it, and a mutant
    # that trips an assertion on every cycle printed gigabytes before its
    # test ended.
    command = [args.poppy, "batch", "--plain", "--threads", "1", "--build-threads", "1",
               "--stop-after-errors", "100",
               "--lanes", str(lanes), "--out", str(batch),
               "-j", str(args.jobs), "--timeout", str(batch_timeout),
               "--compile-timeout", str(args.build_timeout)]
    print(" ".join(command), flush=True)
    code = subprocess.call(command)
    print(f"batch exit {code}", flush=True)

    records = {}
    records_path = batch / "records.txt"
    if records_path.exists():
        for line in records_path.read_text(encoding="utf-8").splitlines():
            match = RECORD_RE.match(line.strip())
            if match:
                records[int(match.group(1))] = match.group(2).strip()

    for index, test in enumerate(tests):
        row = batch / "rows" / str(index)
        text = ""
        first_error = None
        for stream in ("stdout", "stderr"):
            path = row / stream
            if path.exists():
                part, error = read_stream(path)
                text += part
                first_error = first_error or error
        header = f"$ {args.poppy} sim --threads 1 {' '.join(row_words(test))}\n"
        Path(test["log"]).write_text(header + text, encoding="utf-8")
        result = verdict(records.get(index), text, batch_timeout, first_error)
        Path(test["result"]).write_text(result + "\n", encoding="utf-8")
        seconds = row_seconds(row)
        if seconds is not None and "seconds" in test:
            Path(test["seconds"]).write_text(f"{seconds:.0f}\n", encoding="utf-8")
    return code


if __name__ == "__main__":
    sys.exit(main())
