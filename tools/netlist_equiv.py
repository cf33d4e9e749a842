#!/usr/bin/env python3
"""Prove a netlist of the whole block equal to its RTL with eqcheck."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

VERDICT_RE = re.compile(r"Verdict: (.*)$", re.MULTILINE)
PLANT_RE = re.compile(r"^\s*(AND2x[0-9]+_ASAP7_75t_[RLS])\s+(\S+)\s*\(", re.MULTILINE)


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


def plant_fault(text, instance):
    for match in PLANT_RE.finditer(text):
        if not instance or match.group(2).lstrip("\\") == instance:
            break
    else:
        return text, None
    cell, name = match.group(1), match.group(2)
    faulty = cell.replace("AND2", "OR2", 1)
    text = text[:match.start(1)] + faulty + text[match.end(1):]
    return text, f"{name} {cell} -> {faulty}"


def add_stage(stages, netlist):
    """Append the synthesized netlist to the stages, so the search steps from
    the last stage of synthesis to it and then to the routed netlist."""
    shutil.copyfile(netlist, stages / "synthesized.v")
    hints = stages / "hints.lec"
    lines = hints.read_text(encoding="utf-8").splitlines()
    top = None
    for index, line in enumerate(lines):
        words = line.split()
        if words[:1] == ["middle"]:
            top = words[3]
        elif words[:1] == ["guide"]:
            lines[index] = line + " synthesized"
    guides = [line for line in lines if line.startswith("guide ")]
    if top is None or len(guides) != 1:
        raise SystemExit(f"unexpected form of {hints}")
    lines.insert(lines.index(guides[0]), f"middle synthesized synthesized.v {top}")
    hints.write_text("\n".join(lines) + "\n", encoding="utf-8")


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", help="stages folder of the synthesis run")
    parser.add_argument("--after", help="netlist of synthesis, a last stage before the netlist")
    parser.add_argument("--golden", help="a netlist to prove against, register by register, "
                        "in place of the RTL")
    parser.add_argument("--plant", nargs="?", const="", metavar="INSTANCE",
                        help="turn an AND2 cell (the first, unless named) into an OR2 in a copy "
                        "of the netlist and expect a difference")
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
    missing += [name for name in (args.golden, args.after) if name and not Path(name).is_file()]
    if args.after and not args.stages:
        return answer(False, "--after needs --stages")
    if missing:
        return answer(False, f"missing {missing[0]}")

    # eqcheck refuses inputs reached through a link or lying in its own folder
    work = Path(args.work).resolve()
    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    text = Path(args.netlist).read_text(encoding="utf-8")
    if args.plant is not None:
        text, planted = plant_fault(text, args.plant)
        if planted is None:
            return answer(False, "no cell to change for the planted fault")
        print(f"planted fault: {planted} in a copy of {args.netlist}", flush=True)
    (inputs / "net.v").write_text(text, encoding="utf-8")
    if args.stages:
        shutil.copytree(args.stages, inputs / "stages")
    if args.after:
        add_stage(inputs / "stages", Path(args.after))

    if args.golden:
        return against_netlist(args, work, inputs, libs, answer)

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
    return check(args, work, job, answer)


def against_netlist(args, work, inputs, libs, answer):
    """Both netlists hold the same registers under the same names, so the
    registers are paired one to one and every difference is a real one."""
    shutil.copyfile(args.golden, inputs / "golden.v")
    job = [
        "input_paths: ['in/golden.v', 'in/net.v']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libs)}",
        "registers: paired",
        "clock: ['i_clk']",
        "report_json: report.json",
        f"budget_wall_s: {args.timeout}",
        f"threads: {args.threads}",
    ]
    return check(args, work, job, answer)


def check(args, work, job, answer):
    (work / "job.yaml").write_text("\n".join(job) + "\n", encoding="utf-8")
    code = run(["eqcheck", "--config", "job.yaml"], work / "eqcheck.log", work,
               args.timeout + 120)
    text = (work / "eqcheck.log").read_text(encoding="utf-8", errors="replace")
    verdicts = VERDICT_RE.findall(text)
    verdict = verdicts[-1].strip() if verdicts else "no verdict line"
    status = "timed out" if code is None else f"exit {code}"
    if args.plant is not None:
        # Only a difference found passes here. No answer is a failure too.
        found = code == 1
        return answer(found, f"planted fault {'found' if found else 'not found'}, {status}, "
                      f"{verdict[:160]}, log {work / 'eqcheck.log'}")
    if code == 0:
        return answer(True, verdict[:160])
    return answer(False, f"{status}, {verdict[:160]}, log {work / 'eqcheck.log'}")


if __name__ == "__main__":
    sys.exit(main())
