#!/usr/bin/env python3
"""Run every mutant of the active units against its test."""

import argparse
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import regress  # noqa: E402

MAX_WAIVERS = 2


def read_table(path):
    units = {}
    rows = []
    errors = []
    for number, text in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "unit" and len(fields) == 3 and fields[2] in ("active", "inactive"):
            units[fields[1]] = fields[2] == "active"
        elif fields[0] == "id":
            continue
        elif len(fields) == 9 and re.match(r"^m\d+$", fields[0]):
            keys = ["id", "unit", "where", "kind", "operator", "test", "waiver", "old", "new"]
            rows.append(dict(zip(keys, fields)))
        else:
            errors.append(f"{path}:{number}: cannot read this line")
    return units, rows, errors


def flatten(file_list, seen=None):
    """The source files and options of a file list, with nested lists expanded."""
    seen = seen or set()
    entries = []
    for text in (ROOT / file_list).read_text(encoding="utf-8").splitlines():
        text = re.sub(r"(#|//).*", "", text).strip()
        if not text:
            continue
        if text.startswith("-f "):
            nested = text[3:].strip()
            if nested not in seen:
                seen.add(nested)
                entries += flatten(nested, seen)
        else:
            entries.append(text)
    return entries


def make_mutant(row, out, rtl_list):
    """Copy the RTL, change one line and write the copy's file list."""
    path, number = row["where"].rsplit(":", 1)
    lines = (ROOT / path).read_text(encoding="utf-8").splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved; it counts only if its text is still unique
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None, "its line is gone"
        index = matches[0]
    if row["old"] not in lines[index]:
        return None, "its line is gone"

    work = out / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    (work / path).write_text("".join(lines), encoding="utf-8")

    copy = work.relative_to(ROOT)
    entries = []
    for entry in flatten(rtl_list):
        if entry.startswith("rtl/"):
            entry = f"{copy}/{entry}"
        elif entry.startswith("+incdir+rtl/"):
            entry = f"+incdir+{copy}/{entry[len('+incdir+'):]}"
        entries.append(entry)
    mutant_list = work / "rtl.f"
    mutant_list.write_text("\n".join(entries) + "\n", encoding="utf-8")
    return str(mutant_list.relative_to(ROOT)), f"line {index + 1}"


def proof_runs(test):
    """Parameter sets of a proof named in the test column, as in equiv:A=1;A=2."""
    if test == "equiv":
        return [[]]
    if not test.startswith("equiv:"):
        return None
    runs = [[p for p in part.split(",") if p] for part in test[len("equiv:"):].split(";")]
    if not runs or any(not run or not all(re.match(r"^[A-Z_][A-Z0-9_]*=\d+$", p) for p in run)
                       for run in runs):
        return None
    return runs


def prove_equivalent(row, out, rtl_list, mutant_list, prover, timeout):
    """Prove the changed module equal to the original at each parameter set."""
    module = Path(row["where"].rsplit(":", 1)[0]).stem
    proved = []
    for params in proof_runs(row["test"]):
        label = ",".join(params) or "defaults"
        work = out / row["id"] / ("equiv_" + re.sub(r"[^A-Za-z0-9]+", "_", label))
        command = shlex.split(prover) + ["--top", module, "--gold", rtl_list,
                                         "--gate", mutant_list, "--work", str(work),
                                         "--timeout", str(timeout)]
        command += [word for param in params for word in ("--param", param)]
        try:
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                    timeout=2 * timeout + 120, check=False)
            answer = (result.stdout.strip().splitlines() or ["no answer"])[-1]
            code = result.returncode
        except (subprocess.TimeoutExpired, OSError) as err:
            answer, code = f"no answer ({type(err).__name__})", None
        (out / "logs" / f"{row['id']}_{label}.equiv").write_text(
            " ".join(command) + "\n" + answer + "\n", encoding="utf-8")
        if code != 0 or not answer.startswith("equal"):
            return False, f"{module} at {label}: {answer}"
        proved.append(label)
    return True, f"{module} proved unchanged at {'; '.join(proved)}"


def select(rows, units, ids, unit_names, per_unit=0):
    """Active rows, narrowed to the ids and units asked for, and to the first
    per_unit rows of each unit when that is set."""
    chosen = [row for row in rows if units.get(row["unit"], False)]
    problems = []
    if ids:
        unknown = sorted(set(ids) - {row["id"] for row in rows})
        problems += [f"no row {name} in the table" for name in unknown]
        chosen = [row for row in chosen if row["id"] in ids]
    if unit_names:
        unknown = sorted(set(unit_names) - set(units))
        problems += [f"no unit {name} in the table" for name in unknown]
        chosen = [row for row in chosen if row["unit"] in unit_names]
    if per_unit > 0:
        taken = {}
        kept = []
        for row in chosen:
            taken[row["unit"]] = taken.get(row["unit"], 0) + 1
            if taken[row["unit"]] <= per_unit:
                kept.append(row)
        chosen = kept
    return chosen, problems


def verdict_of(row, verdict, base, proof):
    """Row status and whether it counts as caught."""
    if proof is not None:
        proved, note = proof
        if row["waiver"] != "equivalent":
            return "ERROR (a proof in the test column needs the waiver 'equivalent')", False
        return (f"EQUIVALENT ({note})", True) if proved else (f"SURVIVED ({note})", False)
    if verdict.startswith("gone"):
        return f"GONE ({verdict[5:]}; take the row out of the table)", False
    if verdict.startswith("fail no") or "argument holds a blank" in verdict:
        return f"ERROR ({verdict[5:]})", False
    if row["waiver"] == "equivalent":
        return "ERROR (an equivalent row must name its proof in the test column)", False
    if base != "pass":
        return f"UNCHECKED ({row['test']} fails without the mutant)", False
    if verdict == "pass" and row["waiver"]:
        return f"WAIVED ({row['waiver']})", True
    if verdict == "pass":
        return f"SURVIVED {row['test']}", False
    if "could not be built" in verdict:
        return "NO-BUILD (no kill; take the row out of the table)", False
    if "timed out" in verdict:
        return f"TIMEOUT {row['test']} ({verdict[5:]}, no kill)", False
    return f"KILLED by {row['test']} ({verdict[5:]})", True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the build")
    parser.add_argument("--macros", required=True)
    parser.add_argument("--driver", required=True)
    parser.add_argument("--prover", default=f"{sys.executable} tools/equiv.py",
                        help="command that proves a changed module equal to the original")
    parser.add_argument("--out", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--top-plusarg", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--proof-timeout", type=int, default=900)
    parser.add_argument("--ids", default=os.environ.get("MUTANT_IDS", ""),
                        help="comma-separated row ids to run (default all)")
    parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""),
                        help="comma-separated units to run (default all active)")
    parser.add_argument("--per-unit", type=int, default=0,
                        help="run only the first N rows of each unit (default all)")
    args = parser.parse_args()

    out = (ROOT / args.out).resolve()
    shutil.rmtree(out, ignore_errors=True)
    (out / "logs").mkdir(parents=True)
    units, rows, errors = read_table(Path(args.table))
    tests, test_errors = regress.parse_tests(args.tests)
    tests = {test["name"]: test for test in tests}
    ids = {name for name in args.ids.split(",") if name}
    unit_names = {name for name in args.units.split(",") if name}
    active, problems = select(rows, units, ids, unit_names, args.per_unit)
    checks_failed = 0
    for message in errors + [f"{where}: {message}" for where, message in test_errors] + problems:
        print(f"FAIL {message}")
        checks_failed += 1

    partial = bool(ids or unit_names or args.per_unit > 0)
    print(f"Running {len(active)} mutants of {sum(units.values())} active units "
          f"({len(rows)} rows in the table{', a partial run' if partial else ''})", flush=True)
    for row in rows:
        if not units.get(row["unit"], False) and (row["id"] in ids or row["unit"] in unit_names):
            print(f"{row['id']} {row['unit']:10} {row['where']:34} INACTIVE (unit not active)")

    def entry(name, test, rtl_list):
        plusargs = [f"+TEST={test['name']}", f"+SEED={test['seed']}"] + test["args"]
        if test["kind"] == "top":
            plusargs += args.top_plusarg
        return {
            "name": name,
            "top": test["top"],
            "file_lists": [rtl_list, args.macros, test["tb_list"]],
            "params": args.param if test["kind"] == "top" else [],
            "seed": test["seed"],
            "plusargs": plusargs,
            "log": str(out / "logs" / f"{name}.log"),
            "result": str(out / "logs" / f"{name}.result"),
        }

    # Copies first, then the proofs beside the simulator runs
    manifest = []
    verdicts = {}
    to_prove = []
    for row in active:
        is_proof = proof_runs(row["test"]) is not None
        if row["test"].startswith("equiv") and not is_proof:
            verdicts[row["id"]] = f"fail no proof can be read from {row['test']!r}"
            continue
        if not is_proof and (row["test"] not in tests or tests[row["test"]]["kind"] == "py"):
            continue
        mutant_list, note = make_mutant(row, out, args.rtl)
        if mutant_list is None:
            verdicts[row["id"]] = f"gone {note}"
        elif is_proof:
            to_prove.append((row, mutant_list))
        else:
            manifest.append(entry(row["id"], tests[row["test"]], mutant_list))

    # The unchanged RTL must pass every test used, or no kill means anything
    base_names = sorted({row["test"] for row in active if not row["test"].startswith("equiv")})
    for name in base_names:
        if name not in tests or tests[name]["kind"] == "py":
            verdicts[f"base_{name}"] = f"fail no simulator test {name} in {args.tests}"
        else:
            manifest.insert(0, entry(f"base_{name}", tests[name], args.rtl))

    # Proofs share the machine with the simulator, so they take half the jobs and
    # the simulator the rest. On a single job they run first.
    proofs = {}
    provers = max(1, args.jobs // 2)
    prover_pool = ThreadPoolExecutor(max_workers=provers)
    for row, mutant_list in to_prove:
        proofs[row["id"]] = prover_pool.submit(prove_equivalent, row, out, args.rtl, mutant_list,
                                               args.prover, args.proof_timeout)
    batch_jobs = args.jobs
    if to_prove and args.jobs < 2:
        prover_pool.shutdown(wait=True)
    elif to_prove:
        batch_jobs = args.jobs - provers
    if manifest:
        manifest_path = out / "manifest.json"
        manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
        command = shlex.split(args.driver) + [str(manifest_path), str(out / "work"),
                                              "--jobs", str(batch_jobs),
                                              "--timeout", str(args.timeout),
                                              "--build-timeout", str(args.timeout)]
        with open(out / "driver.log", "w", encoding="utf-8") as log:
            subprocess.call(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        for item in manifest:
            result = Path(item["result"])
            verdicts[item["name"]] = result.read_text(encoding="utf-8").strip() \
                if result.exists() else "fail no result from the simulator driver"
    prover_pool.shutdown(wait=True)
    proofs = {name: job.result() for name, job in proofs.items()}

    for name in base_names:
        if verdicts[f"base_{name}"] != "pass":
            print(f"FAIL {name} fails on the unchanged RTL ({verdicts[f'base_{name}']})")
            checks_failed += 1

    # Waivers count over the whole table, whatever part of it ran
    waivers = [row["id"] for row in rows if row["waiver"] and row["waiver"] != "equivalent"]
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL {len(waivers)} waived rows ({', '.join(waivers)}), "
              f"at most {MAX_WAIVERS} are allowed")
        checks_failed += 1

    tally = {}
    caught_rows = 0
    lines = []
    for row in active:
        verdict = verdicts.get(row["id"], f"fail no simulator test {row['test']}")
        base = verdicts.get(f"base_{row['test']}", "")
        status, caught = verdict_of(row, verdict, base, proofs.get(row["id"]))
        kind = status.split(" ", 1)[0]
        tally[kind] = tally.get(kind, 0) + 1
        caught_rows += caught
        line = f"{row['id']} {row['unit']:10} {row['where']:34} {status}"
        lines.append(line)
        print(line, flush=True)
    (out / "results.txt").write_text("\n".join(lines) + "\n", encoding="utf-8")

    if not active:
        print("FAIL no mutant was run")
        checks_failed += 1
    failed_rows = len(active) - caught_rows
    summary = ", ".join(f"{count} {kind.lower()}" for kind, count in sorted(tally.items()))
    verdict = "FAIL" if failed_rows or checks_failed else "PASS"
    print(f"{verdict} mutants ({summary or 'no rows'} of {len(active)} rows run"
          f"{', partial run' if partial else ''})")
    print(f"mutants: {caught_rows} passed, {failed_rows + checks_failed} failed")
    return 1 if verdict == "FAIL" else 0


if __name__ == "__main__":
    sys.exit(main())
