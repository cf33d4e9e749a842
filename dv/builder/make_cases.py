#!/usr/bin/env python3
"""Writes the generated cases that the top-level tests read from +CASE_DIR."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cases import write_case, CaseError
from forest import FitError
from generate import rule_set
from layout import LAYOUTS, Geometry
from rules import Rule, RuleSet


def changed(ruleset, seed, fraction=0.2):
    """The next epoch's rules: some deleted, some added, some with a new action."""
    rng = random.Random(f"epoch:{seed}")
    layout = ruleset.layout
    fresh = rule_set(layout, "acl", len(ruleset.rules), seed + 1000).rules
    next_id = max(r.rule_id for r in ruleset.rules) + 1
    rules = []
    for rule in ruleset.rules:
        roll = rng.random()
        if roll < fraction:
            continue
        action = rule.action
        if roll < 1.5 * fraction:
            action = rng.choice([name for name in ruleset.actions if name != rule.action])
        rules.append(Rule(rule.rule_id, rule.prio, list(rule.fields), action))
    for rule in rng.sample(fresh, int(fraction * len(ruleset.rules))):
        rules.append(Rule(next_id, rng.randint(1, 2 * len(ruleset.rules)), list(rule.fields),
                          rule.action))
        next_id += 1
    return RuleSet(layout, rules, dict(ruleset.actions))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default="ipv4", choices=sorted(LAYOUTS))
    parser.add_argument("--trees", type=int, default=4)
    parser.add_argument("--node-stages", type=int, default=12)
    parser.add_argument("--bucket-stages", type=int, default=8)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=400)
    args = parser.parse_args()

    layout = LAYOUTS[args.profile]
    geometry = Geometry(layout, args.trees, args.node_stages, args.bucket_stages)
    os.makedirs(args.out, exist_ok=True)
    # Small builds (one tree, few levels, two stages) cannot hold every
    # table, so we halve the rule count until the case fits.
    try:
        for count in (300, 150, 80, 40, 20, 10):
            small = rule_set(layout, "acl", count, args.seed, ties=True)
            try:
                checked, written = write_case(
                    args.out, "random_small", geometry, [small], args.keys, args.seed,
                    [f"{count} ACL-style rules, pairs of rules share a priority.",
                     "One build in generation 1."], [None])
                break
            except FitError as err:
                failure = err
        else:
            raise failure
        print(f"random_small: {count} rules, {written} descriptors, {checked} lookups checked")

        for count in (200, 100, 50, 25, 12):
            first = rule_set(layout, "acl", count, args.seed + 1)
            second = changed(first, args.seed + 2)
            third = changed(second, args.seed + 3)
            try:
                checked, written = write_case(
                    args.out, "update", geometry, [first, second, third], args.keys, args.seed,
                    [f"Three epochs of about {count} ACL-style rules: region 0 in generation 1,",
                     "region 1 in generation 0, then region 0 again in generation 1,",
                     "each switched on by a COMMIT."], [0, 1, 0])
                break
            except FitError as err:
                failure = err
        else:
            raise failure
        print(f"update: {count} rules, {written} descriptors, {checked} lookups checked")
    except (FitError, CaseError) as err:
        print(f"make_cases: {err}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
