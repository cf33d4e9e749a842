#!/usr/bin/env python3
"""Run top-level tests on a netlist of the block in Poppy, from unknown values."""

import argparse
import glob
import os
import re
import subprocess
import sys
from pathlib import Path

ERROR_RE = re.compile(r"^(ERROR|FATAL):", re.MULTILINE)
KNOWN_RE = re.compile(r"^control outputs: (\d+) edges checked, (\d+) with an unknown value$",
                      re.MULTILINE)
MODULE_RE = re.compile(r"^(\s*module\s+)cla_top\b", re.MULTILINE)


def test_seeds(test_list):
    seeds = {}
    for line in Path(test_list).read_text(encoding="utf-8").splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 3:
            seeds[words[0]] = (words[1], words[2], words[3:])
    return seeds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--name", default="", help="netlist named in the result lines")
    parser.add_argument("--cells", required=True, help="folder of the kit's cell models")
    parser.add_argument("--packages", action="append", default=[], help="RTL packages")
    parser.add_argument("--macros", required=True, help="file list of the macro models")
    parser.add_argument("--wrapper", required=True)
    parser.add_argument("--tb", required=True, help="file list of the testbench")
    parser.add_argument("--tests", required=True, help="test list")
    parser.add_argument("--test", action="append", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    label = f"gate-level {args.name}" if args.name else "gate-level"
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    cells = sorted(glob.glob(os.path.join(args.cells, "*RVT*.v")))
    empty = Path(args.cells) / "empty.v"
    missing = [p for p in [args.netlist, args.macros, args.wrapper, args.tb, str(empty)]
               + args.packages if not Path(p).exists()]
    if missing or not cells:
        print(f"FAIL {label} run (missing {missing[0] if missing else 'cell models'})")
        return 1

    # The netlist's top is renamed, so that the wrapper takes the testbench's
    # parameters and checks the outputs
    text = Path(args.netlist).read_text(encoding="utf-8")
    text, renamed = MODULE_RE.subn(r"\1cla_top_netlist", text, count=1)
    if renamed != 1:
        print(f"FAIL {label} run (no module cla_top in {args.netlist})")
        return 1
    netlist = out / "cla_top_netlist.v"
    netlist.write_text(text, encoding="utf-8")

    file_list = out / "gates.f"
    lines = [f"+define+{define}" for define in args.define]
    lines += args.packages + [str(netlist), str(empty)] + cells
    lines += ["-f " + args.macros, args.wrapper, "-f " + args.tb]
    file_list.write_text("\n".join(lines) + "\n", encoding="utf-8")

    seeds = test_seeds(args.tests)
    failed = 0
    for test in args.test:
        if test not in seeds or seeds[test][0] != "top":
            print(f"FAIL {label} {test} (not a top-level test of {args.tests})")
            failed += 1
            continue
        _, seed, extra = seeds[test]
        log = out / f"{test}.log"
        command = ["poppy", "sim", "-nospecify", "--threads", "1", "-f", str(file_list),
                   "--top", "cla_tb", "--seed", seed]
        command += [word for param in args.param for word in ("-G", param)]
        command += [f"+TEST={test}", f"+SEED={seed}"] + extra + args.plusarg
        with open(log, "w", encoding="utf-8") as stream:
            stream.write("$ " + " ".join(command) + "\n")
            stream.flush()
            try:
                code = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT,
                                      timeout=args.timeout, check=False).returncode
            except subprocess.TimeoutExpired:
                code = None
        text = log.read_text(encoding="utf-8", errors="replace")
        known = KNOWN_RE.findall(text)
        errors = ERROR_RE.findall(text)
        if code is None:
            reason = f"timed out after {args.timeout} s"
        elif code != 0:
            reason = f"exit {code}"
        elif errors:
            reason = "error lines in the log"
        elif not known:
            reason = "no line of the control output check"
        elif int(known[-1][0]) == 0 or int(known[-1][1]) != 0:
            reason = f"{known[-1][1]} of {known[-1][0]} edges with an unknown control output"
        else:
            print(f"PASS {label} {test} ({known[-1][0]} edges with every control output known)")
            continue
        print(f"FAIL {label} {test} ({reason}, log {log})")
        failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
