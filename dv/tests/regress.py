#!/usr/bin/env python3
"""Run the test list on one build and report one line per test."""

import argparse
import fnmatch
import json
import math
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

NAME_RE = re.compile(r"^[A-Za-z0-9_.-]+$")
UNIT_RE = re.compile(r"^unit:([A-Za-z0-9_]+)$")
MEASURE_RE = re.compile(r"^\s*MEASURE\s+(\S+)\s+(\S+)\s*$")
MAX_CYCLES_RE = re.compile(r"^\+MAX_CYCLES=(\d+)$")
# Default of the top testbench's cycle watchdog, where it reads +MAX_CYCLES
WATCHDOG_RE = re.compile(r'"MAX_CYCLES=%d",\s*(\w+)\)\)\s*\1\s*=\s*(\d+)\s*;')
PARAM_DECL_RE = r"\bparameter\s+(?:int\s+unsigned\s+|int\s+|integer\s+)?{}\b"


def read_lines(path):
    """Yield (line number, text) for each line that is not blank or a comment."""
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.strip() and not line.lstrip().startswith("#"):
                yield number, line


def parse_tests(path):
    # <name> <kind> <seed> [args...], kind being top, unit:<dir> or py
    tests = []
    errors = []
    seen = set()
    for number, line in read_lines(path):
        where = f"{path}:{number}"
        try:
            words = shlex.split(line)
        except ValueError as err:
            errors.append((where, f"cannot split line: {err}"))
            continue
        if len(words) < 3:
            errors.append((where, "expected <name> <kind> <seed> [args...]"))
            continue
        name, kind, seed = words[:3]
        if not NAME_RE.match(name):
            errors.append((where, f"bad test name {name!r}"))
            continue
        if name in seen:
            errors.append((where, f"test {name} is listed twice"))
            continue
        if not seed.isdigit() or int(seed) == 0:
            errors.append((where, f"seed of {name} must be a positive integer"))
            continue
        seen.add(name)
        test = {"name": name, "kind": kind, "seed": int(seed), "args": words[3:]}
        unit = UNIT_RE.match(kind)
        if kind == "top":
            test["top"] = "cla_tb"
            test["tb_list"] = "dv/tb/cla_tb.f"
        elif unit:
            test["top"] = f"cla_{unit.group(1)}_tb"
            test["tb_list"] = f"dv/unit/{unit.group(1)}/{unit.group(1)}_tb.f"
        elif kind == "py":
            if not test["args"]:
                errors.append((where, f"py test {name} names no script"))
                continue
        else:
            errors.append((where, f"unknown kind {kind!r} of {name}"))
            continue
        tests.append(test)
    return tests, errors


def parse_known(path, build, sim):
    """Map test name to reason for the known failures that match this build."""
    known = {}
    errors = []
    if not os.path.exists(path):
        return known, errors
    for number, line in read_lines(path):
        words = line.split(None, 2)
        if len(words) < 3:
            errors.append((f"{path}:{number}", "expected <test> <build> <reason>"))
            continue
        name, pattern, reason = words
        if ":" in pattern:
            pattern_sim, pattern = pattern.split(":", 1)
            if pattern_sim != sim:
                continue
        if fnmatch.fnmatchcase(build, pattern):
            known[name] = reason.strip()
    return known, errors


def run_driver(args, sim_tests, results):
    """Hand the simulator tests to the driver and collect its verdicts."""
    out = Path(args.out)
    manifest = []
    for test in sim_tests:
        lists = args.rtl + [test["tb_list"]]
        missing = [f for f in lists if not os.path.exists(f)]
        if missing:
            reason = f"missing {' '.join(missing)}"
            (out / "logs" / f"{test['name']}.log").write_text(reason + "\n", encoding="utf-8")
            results[test["name"]] = ("fail", reason)
            continue
        params = args.param if test["kind"] == "top" else unit_params(test, args.param)
        build_args = args.build_plusargs.get(test["name"], [])
        plusargs = [f"+TEST={test['name']}", f"+SEED={test['seed']}"] + build_args \
            + test["args"] + (args.top_plusarg if test["kind"] == "top" else [])
        manifest.append({
            "name": test["name"],
            "top": test["top"],
            "file_lists": lists,
            "params": params,
            "seed": test["seed"],
            # A plusarg of this build goes ahead of the list's, because the
            # first match wins
            "plusargs": plusargs,
            "timeout": wall_limit(args, test, plusargs),
            "log": str(out / "logs" / f"{test['name']}.log"),
            "result": str(out / "logs" / f"{test['name']}.result"),
            "seconds": str(out / "logs" / f"{test['name']}.seconds"),
        })
    if not manifest:
        return
    if not args.driver.strip():
        for entry in manifest:
            results[entry["name"]] = ("fail", f"no driver for simulator {args.sim}")
        return

    manifest_path = out / "manifest.json"
    manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
    command = shlex.split(args.driver) + [
        str(manifest_path), str(out / "work"),
        "--jobs", str(args.jobs),
        "--timeout", str(max(entry["timeout"] for entry in manifest)),
        "--build-timeout", str(args.build_timeout),
    ]
    with open(out / "driver.log", "w", encoding="utf-8") as log:
        try:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        except OSError as err:
            log.write(f"{err}\n")
            code = None
    for entry in manifest:
        result = Path(entry["result"])
        if result.exists():
            verdict, _, reason = result.read_text(encoding="utf-8").strip().partition(" ")
            results[entry["name"]] = (verdict, reason)
        elif code is None:
            results[entry["name"]] = ("fail", "simulator driver could not start")
        else:
            results[entry["name"]] = ("fail", f"no result (driver exit {code}, see {out}/driver.log)")


def watchdog_default(tb_source):
    """Cycle budget of a top-level test that gives no +MAX_CYCLES, or None."""
    try:
        match = WATCHDOG_RE.search(Path(tb_source).read_text(encoding="utf-8"))
    except OSError:
        return None
    return int(match.group(2)) if match else None


def wall_limit(args, test, plusargs):
    """Seconds a simulator test may take before it counts as hung.

    The cycle watchdog of the top testbench is the check. The wall limit only
    ends a hung run, so it is the cycle budget at the slowest speed measured,
    times a wide margin. Tests without a cycle watchdog keep --timeout."""
    if test["kind"] != "top" or not args.cycle_rate:
        return args.timeout
    cycles = next((int(m.group(1)) for m in map(MAX_CYCLES_RE.match, plusargs) if m), None)
    if cycles is None:
        cycles = args.watchdog
    if cycles is None:
        return args.timeout
    return max(args.timeout, math.ceil(args.timeout_margin * cycles / args.cycle_rate))


def split_parts(tests, durations, count):
    """Deal the tests into count parts of about equal time, longest first,
    each to the part with the least time so far. The tests of one unit
    testbench stay together, so that each part builds only the testbenches
    it runs, and such a group also counts the build time recorded as
    build:<top>. A test with no recorded time counts as the longest one."""
    longest = max((seconds for name, seconds in durations.items()
                   if not name.startswith("build:")), default=1)
    groups = {}
    for test in tests:
        key = test["top"] if test["kind"].startswith("unit:") else test["name"]
        groups.setdefault(key, []).append(test)
    loads = [0] * count
    parts = [set() for _ in range(count)]
    times = {}
    for key, members in groups.items():
        times[key] = sum(durations.get(t["name"], longest) for t in members)
        if members[0]["kind"].startswith("unit:"):
            times[key] += durations.get(f"build:{key}", 0)
    for key in sorted(groups, key=lambda k: (-times[k], k)):
        index = loads.index(min(loads))
        loads[index] += times[key]
        parts[index].update(t["name"] for t in groups[key])
    return parts


def unit_params(test, params):
    """The build parameters that a unit testbench's top module declares."""
    source = Path(test["tb_list"]).parent / f"{test['top']}.sv"
    try:
        text = source.read_text(encoding="utf-8")
    except OSError:
        return []
    start = re.search(r"\bmodule\s+{}\b\s*(;)?".format(re.escape(test["top"])), text)
    if not start:
        return []
    # A top without a header list takes the parameters of its body
    rest = text[start.start():]
    header = rest.split("endmodule", 1)[0] if start.group(1) else rest.split(");", 1)[0]
    return [p for p in params if re.search(PARAM_DECL_RE.format(re.escape(p.split("=")[0])), header)]


def same_as_default(args, test):
    """True when a unit or Python test would repeat its run on the default build."""
    if not args.default_build or args.default_build == args.build:
        return False
    if test["name"] in args.build_plusargs:
        return False
    # A script takes no build parameter
    if test["kind"] == "py":
        return True
    return (test["kind"].startswith("unit:") and args.rtl == args.default_rtl
            and unit_params(test, args.param) == unit_params(test, args.default_param))


def read_durations(path):
    durations = {}
    if path and os.path.exists(path):
        for _, line in read_lines(path):
            words = line.split()
            if len(words) == 2 and words[1].isdigit():
                durations[words[0]] = int(words[1])
    return durations


def longest_first(tests, durations):
    """Start the longest tests first so that a run does not end on one of them.
    A test with no recorded time counts as long."""
    return sorted(tests, key=lambda t: -durations.get(t["name"], 10 ** 6))


def parse_build_plusargs(words):
    plusargs = {}
    errors = []
    for word in words:
        for item in word.split():
            name, _, plusarg = item.partition(":")
            if not plusarg.startswith("+"):
                errors.append(("--build-plusarg", f"expected <test>:+<arg>, got {item!r}"))
                continue
            plusargs.setdefault(name, []).append(plusarg)
    return plusargs, errors


def matches(test, pattern):
    """A pattern with a colon matches the kind (unit:*), any other the name."""
    return fnmatch.fnmatchcase(test["kind"] if ":" in pattern else test["name"], pattern)


def select_tests(tests, patterns):
    """Keep the tests that match one of the patterns, in list order."""
    if not patterns:
        return tests, []
    kept = [t for t in tests if any(matches(t, p) for p in patterns)]
    unmatched = [p for p in patterns if not any(matches(t, p) for t in tests)]
    return kept, unmatched


def run_python(args, test):
    out = Path(args.out) / "logs"
    log_path = out / f"{test['name']}.log"
    env = dict(os.environ, SEED=str(test["seed"]), TEST=test["name"])
    command = [args.python] + test["args"]
    start = time.monotonic()
    verdict = python_verdict(args, command, env, log_path)
    (out / f"{test['name']}.seconds").write_text(f"{time.monotonic() - start:.0f}\n",
                                                 encoding="utf-8")
    return verdict


def python_verdict(args, command, env, log_path):
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env,
                                  timeout=args.timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return ("fail", f"timed out after {args.timeout} s")
        except OSError as err:
            return ("fail", str(err))
    return ("pass", "") if code == 0 else ("fail", f"exit status {code}")


def first_errors(path, count=5):
    lines = []
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if line.startswith("$ "):
                    continue
                if re.search(r"error|fatal|assert|fail", line, re.IGNORECASE):
                    lines.append(line.rstrip())
                    if len(lines) == count:
                        break
    except OSError:
        pass
    return lines


def measurements(path):
    found = []
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = MEASURE_RE.match(line)
                if match:
                    found.append(match.groups())
    except OSError:
        pass
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--driver", default="")
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--top-plusarg", action="append", default=[])
    parser.add_argument("--python", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--only", action="append", default=[],
                        help="run only the tests whose names match these patterns")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave out the tests whose names match these patterns")
    parser.add_argument("--build-plusarg", action="append", default=[],
                        help="<test>:+<arg> given to that test on this build only")
    parser.add_argument("--default-build",
                        help="skip the tests whose run here equals theirs on this build")
    parser.add_argument("--default-rtl", action="append", default=[])
    parser.add_argument("--default-param", action="append", default=[])
    parser.add_argument("--durations",
                        help="test times of an earlier run, to start the longest first")
    parser.add_argument("--cycle-rate", type=float, default=0,
                        help="slowest simulator speed in cycles per second; with it a "
                        "top-level test's wall limit follows its cycle budget")
    parser.add_argument("--timeout-margin", type=float, default=4,
                        help="wall limit over the cycle budget's time at --cycle-rate")
    parser.add_argument("--watchdog-source", default="dv/tb/cla_tb.sv",
                        help="top testbench that holds the default cycle watchdog")
    parser.add_argument("--part", default="",
                        help="k/n: run only the k-th of n parts of equal recorded time")
    args = parser.parse_args()
    args.build_plusargs, plusarg_errors = parse_build_plusargs(args.build_plusarg)
    args.watchdog = watchdog_default(args.watchdog_source) if args.cycle_rate else None

    out = Path(args.out)
    (out / "logs").mkdir(parents=True, exist_ok=True)
    for stale in (out / "logs").glob("*"):
        stale.unlink()

    if not os.path.exists(args.list):
        print(f"FAIL {args.list} is missing")
        print("0 passed, 1 failed")
        return 1
    tests, errors = parse_tests(args.list)
    listed = {t["name"] for t in tests}
    tests, unmatched = select_tests(tests, [p for word in args.only for p in word.split()])
    errors += [(args.list, f"no test matches {pattern!r}") for pattern in unmatched]
    skip_patterns = [p for word in args.skip for p in word.split()]
    skipped = [t["name"] for t in tests if any(matches(t, p) for p in skip_patterns)]
    tests = [t for t in tests if t["name"] not in skipped]
    for name in skipped:
        print(f"SKIP  {name}  (left out of this build's run by --skip)")
    repeats = [t["name"] for t in tests if same_as_default(args, t)]
    tests = [t for t in tests if t["name"] not in repeats]
    for name in repeats:
        print(f"SKIP  {name}  (same sources, parameters and seed as on {args.default_build})")
    skipped += repeats
    errors += plusarg_errors
    errors += [("--build-plusarg", f"no test {name} in {args.list}")
               for name in args.build_plusargs if name not in listed]
    known, known_errors = parse_known(args.known, args.build, args.sim)
    errors += known_errors
    if args.cycle_rate and args.watchdog is None:
        errors.append((args.watchdog_source, "no default of the cycle watchdog found"))
    durations = read_durations(args.durations)
    part = re.match(r"^(\d+)/(\d+)$", args.part)
    if args.part and not (part and 1 <= int(part.group(1)) <= int(part.group(2))):
        errors.append(("--part", f"expected k/n with 1 <= k <= n, got {args.part!r}"))
    elif part:
        number, count = int(part.group(1)), int(part.group(2))
        kept = split_parts(tests, durations, count)[number - 1]
        print(f"{len(tests) - len(kept)} tests left to the other parts of {count}")
        tests = [t for t in tests if t["name"] in kept]
    part_note = f", part {args.part}" if part else ""
    print(f"Running {len(tests)} tests on {args.build} with {args.sim}{part_note}", flush=True)
    start = time.monotonic()

    results = {}
    run_driver(args, longest_first([t for t in tests if t["kind"] != "py"], durations), results)
    python_tests = [t for t in tests if t["kind"] == "py"]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, verdict in zip(python_tests, pool.map(lambda t: run_python(args, t),
                                                        python_tests)):
            results[test["name"]] = verdict

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    summary = []
    for where, message in errors:
        counts["FAIL"] += 1
        print(f"FAIL  {where}  ({message})")
        summary.append(f"FAIL {where} {message}")
    for test in tests:
        name = test["name"]
        verdict, reason = results.get(name, ("fail", "not run"))
        log = out / "logs" / f"{name}.log"
        if verdict == "pass":
            status = "XPASS" if name in known else "PASS"
            note = "  (listed as a known failure)" if name in known else ""
        else:
            status = "XFAIL" if name in known else "FAIL"
            note = f"  ({reason}; known: {known[name]})" if name in known else f"  ({reason})"
        counts[status] += 1
        print(f"{status:5} {name}{note}", flush=True)
        if status == "FAIL":
            print(f"      log: {log}")
            for line in first_errors(log):
                print(f"      {line}")
        summary.append(f"{status} {name} {reason}".rstrip())
    (out / "results.txt").write_text("\n".join(summary) + "\n", encoding="utf-8")

    # Equal values from several tests print once, and a value from a failed
    # test is marked as such
    grouped = {}
    for test in tests:
        passed = results.get(test["name"], ("fail", ""))[0] == "pass"
        for name, value in measurements(out / "logs" / f"{test['name']}.log"):
            grouped.setdefault((name, value, passed), []).append(test["name"])
    found = []
    for (name, value, passed), names in grouped.items():
        notes = [f"+{len(names) - 1} more"] if len(names) > 1 else []
        notes += [] if passed else ["failed"]
        mark = f" ({', '.join(notes)})" if notes else ""
        found.append(f"MEASURE {name} {value} build={args.build} test={names[0]}{mark}")
    if found:
        print("Measurements")
        for line in found:
            print(line)
    (out / "measurements.txt").write_text("".join(f"{line}\n" for line in found),
                                          encoding="utf-8")

    seconds = {}
    for test in tests:
        try:
            seconds[test["name"]] = int(float(
                (out / "logs" / f"{test['name']}.seconds").read_text(encoding="utf-8")))
        except (OSError, ValueError):
            pass
    ranked = sorted(seconds.items(), key=lambda item: -item[1])
    (out / "durations.txt").write_text("".join(f"{name} {value}\n" for name, value in ranked),
                                       encoding="utf-8")
    if ranked:
        print("Longest tests: " + ", ".join(f"{name} {value} s" for name, value in ranked[:5]))

    if not tests and not errors:
        print(f"FAIL  {args.list} lists no test")
        counts["FAIL"] += 1
    print(f"Wall time {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    if skipped:
        print(f"{len(skipped)} tests skipped on this build")
    if counts["XFAIL"] or counts["XPASS"]:
        print(f"{counts['XFAIL']} known failures, {counts['XPASS']} unexpected passes")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
