#!/usr/bin/env python3
"""Draw RTL lines for mutants with shuf and append their rows to the table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

UNIT_FILES = {
    "key": ["rtl/cla_key.sv"],
    "gen": ["rtl/cla_gen.sv"],
    "tree": ["rtl/cla_tree*.sv"],
    "bkt": ["rtl/cla_bkt*.sv"],
    "rule_match": ["rtl/cla_rule_match.sv"],
    "res": ["rtl/cla_res*.sv"],
    "upd": ["rtl/cla_upd*.sv"],
    "csr": ["rtl/cla_csr.sv", "rtl/cla_csr_log.sv", "rtl/cla_csr_events.sv"],
    "common": ["rtl/common/*.sv"],
    "ctr": ["rtl/cla_ctr*.sv"],
    "ovf": ["rtl/cla_ovf*.sv"],
    "ecc": ["rtl/cla_ecc.sv"],
}

# The test of a row: the first rule whose unit, file and line pattern match
TEST_RULES = [
    ("key", r"", r"", "key_random"),
    ("common", r"cla_ecc_", r"", "common_ecc"),
    ("common", r"cla_ram_", r"", "common_ram"),
    ("common", r"cla_fifo", r"", "common_fifo"),
    ("common", r"cla_delay", r"", "common_delay"),
    ("gen", r"", r"parity", "gen_parity_hold"),
    ("gen", r"", r"scrub|cancel|report", "gen_scrub_mix"),
    ("gen", r"", r"share|force", "gen_share"),
    ("gen", r"", r"", "gen_random_1"),
    ("tree", r"", r"scrub|cancel", "tree_scrub"),
    ("tree", r"", r"syndrome|correct|flip|ecc|inject", "tree_ecc"),
    ("tree", r"", r"", "tree_random"),
    ("bkt", r"", r"scrub|cancel", "bkt_scrub"),
    ("bkt", r"", r"syndrome|correct|flip|ecc|inject", "bkt_ecc"),
    ("bkt", r"", r"", "bkt_random"),
    ("rule_match", r"", r"", "bkt_random"),
    ("res", r"", r"", "res_random"),
    ("upd", r"", r"inject", "upd_inject"),
    ("upd", r"", r"err|resp|halt", "upd_errors"),
    ("upd", r"", r"", "upd_opcodes"),
    ("csr", r"", r"", "regs_header"),
    ("ctr", r"", r"scrub|cancel|wait", "ctr_scrub_wait"),
    ("ctr", r"", r"syndrome|correct|flip|ecc|inject|unc", "ctr_ecc"),
    ("ctr", r"", r"", "ctr_random"),
    ("ovf", r"", r"syndrome|correct|flip|ecc|inject|unc", "ovf_ecc"),
    ("ovf", r"", r"", "ovf_random"),
    ("ecc", r"", r"interval", "ecc_interval"),
    ("ecc", r"", r"", "ecc_walk"),
]


def unit_files(unit):
    return sorted(str(path.relative_to(ROOT)) for pattern in UNIT_FILES[unit]
                  for path in ROOT.glob(pattern))


def row_test(unit, path, text, listed):
    for rule_unit, file_pattern, line_pattern, test in TEST_RULES:
        if rule_unit == unit and re.search(file_pattern, path) and \
                re.search(line_pattern, text) and test in listed:
            return test
    sys.exit(f"no listed test for {path}: {text.strip()}")


SKIP_RE = re.compile(r"^\s*(//|module\b|endmodule|import\b|input\b|output\b|inout\b|logic\b|"
                     r"localparam\b|parameter\b|typedef\b|function\b|endfunction|return\b|"
                     r"begin\b|end\b|else\s*(begin)?\s*$|\.\w+\s*\(|\)|\$error|genvar\b|"
                     r"`|\w+_t\s+\w+|int\b|for\s*\()|.*begin\s*:\s*g_|.*\bi_rst_n\b")
CONTROL_RE = re.compile(r"\bif\s*\(|&&|\|\||\?|==|!=|\s(>=|>|<)\s|"
                        r"\b\w*(valid|ready|state|count|busy|pending|done|go|hit|halt|enable|"
                        r"stall|full|empty)\w*\s*(<=|=)|<=\s*1'b[01];")

# Operators: name, class, pattern, replacement. Each changes the first match.
OPERATORS = [
    ("invert_condition", "control", r"\bif \((.*)\)(\s*(begin)?\s*)$", r"if (!(\1))\2"),
    ("eq_to_ne", "control", r" == ", " != "),
    ("ne_to_eq", "control", r" != ", " == "),
    ("lt_to_le", "control", r"(?<=[\w\)\]]) < (?=[\w\(])", " <= "),
    ("ge_to_gt", "control", r" >= ", " > "),
    ("and_to_or", "control", r" && ", " || "),
    ("drop_or_term", "control", r" \|\| !?[\w\.\[\]]+(?=[\);\s])", ""),
    ("swap_reset_value", "control", r"<= 1'b([01]);", None),
    ("off_by_one", "data", r"(?<![\w'\[:])(\d+)(?![\w'\]:])", None),
    ("swap_mux", "data", r"\? ([\w\.\[\]']+) : ([\w\.\[\]']+)", r"? \2 : \1"),
    ("plus_to_minus", "data", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("drop_invert", "data", r"~(?=[\w\(])", ""),
    ("xor_to_or", "data", r" \^ ", " | "),
]


def apply(operator, text):
    name, _, pattern, replacement = operator
    match = re.search(pattern, text)
    if not match:
        return None
    if name == "swap_reset_value":
        flipped = "0" if match.group(1) == "1" else "1"
        new = text[:match.start()] + f"<= 1'b{flipped};" + text[match.end():]
    elif name == "off_by_one":
        new = text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    else:
        new = text[:match.start()] + match.expand(replacement) + text[match.end():]
    return new if new != text else None


def logic_lines(path):
    """Line numbers and text of the logic lines, assertions left out."""
    lines = []
    skip_depth = 0
    in_function = False
    for number, text in enumerate((ROOT / path).read_text(encoding="utf-8").splitlines(), 1):
        stripped = text.strip()
        # Functions and constant lines only shape the build, not the logic
        if re.match(r"(automatic\s+)?function\b", stripped):
            in_function = True
        if in_function:
            in_function = not stripped.startswith("endfunction")
            continue
        if not re.search(r"\b[a-z]\w*\b", re.sub(r"\b(int|if|else|assign|case|begin|end)\b", "",
                                                 re.sub(r"\d+'[bdh]\w+", "", stripped))):
            continue
        if re.match(r"`ifn?def\s+(SYNTHESIS|FORMAL)", stripped) or skip_depth:
            if stripped.startswith("`if"):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if not stripped or SKIP_RE.match(text):
            continue
        lines.append((number, text.rstrip()))
    return lines


def random_source(key, path):
    """A file of bytes made from a key, for shuf's --random-source."""
    stream = b""
    block = f"mutants-{key}".encode()
    while len(stream) < 1 << 16:
        block = hashlib.sha256(block).digest()
        stream += block
    path.write_bytes(stream)


def shuffled(items, key, work):
    source = work / "random_source"
    random_source(key, source)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    rows = []
    for text in path.read_text(encoding="utf-8").splitlines():
        if text and not text.startswith("#") and not text.startswith("unit\t") and \
                not text.startswith("id\t"):
            rows.append(text.split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--units", required=True, help="unit:count,...")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    listed = {line.split()[0] for line in Path(args.tests).read_text(encoding="utf-8").splitlines()
              if line.strip() and not line.lstrip().startswith("#")}
    table = Path(args.table)
    rows = read_table(table)
    taken = {row[2] for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    new_rows = []
    want_control = True
    for spec in args.units.split(","):
        unit, count = spec.split(":")
        candidates = {"control": [], "data": []}
        for path in unit_files(unit):
            for number, text in logic_lines(path):
                where = f"{path}:{number}"
                if where in taken:
                    continue
                kind = "control" if CONTROL_RE.search(text) else "data"
                options = [op for op in OPERATORS if op[1] == kind and apply(op, text)]
                if not options:
                    options = [op for op in OPERATORS if apply(op, text)]
                if options:
                    candidates[kind].append(where)
        order = {kind: shuffled(lines, f"{args.seed}-{unit}-{kind}", work)
                 for kind, lines in candidates.items() if lines}
        for _ in range(int(count)):
            kind = "control" if want_control else "data"
            if not order.get(kind):
                kind = "data" if kind == "control" else "control"
            if not order.get(kind):
                sys.exit(f"no line left to draw in unit {unit}")
            where = order[kind].pop(0)
            want_control = not want_control
            path, number = where.rsplit(":", 1)
            text = (ROOT / path).read_text(encoding="utf-8").splitlines()[int(number) - 1]
            options = [op for op in OPERATORS if op[1] == kind and apply(op, text)] or \
                [op for op in OPERATORS if apply(op, text)]
            operator = shuffled([op[0] for op in options], f"{args.seed}-{where}", work)[0]
            new = apply(next(op for op in OPERATORS if op[0] == operator), text)
            test = row_test(unit, path, text, listed)
            new_rows.append([f"m{next_id:03d}", unit, where, kind, operator, test, "",
                             text.strip(), new.strip()])
            next_id += 1

    with open(table, "a", encoding="utf-8") as handle:
        handle.write(f"# draw: --seed {args.seed} --units {args.units}\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print(f"{row[0]} {row[1]:10} {row[2]:32} {row[4]:17} {row[7]}  ->  {row[8]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
