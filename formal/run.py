#!/usr/bin/env python3
"""Prove the formal property sets and simulate their SVA forms."""

import argparse
import json
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent

# name, sby file, task
# The longest sets come first, so that they start first
PROPERTY_SETS = [
    ("cpl_entries2", "cpl.sby", "entries2"),
    ("cpl_entries4", "cpl.sby", "entries4"),
    ("interlock", "interlock.sby", None),
    ("credit", "credit.sby", None),
    ("fifo_depth8", "fifo.sby", "depth8"),
    ("fifo_depth5", "fifo.sby", "depth5"),
    ("fifo_depth4", "fifo.sby", "depth4"),
    ("cpl_reach", "cpl.sby", "reach"),
    ("ovf_order", "ovf_order.sby", None),
]

SIM_CYCLES = 200000


def task_option(sby_text, task, name):
    """Value of an [options] line that applies to the task, or None."""
    value = None
    for line in sby_text.splitlines():
        match = re.match(rf"^\s*(?:(\w+):\s*)?{name}\s+(\S+)", line)
        if match and match.group(1) in (None, task):
            value = match.group(2)
    return value


def how_proved(log, sby_text, task):
    if task_option(sby_text, task, "mode") == "bmc":
        return f"bounded, {task_option(sby_text, task, 'depth')} cycles"
    if task_option(sby_text, task, "mode") == "cover":
        return f"covered within {task_option(sby_text, task, 'depth')} cycles"
    if "successful proof by k-induction" in log:
        depth = re.search(r"^depth\s+(\d+)", sby_text, re.MULTILINE)
        return f"k-induction{', depth ' + depth.group(1) if depth else ''}"
    engine = re.search(r"summary: engine_\d+ \(([^)]+)\) returned PASS", log)
    return engine.group(1) if engine else "proved"


def prove(out, timeout, entry):
    name, sby_file, task = entry
    work = out / name
    shutil.rmtree(work, ignore_errors=True)
    command = ["sby", "-f", "-d", str(work), sby_file] + ([task] if task else [])
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=HERE, capture_output=True, text=True,
                                timeout=timeout, check=False)
        log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as err:
        log = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) \
            else (err.stdout or "")
        code = None
    except OSError as err:
        log = str(err)
        code = None
    seconds = time.monotonic() - start
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{name}.log").write_text(log, encoding="utf-8")
    if code is None:
        return name, False, f"no answer within {timeout} s"
    if code == 0 and "DONE (PASS" in log:
        sby_text = (HERE / sby_file).read_text(encoding="utf-8")
        return name, True, f"{how_proved(log, sby_text, task)}, {seconds:.0f} s"
    failed = re.findall(r"failed assertion \S+ at \S+", log)
    status = re.search(r"DONE \((\w+)", log)
    reason = status.group(1) if status else f"exit status {code}"
    if failed:
        reason += ": " + "; ".join(sorted(set(failed))[:3])
    return name, False, reason


def simulate(out, driver, timeout):
    """Run the harnesses under random stimulus with their concurrent SVA."""
    work = out / "sim"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    log = work / "formal_sva.log"
    result = work / "formal_sva.result"
    manifest = [{
        "name": "formal_sva",
        "top": "cla_fv_tb",
        "file_lists": ["formal/fv_tb.f"],
        "params": [],
        "seed": 1,
        "plusargs": [f"+CYCLES={SIM_CYCLES}"],
        "log": str(log),
        "result": str(result),
    }]
    manifest_path = work / "manifest.json"
    manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
    if not driver.strip():
        return False, "no simulator driver"
    command = shlex.split(driver) + [str(manifest_path), str(work / "batch"), "--jobs", "1",
                                     "--timeout", str(timeout), "--build-timeout", str(timeout)]
    with open(work / "driver.log", "w", encoding="utf-8") as handle:
        try:
            subprocess.call(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as err:
            return False, str(err)
    if not result.exists():
        return False, f"no result (see {work}/driver.log)"
    verdict, _, reason = result.read_text(encoding="utf-8").strip().partition(" ")
    if verdict != "pass":
        return False, f"{reason} (log {log})"
    counts = [line.strip() for line in log.read_text(encoding="utf-8", errors="replace")
              .splitlines() if line.startswith(("writes ", "watched ", "completions "))]
    return True, f"{SIM_CYCLES} cycles; " + "; ".join(counts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--driver", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(prove, out, args.timeout, entry) for entry in PROPERTY_SETS]
        sim = pool.submit(simulate, out, args.driver, args.timeout)
        for job in jobs:
            name, ok, note = job.result()
            print(f"{'PASS' if ok else 'FAIL'} formal {name} ({note})", flush=True)
            passed += ok
            failed += not ok
        ok, note = sim.result()
        print(f"{'PASS' if ok else 'FAIL'} formal sva_simulation ({note})", flush=True)
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
