#!/usr/bin/env python3
"""Prove a changed copy of one module equal to the original RTL with eqcheck."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]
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
    parser.add_argument("--gold", required=True, help="file list of the original RTL")
    parser.add_argument("--gate", required=True, help="file list of the changed copy")
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--threads", type=int, default=1)
    args = parser.parse_args()

    def answer(ok, text):
        print(f"{'equal' if ok else 'not proved'}: {text}", flush=True)
        return 0 if ok else 1

    flow_home = os.environ.get("FLOW_HOME", "")
    libs = [Path(flow_home) / "platforms/asap7/lib/NLDM" / name for name in CELL_LIBS]
    missing = [str(lib) for lib in libs if not lib.is_file()]
    if not flow_home or missing:
        return answer(False, f"cell library missing ({missing[0] if missing else 'FLOW_HOME'})")

    # eqcheck refuses inputs reached through a link or lying in its own folder
    work = Path(args.work).resolve()
    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    params = [word for param in args.param for word in ("-G", param)]

    # Reference of the original, netlist of the copy
    code = run(["gatesyn", "ref", "--top", args.top, *params, "-o", str(inputs / "ref.v"),
                "--findings", str(inputs / "findings.txt"), "-f", args.gold],
               work / "ref.log", Path.cwd(), args.timeout)
    if code != 0:
        return answer(False, f"reference not written (log {work / 'ref.log'})")
    synth = ["gatesyn", "--top", args.top, *params, "--period", "1667", "--provable",
             "--threads", str(args.threads), "--stages", str(inputs / "stages"),
             "-o", str(inputs / "net.v")]
    synth += [word for lib in libs for word in ("--lib", str(lib))]
    synth += [word for cell in DONT_USE for word in ("--dont-use", cell)]
    code = run(synth + ["-f", args.gate], work / "synth.log", Path.cwd(), args.timeout)
    if code != 0:
        return answer(False, f"the changed copy did not synthesize (log {work / 'synth.log'})")

    # Registers are free because synthesis merges and drops them. An x of the
    # reference must hold for every value it can take.
    job = work / "job.yaml"
    job.write_text(
        "input_paths:\n"
        "  - ['in/ref.v', 'in/ref.v.boxes']\n"
        "  - ['in/net.v', 'in/ref.v.boxes']\n"
        f"verilog_design1_top: '{args.top}'\n"
        f"verilog_design2_top: '{args.top}'\n"
        f"liberty_files: {quoted(libs)}\n"
        "mode: replace\n"
        "golden_x: free\n"
        "coarse_cells: true\n"
        "clock: ['i_clk']\n"
        "hints: ['in/stages']\n"
        "report_json: report.json\n"
        f"budget_wall_s: {args.timeout}\n"
        f"threads: {args.threads}\n",
        encoding="utf-8")
    code = run(["eqcheck", "--config", job.name], work / "eqcheck.log", work,
               args.timeout + 60)
    text = (work / "eqcheck.log").read_text(encoding="utf-8", errors="replace")
    verdicts = VERDICT_RE.findall(text)
    verdict = verdicts[-1].strip() if verdicts else "no verdict line"
    if code == 0 and verdict.startswith("EQUIVALENT"):
        return answer(True, f"{args.top} {' '.join(args.param)}".strip())
    status = "timed out" if code is None else f"exit {code}"
    return answer(False, f"{status}, {verdict[:160]}")


if __name__ == "__main__":
    sys.exit(main())
