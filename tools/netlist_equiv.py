#!/usr/bin/env python3
"""Prove a netlist of the whole block equal to its RTL with eqcheck."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

VERDICT_RE = re.compile(r"Verdict: (.*)$", re.MULTILINE)


def run(command, log, cwd, timeout):
    with open(log, "w", encoding="utf-8") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimed out after {timeout} s\n")
            return None


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", help="stages folder of the synthesis run")
    parser.add_argument("--lib", action="append", default=[], help="cell library")
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--name", default="netlist")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--threads", type=int, default=1)
    args = parser.parse_args()

    def answer(ok, text):
        print(f"{'PASS' if ok else 'FAIL'} equivalence {args.name} ({text})", flush=True)
        return 0 if ok else 1

    libs = [Path(lib).resolve() for lib in args.lib + args.macro_lib]
    missing = [str(path) for path in libs + [Path(args.netlist), Path(args.rtl)]
               if not path.is_file()]
    if args.stages and not Path(args.stages).is_dir():
        missing.append(args.stages)
    if missing:
        return answer(False, f"missing {missing[0]}")

    # eqcheck refuses inputs reached through a link or lying in its own folder
    work = Path(args.work).resolve()
    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copyfile(args.netlist, inputs / "net.v")
    if args.stages:
        shutil.copytree(args.stages, inputs / "stages")

    # Reference of the RTL, with the macros as boxes at their pins
    command = ["gatesyn", "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "findings.txt")]
    command += [word for param in args.param for word in ("-G", param)]
    command += [word for define in args.define for word in ("-D", define)]
    command += [word for lib in args.macro_lib for word in ("--lib", str(Path(lib).resolve()))]
    code = run(command + ["-f", args.rtl], work / "ref.log", Path.cwd(), args.timeout)
    if code != 0:
        return answer(False, f"reference not written, log {work / 'ref.log'}")

    # Registers are free, because synthesis merges and drops them, and each
    # x of the reference must hold for every value it can take
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['i_clk']",
        "report_json: report.json",
        f"budget_wall_s: {args.timeout}",
        f"threads: {args.threads}",
    ]
    if args.stages:
        job.append("hints: ['in/stages']")
    (work / "job.yaml").write_text("\n".join(job) + "\n", encoding="utf-8")
    code = run(["eqcheck", "--config", "job.yaml"], work / "eqcheck.log", work,
               args.timeout + 120)
    text = (work / "eqcheck.log").read_text(encoding="utf-8", errors="replace")
    verdicts = VERDICT_RE.findall(text)
    verdict = verdicts[-1].strip() if verdicts else "no verdict line"
    if code == 0:
        return answer(True, verdict[:160])
    status = "timed out" if code is None else f"exit {code}"
    return answer(False, f"{status}, {verdict[:160]}, log {work / 'eqcheck.log'}")


if __name__ == "__main__":
    sys.exit(main())
