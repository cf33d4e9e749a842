#!/usr/bin/env python3
"""Run every mutant of the active units against its test."""

import argparse
import json
import re
import shlex
import shutil
import subprocess
import sys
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


def prove_equivalent(row, out, rtl_list, jobs, timeout):
    """Prove a surviving mutant's module equal to the original with eqy."""
    path = row["where"].rsplit(":", 1)[0]
    module = Path(path).stem
    sources = [entry for entry in flatten(rtl_list) if entry.startswith("rtl/")]
    work = out / row["id"]

    def design(prefix):
        files = " ".join(str(ROOT / prefix / entry) for entry in sources)
        return f"read_slang -DSYNTHESIS --top {module} {files}\nprep -top {module}\n"

    config = work / "equivalence.eqy"
    config.write_text(f"[gold]\n{design('.')}\n[gate]\n{design(work.relative_to(ROOT))}\n"
                      "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n",
                      encoding="utf-8")
    try:
        command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)]
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout,
                                check=False)
    except (subprocess.TimeoutExpired, OSError) as err:
        return False, f"no equivalence answer ({type(err).__name__})"
    (work / "equivalence.log").write_text(result.stdout + result.stderr, encoding="utf-8")
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return True, f"eqy proves {module} unchanged"
    return False, f"eqy finds {module} changed or gives no answer"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the build")
    parser.add_argument("--macros", required=True)
    parser.add_argument("--driver", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--top-plusarg", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    out = (ROOT / args.out).resolve()
    shutil.rmtree(out, ignore_errors=True)
    (out / "logs").mkdir(parents=True)
    units, rows, errors = read_table(Path(args.table))
    tests, test_errors = regress.parse_tests(args.tests)
    tests = {test["name"]: test for test in tests}
    for message in errors + [f"{where}: {message}" for where, message in test_errors]:
        print(f"FAIL {message}")
    failed = bool(errors or test_errors)

    active = [row for row in rows if units.get(row["unit"], False)]
    print(f"Running {len(active)} mutants of {sum(units.values())} active units "
          f"({len(rows)} rows in the table)", flush=True)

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

    # The unchanged RTL must pass every test used, or no kill means anything
    manifest = []
    verdicts = {}
    for name in sorted({row["test"] for row in active}):
        if name not in tests or tests[name]["kind"] == "py":
            verdicts[f"base_{name}"] = f"fail no simulator test {name} in {args.tests}"
            continue
        manifest.append(entry(f"base_{name}", tests[name], args.rtl))
    for row in active:
        if row["test"] not in tests or tests[row["test"]]["kind"] == "py":
            continue
        mutant_list, note = make_mutant(row, out, args.rtl)
        if mutant_list is None:
            verdicts[row["id"]] = f"gone {note}"
            continue
        manifest.append(entry(row["id"], tests[row["test"]], mutant_list))

    if manifest:
        manifest_path = out / "manifest.json"
        manifest_path.write_text(json.dumps(manifest, indent=1) + "\n", encoding="utf-8")
        command = shlex.split(args.driver) + [str(manifest_path), str(out / "work"),
                                              "--jobs", str(args.jobs),
                                              "--timeout", str(args.timeout),
                                              "--build-timeout", str(args.timeout)]
        with open(out / "driver.log", "w", encoding="utf-8") as log:
            subprocess.call(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        for item in manifest:
            result = Path(item["result"])
            verdicts[item["name"]] = result.read_text(encoding="utf-8").strip() \
                if result.exists() else "fail no result from the simulator driver"

    for name in sorted(n for n in verdicts if n.startswith("base_")):
        if verdicts[name] != "pass":
            print(f"FAIL {name[5:]} fails on the unchanged RTL ({verdicts[name]})")
            failed = True

    killed = survived = waived = 0
    for row in active:
        verdict = verdicts.get(row["id"], f"fail no simulator test {row['test']}")
        base = verdicts.get(f"base_{row['test']}", "")
        if verdict.startswith("gone"):
            status = f"GONE ({verdict[5:]}; take the row out of the table)"
        elif base != "pass":
            status = f"UNCHECKED ({row['test']} fails without the mutant)"
        elif verdict == "pass" and row["waiver"] == "equivalent":
            proved, note = prove_equivalent(row, out, args.rtl, args.jobs, args.timeout)
            status = f"EQUIVALENT ({note})" if proved else f"SURVIVED {row['test']} ({note})"
            survived += not proved
        elif verdict == "pass" and row["waiver"]:
            status = f"WAIVED ({row['waiver']})"
            waived += 1
        elif verdict == "pass":
            status = f"SURVIVED {row['test']}"
            survived += 1
        elif "could not be built" in verdict:
            status = "NO-BUILD (take the row out of the table)"
        elif "timed out" in verdict:
            status = f"TIMEOUT {row['test']} ({verdict[5:]}, no kill)"
        elif verdict.startswith("fail no"):
            status = f"ERROR ({verdict[5:]})"
        else:
            status = f"KILLED by {row['test']}"
            killed += 1
        failed |= not status.startswith(("KILLED", "WAIVED", "EQUIVALENT"))
        print(f"{row['id']} {row['unit']:10} {row['where']:34} {status}", flush=True)

    if waived > MAX_WAIVERS:
        print(f"FAIL {waived} waivers, at most {MAX_WAIVERS} are allowed")
        failed = True
    summary = f"{killed} killed, {survived} survived, {waived} waived of {len(active)}"
    print(f"{'FAIL' if failed or not active else 'PASS'} mutants ({summary})")
    return 1 if failed or not active else 0


if __name__ == "__main__":
    sys.exit(main())
