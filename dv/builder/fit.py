#!/usr/bin/env python3
"""Fits the generated 32K-rule ACL-style and 16K-rule firewall-style tables into
the default memories and prints bytes per rule. Exits 1 if a target is missed."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from forest import Forest, FitError
from generate import rule_set, keys, corner_keys
from layout import LAYOUTS, Geometry
from cases import check_epochs
from descriptors import Descriptor

TARGETS = [  # style, rules, bytes-per-rule limit (None: must fit only)
    ("acl", 32768, 64.0),
    ("fw", 16384, None),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=20000)
    parser.add_argument("--trace", action="store_true")
    parser.add_argument("--table", choices=[style for style, _, _ in TARGETS],
                        help="fit one table only")
    args = parser.parse_args()

    layout = LAYOUTS["ipv4"]
    geometry = Geometry(layout, 4, 12, 8)
    failed = 0
    for style, count, limit in TARGETS:
        if args.table not in (None, style):
            continue
        ruleset = rule_set(layout, style, count, args.seed)
        start = time.time()
        try:
            forest = Forest(ruleset, geometry, trace=args.trace)
        except FitError as err:
            print(f"{style} {count}: FAIL, does not fit: {err}")
            if err.partial is not None:
                best = err.partial
                print(f"  best attempt: {best['placed']} rules placed, rules per tree "
                      f"{best['rules_per_tree']}, {best['bank']} in the overflow bank, "
                      f"{best['nodes']} nodes, {best['leaves']} leaves, {best['slots']} slots")
            failed += 1
            continue
        memory = forest.memory()
        per_rule = memory["bytes_per_rule"]
        words = ", ".join(f"{name} {n} x {w}" for name, (n, w) in memory["words"].items())
        print(f"{style} {count}: {per_rule:.1f} bytes per rule, {memory['slots_per_rule']:.2f} "
              f"slots per rule, rules per tree {memory['rules_per_tree']}, "
              f"{memory['bank']} in the overflow bank, {memory['nodes']} nodes, "
              f"{memory['leaves']} leaves, {memory['slots']} slots, "
              f"{time.time() - start:.0f} s")
        print(f"  words: {words}")

        # The fitted table must also look up right, half of the keys at
        # rule corners, where hidden rules and cut points meet
        descs = forest.descriptors(1) + [Descriptor("COMMIT")]
        sample = corner_keys(layout, ruleset.rules, args.keys // 2, args.seed)
        sample += keys(layout, ruleset.rules, args.keys - len(sample), args.seed)
        start = time.time()
        try:
            checked = check_epochs(geometry, descs, [(ruleset, forest.actions)], sample)
        except Exception as err:
            print(f"  FAIL, lookups: {err}")
            failed += 1
            continue
        print(f"  {checked} lookups equal the linear search, {time.time() - start:.0f} s")
        if limit is not None and per_rule > limit:
            print(f"  FAIL, above {limit} bytes per rule")
            failed += 1
    print("fit: " + ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
