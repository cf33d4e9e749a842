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
    ("scrub_ctr", "scrub_ctr.sby", "bounded"),
    ("scrub_ovf", "scrub_ovf.sby", "bmc"),
    ("scrub_action", "scrub_action.sby", "bmc"),
    ("credit", "credit.sby", None),
    ("fifo_depth8", "fifo.sby", "depth8"),
    ("fifo_depth5", "fifo.sby", "depth5"),
    ("fifo_depth4", "fifo.sby", "depth4"),
    ("cpl_reach", "cpl.sby", "reach"),
    ("cpl_halt", "cpl.sby", "halt"),
    ("ovf_order", "ovf_order.sby", None),
    ("scrub_tree_level", "scrub_tree.sby", "level"),
    ("scrub_tree_leaf", "scrub_tree.sby", "leaf"),
    ("scrub_bkt_stage0", "scrub_bkt.sby", "stage0"),
    ("scrub_bkt_stage1", "scrub_bkt.sby", "stage1"),
    ("scrub_tree_race", "scrub_tree.sby", "race"),
    ("scrub_bkt_race", "scrub_bkt.sby", "race"),
    ("scrub_ctr_cov", "scrub_ctr.sby", "reach"),
    ("scrub_ovf_race", "scrub_ovf.sby", "cover"),
    ("scrub_action_race", "scrub_action.sby", "cover"),
]

SIM_CYCLES = 200000

# Proofs on the whole of cla_top, run by --top alone, since they take far
# longer than the sets above. Their SVA forms run bound into top-level tests
# of the same build.
TOP_SETS = [
    ("top_order", "top.sby", "order"),
    ("top_write", "top.sby", "write"),
]
TOP_PARAMS = ["NUM_TREES=1", "NODE_STAGES=4", "BUCKET_STAGES=2", "OVF_ENTRIES=2"]
TOP_TESTS = [("backpressure", 5), ("reset_mid_traffic", 3), ("finding12_back_to_back_commit", 12),
             ("host_write_rate", 29), ("ovf_epochs", 63)]


def task_option(sby_text, task, name):
    """Value of an [options] line that applies to the task or a tag of it, or None."""
    tags = {task}
    tasks = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", sby_text, re.MULTILINE | re.DOTALL)
    tag_line = re.search(rf"^{task}\s*:(.*)$", tasks.group(1), re.MULTILINE) if task and tasks \
        else None
    if tag_line:
        tags.update(tag_line.group(1).split())
    value = None
    for line in sby_text.splitlines():
        match = re.match(rf"^\s*(?:(\w+):\s*)?{name}\s+(\S+)", line)
        if match and (match.group(1) is None or match.group(1) in tags):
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
        # Upsets land on the first words, where the scrub harnesses watch
        "plusargs": [f"+CYCLES={SIM_CYCLES}", "+UPSET_WORDS=4"],
        "log": str(log),
        "result": str(result),
    }]
    manifest_path = work / "manifest.json"
    manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
    if not driver.strip():
        return False, "no simulator driver"
    command = shlex.split(driver) + [str(manifest_path), str(work / "sim"), "--jobs", "1",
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
    prefixes = ("writes ", "watched ", "completions ", "halt: ", "records ", "scrub ",
                "counters: ")
    counts = [line.strip() for line in log.read_text(encoding="utf-8", errors="replace")
              .splitlines() if line.startswith(prefixes)]
    return True, f"{SIM_CYCLES} cycles; " + "; ".join(counts)


def simulate_top(out, driver, timeout):
    """Run top-level tests with the top-level checker bound into cla_top."""
    work = out / "sim_top"
    shutil.rmtree(work, ignore_errors=True)
    (work / "logs").mkdir(parents=True)
    manifest = [{
        "name": name,
        "top": "cla_tb",
        "file_lists": ["rtl/cla_min.f", "rtl/macros.f", "dv/tb/cla_tb.f", "formal/top_sva.f"],
        "params": TOP_PARAMS,
        "seed": seed,
        "plusargs": [f"+TEST={name}", f"+SEED={seed}"],
        "log": str(work / "logs" / f"{name}.log"),
        "result": str(work / "logs" / f"{name}.result"),
    } for name, seed in TOP_TESTS]
    manifest_path = work / "manifest.json"
    manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
    if not driver.strip():
        return [(name, False, "no simulator driver") for name, _ in TOP_TESTS]
    command = shlex.split(driver) + [str(manifest_path), str(work / "sim"), "--jobs", "1",
                                     "--timeout", str(timeout), "--build-timeout", str(timeout)]
    with open(work / "driver.log", "w", encoding="utf-8") as handle:
        try:
            subprocess.call(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as err:
            return [(name, False, str(err)) for name, _ in TOP_TESTS]
    verdicts = []
    for entry in manifest:
        result, log = Path(entry["result"]), Path(entry["log"])
        if not result.exists():
            verdicts.append((entry["name"], False, f"no result (see {work}/driver.log)"))
            continue
        verdict, _, reason = result.read_text(encoding="utf-8").strip().partition(" ")
        text = log.read_text(encoding="utf-8", errors="replace") if log.exists() else ""
        reach = re.findall(r"^top_check: .*$", text, re.MULTILINE)
        if verdict != "pass":
            verdicts.append((entry["name"], False, f"{reason} (log {log})"))
        elif not reach:
            verdicts.append((entry["name"], False, "no checker summary in the log"))
        elif reach[-1].startswith("top_check: 0 pairs"):
            verdicts.append((entry["name"], False, "no watched pair left the result port"))
        else:
            verdicts.append((entry["name"], True, reach[-1].removeprefix("top_check: ")))
    return verdicts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--driver", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--top", action="store_true", help="run the proofs on cla_top")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        sets = TOP_SETS if args.top else PROPERTY_SETS
        jobs = [pool.submit(prove, out, args.timeout, entry) for entry in sets]
        sim = pool.submit(simulate_top if args.top else simulate, out, args.driver, args.timeout)
        for job in jobs:
            name, ok, note = job.result()
            print(f"{'PASS' if ok else 'FAIL'} formal {name} ({note})", flush=True)
            passed += ok
            failed += not ok
        verdicts = sim.result() if args.top else [("sva_simulation", *sim.result())]
        for name, ok, note in verdicts:
            print(f"{'PASS' if ok else 'FAIL'} formal {name} ({note})", flush=True)
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
