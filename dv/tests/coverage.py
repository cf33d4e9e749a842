#!/usr/bin/env python3
"""Merge the coverage data of test runs, report line and branch coverage of rtl/
and check that every listed cover point was reached."""

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path


def read_exclusions(path):
    """Excluded files or functions, each with its reason; a line without a reason is an error.

    An entry is a file pattern, or a file and a function name joined by a colon
    for a constant function that only sets parameters at elaboration.
    """
    patterns = []
    functions = []
    errors = []
    for number, line in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            errors.append(f"{path}:{number}: exclusion {words[0]} gives no reason")
            continue
        target, reason = words
        if ":" in target:
            name, function = target.split(":", 1)
            lines = function_lines(name, function)
            if lines is None:
                errors.append(f"{path}:{number}: no function {function} in {name}")
                continue
            functions.append((name, function, lines, reason))
        else:
            patterns.append((target, reason))
    return patterns, functions, errors


def function_lines(name, function):
    """Lines from the header of a function to its endfunction, or None."""
    try:
        text = Path(name).read_text(encoding="utf-8").splitlines()
    except OSError:
        return None
    header = re.compile(r"\bfunction\b.*\b{}\s*\(".format(re.escape(function)))
    for start, line in enumerate(text, 1):
        if header.search(line):
            for end in range(start, len(text) + 1):
                if re.search(r"\bendfunction\b", text[end - 1]):
                    return range(start, end + 1)
    return None


def points(path):
    """Yield the fields and count of each point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            yield fields, int(count)


def source_lines(fields):
    """The source lines that a point stands for, from its line ranges or its line."""
    lines = set()
    for part in (fields.get("S") or fields.get("l", "")).split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Required cover points as (label, description); a line without one is an error."""
    wanted = []
    errors = []
    for number, line in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            errors.append(f"{path}:{number}: cover point {words[0]} has no description")
            continue
        wanted.append((words[0], words[1]))
    return wanted, errors


def user_counts(path):
    """Hits of each user cover point of a data file, summed over its instances."""
    counts = {}
    for fields, count in points(path):
        if fields.get("page", "").startswith("v_user"):
            label = fields.get("o", "")
            counts[label] = counts.get(label, 0) + count
    return counts


def design_files(prefix, patterns):
    """Source files of the design that must show up in the data."""
    root = Path(prefix)
    names = sorted(str(path) for path in root.rglob("*.sv"))
    return [name for name in names
            if not any(fnmatch.fnmatchcase(name, pattern) for pattern, _ in patterns)]


# Files that belong to a unit other than the one their name gives
UNIT_OF_FILE = {"cla_rule_match": "cla_bkt"}


def unit_of(name):
    """The unit of a design file: common/ for the shared pieces, else cla_<unit>."""
    path = Path(name)
    if path.parent.name == "common":
        return "common"
    stem = path.stem
    return UNIT_OF_FILE.get(stem, "_".join(stem.split("_")[:2]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="folders of test runs, each holding logs/*.dat")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--points", help="cover points that must be reached")
    parser.add_argument("--out", help="folder for the merged data (the first run's by default)")
    args = parser.parse_args()

    out = Path(args.out or args.runs[0])
    out.mkdir(parents=True, exist_ok=True)
    data = sorted(path for run in args.runs for path in (Path(run) / "logs").glob("*.dat"))
    patterns, functions, errors = read_exclusions(args.exclude)
    wanted = []
    if args.points:
        wanted, point_errors = read_points(args.points)
        errors += point_errors
    for error in errors:
        print(f"FAIL {error}")
    if not data:
        print(f"FAIL coverage: no coverage data in {' '.join(args.runs)}")
        return 1

    merged = out / "merged.dat"
    command = [args.verilator_coverage, "--write", str(merged), *map(str, data)]
    if subprocess.call(command, stdout=subprocess.DEVNULL) != 0 or not merged.exists():
        print("FAIL coverage: the merge of the coverage data failed")
        return 1
    subprocess.call([args.verilator_coverage, "--annotate", str(out / "annotated"),
                     str(merged)], stdout=subprocess.DEVNULL)

    # A source line counts as covered when any point on it was hit in any
    # instance, and a branch when any instance took it
    lines = {}
    branches = {}
    for fields, count in points(merged):
        name = fields.get("f", "")
        kind = fields.get("page", "").split("/")[0]
        if not name.startswith(args.prefix) or kind not in ("v_line", "v_branch"):
            continue
        if any(fnmatch.fnmatchcase(name, pattern) for pattern, _ in patterns):
            continue
        if any(name == file and int(fields.get("l", 0)) in lines
               for file, _, lines, _ in functions):
            continue
        for line in source_lines(fields):
            lines[(name, line)] = lines.get((name, line), False) or count > 0
        if kind == "v_branch":
            key = (name, fields.get("l"), fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, False) or count > 0

    per_file = {}
    for kind, table in (("lines", lines), ("branches", branches)):
        for (name, *_), covered in table.items():
            entry = per_file.setdefault(name, {"lines": [0, 0], "branches": [0, 0]})
            entry[kind][0] += covered
            entry[kind][1] += 1

    # Unreached lines and branch points, for the reasons in the documentation
    missed = []
    for (name, line), covered in sorted(lines.items()):
        if not covered:
            missed.append(f"line {name}:{line}")
    for (name, line, number, comment), covered in sorted(
            branches.items(), key=lambda item: (item[0][0], int(item[0][1] or 0), item[0][2] or "")):
        if not covered:
            missed.append(f"branch {name}:{line} {comment}")
    (out / "unreached.txt").write_text("".join(f"{entry}\n" for entry in missed), encoding="utf-8")

    def percent(pair):
        return f"{100.0 * pair[0] / pair[1]:5.1f}%" if pair[1] else "    -"

    report = [f"{'File':34} {'Lines':>17} {'Branches':>17}"]
    for name in sorted(per_file):
        line, branch = per_file[name]["lines"], per_file[name]["branches"]
        report.append(f"{name:34} {line[0]:5}/{line[1]:<5} {percent(line)} "
                      f"{branch[0]:5}/{branch[1]:<5} {percent(branch)}")
    (out / "coverage_by_file.txt").write_text("\n".join(report) + "\n", encoding="utf-8")

    per_unit = {}
    for name, entry in per_file.items():
        unit = per_unit.setdefault(unit_of(name), {"lines": [0, 0], "branches": [0, 0]})
        for kind in ("lines", "branches"):
            unit[kind][0] += entry[kind][0]
            unit[kind][1] += entry[kind][1]
    unit_report = [f"{'Unit':34} {'Lines':>17} {'Branches':>17}"]
    for unit in sorted(per_unit):
        line, branch = per_unit[unit]["lines"], per_unit[unit]["branches"]
        unit_report.append(f"{unit:34} {line[0]:5}/{line[1]:<5} {percent(line)} "
                           f"{branch[0]:5}/{branch[1]:<5} {percent(branch)}")
    (out / "coverage_by_unit.txt").write_text("\n".join(unit_report) + "\n", encoding="utf-8")

    print(f"Coverage of {args.prefix} from {len(data)} runs, merged into {merged}")
    for pattern, reason in patterns:
        print(f"  excluded {pattern}: {reason}")
    for file, function, _, reason in functions:
        print(f"  excluded {file}:{function}: {reason}")
    for line in report + [""] + unit_report:
        print(f"  {line}")
    status = 0 if not errors else 1
    for name in design_files(args.prefix, patterns):
        if name not in per_file:
            print(f"FAIL coverage: no points in {name}")
            status = 1
    print(f"  unreached lines and branches listed in {out / 'unreached.txt'}")

    # Cover points: hits in the merged data, and the tests that reached each
    if wanted:
        hits = user_counts(merged)
        reached_by = {}
        for path in data:
            for label, count in user_counts(path).items():
                if count > 0:
                    reached_by.setdefault(label, []).append(path.stem)
        for label, description in wanted:
            if label not in hits:
                print(f"FAIL cover {label}: not in the coverage data ({description})")
                status = 1
            elif hits[label] == 0:
                print(f"FAIL cover {label}: not reached ({description})")
                status = 1
            else:
                tests = sorted(reached_by.get(label, []))
                print(f"PASS cover {label}: {hits[label]} hits in {len(tests)} tests "
                      f"({' '.join(tests)})")

    for kind in ("lines", "branches"):
        covered = sum(entry[kind][0] for entry in per_file.values())
        total = sum(entry[kind][1] for entry in per_file.values())
        value = 100.0 * covered / total if total else 0.0
        verdict = "PASS" if total and value >= args.min else "FAIL"
        if verdict == "FAIL":
            status = 1
        print(f"{verdict} coverage {kind} {value:.1f}% ({covered} of {total}, "
              f"target {args.min:.0f}%)")
    return status


if __name__ == "__main__":
    sys.exit(main())
