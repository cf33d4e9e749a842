#!/usr/bin/env python3
"""Writes the generated cases that the top-level tests read from +CASE_DIR."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cases import write_case, write_update_case, UpdateRun, CaseError
from forest import FitError
from generate import rule_set, WELL_KNOWN
from layout import LAYOUTS, Geometry, RANGE
from rules import Rule, RuleSet
from update import UpdateError, Node, LeafRec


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


def wildcard(layout, rule_id, prio):
    fields = [(0, f.max) if f.match == RANGE else (0, 0) for f in layout.fields]
    return Rule(rule_id, prio, fields, "LOG")


def service_rule(layout, rule_id, prio, port):
    """Any address, TCP where the layout has a protocol, one destination port."""
    fields = [(0, f.max) if f.match == RANGE else (0, 0) for f in layout.fields]
    fields[layout.index("DP")] = (port, port)
    if "proto" in layout.names:
        fields[layout.index("proto")] = (6, 0xFF)
    return Rule(rule_id, prio, fields, "PERMIT")


def host_rule(layout, rule_id, number):
    """A /32 destination (the top 32 bits for wider addresses) and nothing
    else, counting up from 10.1.0.0."""
    fields = [(0, f.max) if f.match == RANGE else (0, 0) for f in layout.fields]
    da = layout.fields[layout.index("DA")]
    fields[layout.index("DA")] = ((0x0A010000 + number) << (da.width - 32), da.width)
    return Rule(rule_id, 10 + number, fields, "DENY")


def depth_one_leaves(root):
    if not isinstance(root, Node):
        return []
    return [c for c in root.children if isinstance(c, LeafRec)]


def wildcard_case(args, geometry):
    """A full-wildcard rule inserted into a loaded table. Rules of one port
    and any address come first: they are wide in both addresses, so they go
    to the last tree, whose root leaf splits into a node with leaf children.
    The wildcard follows them and lands in every leaf of that tree, including
    the ones that hang from the root and so pass every level after the first
    as no-ops. A later step deletes it again. Two leaves' worth of service
    rules are tried first. Small memories, with one tree and few stages,
    have no room to spare beside them, so the wildcard splits both root
    leaves or goes to the bank. One leaf's worth is tried after that."""
    layout = geometry.layout
    last = geometry.num_trees - 1
    attempts = [(count, more, ports)
                for ports in (2 * geometry.bucket_stages, geometry.bucket_stages)
                for count, more in ((60, 6), (30, 6), (16, 6), (8, 6), (0, 6), (0, 0))]
    for count, more, ports in attempts:
        for seed in range(args.seed, args.seed + 3):
            initial = rule_set(layout, "fw", count, seed)
            prio = initial.rules[len(initial.rules) // 2].prio if initial.rules else 10
            # The service rules sit six below to a few above the wildcard
            prio = max(prio, 6)
            rule = wildcard(layout, 9000, prio)
            extra = rule_set(layout, "acl", more, seed + 50).rules
            services = [("insert", service_rule(layout, 8000 + k, prio + k - 6, port))
                        for k, port in enumerate(WELL_KNOWN[:ports])]
            steps = [services, [("insert", rule)],
                     [("insert", Rule(9001 + k, r.prio, r.fields, r.action))
                      for k, r in enumerate(extra)],
                     [("delete", 9000)]]
            held = []

            def watch(step, table):
                if step == 1:
                    leaves = depth_one_leaves(table.trees[last].root)
                    held.extend(leaf for leaf in leaves if 9000 in leaf.rules)

            try:
                _, outcomes, checked, written = write_update_case(
                    args.out, "wildcard_push", geometry, initial, steps, args.keys, seed,
                    [f"{count} firewall-style rules, then rules of one port and any address,",
                     f"a full-wildcard rule at priority {prio}, {more} more rules, and the",
                     "wildcard deleted again, one COMMIT each."],
                    watch)
            except FitError:
                break
            except UpdateError:
                continue
            if outcomes[len(services)] == ("tree", last) and held:
                print(f"wildcard_push: {count} rules and {ports} service rules, {written} "
                      f"descriptors, {checked} lookups checked, wildcard in {len(held)} "
                      f"depth-one leaves of tree {last}")
                return
    raise CaseError("wildcard_push: no table puts the wildcard beside a depth-one leaf")


def hiding_rules(layout, rules, first_id):
    """A rule at priority 0 with the addresses of a rule of the table and any
    value elsewhere, which hides that rule, and a rule behind both with the
    same addresses and port 443. Returns the two new rules and the ids of
    the two hidden ones. Sharing their addresses keeps the three in one
    tree."""
    middle = rules[len(rules) // 2]
    wide = [(0, f.max) if f.match == RANGE else (0, 0) for f in layout.fields]
    for name in ("SA", "DA"):
        if name in layout.names:
            wide[layout.index(name)] = middle.fields[layout.index(name)]
    behind = list(wide)
    behind[layout.index("DP")] = (443, 443)
    hider = Rule(first_id, 0, wide, "LOG")
    worst = max(rule.prio for rule in rules) + 1
    extra = Rule(first_id + 1, worst, behind, "DENY")
    return [hider, extra], [middle.rule_id, extra.rule_id]


def insert_delete_case(args, geometry):
    """Inserts and deletes interleaved over six transactions, deleting rules
    of the load and rules inserted earlier. A rule ahead of the load hides
    two rules. One of them is deleted in the second transaction, the hiding
    rule in the third, which puts the other back, and that one in the
    fifth."""
    layout = geometry.layout
    for count, style in ((80, "fw"), (40, "fw"), (20, "acl"), (10, "acl"), (4, "host")):
        rng = random.Random(f"insert_delete:{args.seed}:{count}")
        initial = rule_set(layout, "acl", count, args.seed + 5)
        added, hidden = hiding_rules(layout, initial.rules, 4998)
        hider = added[0]
        initial = RuleSet(layout, initial.rules + added, initial.actions)
        planned = {1: hidden[:1], 2: [hider.rule_id], 4: hidden[1:]}
        if style == "host":
            fresh = [host_rule(layout, 0, n) for n in range(12)]
        else:
            fresh = rule_set(layout, style, 6 * max(2, count // 10), args.seed + 6).rules
        live = [r.rule_id for r in initial.rules
                if r.rule_id != hider.rule_id and r.rule_id not in hidden]
        steps, next_id = [], 5000
        for number in range(6):
            step = [("delete", rule_id) for rule_id in planned.get(number, [])]
            for k in range(max(2, count // 10)):
                template = fresh.pop()
                step.append(("insert", Rule(next_id, rng.randint(1, 2 * count),
                                            template.fields, template.action)))
                live.append(next_id)
                next_id += 1
                if k % 2 == 0 and len(live) > 4:
                    victim = live.pop(rng.randrange(len(live) - 1))
                    step.append(("delete", victim))
            steps.append(step)
        try:
            _, outcomes, checked, written = write_update_case(
                args.out, "insert_delete", geometry, initial, steps, args.keys, args.seed,
                [f"{count} ACL-style rules, a rule ahead of them that hides one of them and",
                 "one more, then six transactions of interleaved inserts",
                 f"({style} rules) and deletes, one COMMIT each. The second deletes a hidden",
                 "rule, the third the hiding rule and the fifth the other hidden rule."])
        except (FitError, UpdateError) as err:
            failure = err
            continue
        banked = sum(1 for kind, _ in outcomes if kind != "tree")
        print(f"insert_delete: {count} rules and 2 hidden, {written} descriptors, {checked} "
              f"lookups checked, {banked} inserts to the bank or a rebuild")
        return
    raise failure


def bank_case(args, geometry):
    """Host rules counting up in one subnet. Each split leaves the newest
    leaf one level lower, so the trees run out of levels, the bank fills and
    the last tree is rebuilt into its spare half with the bank's rules. A
    transaction closes right after the rebuild, and one more adds and deletes
    a few rules on the rebuilt table."""
    layout = geometry.layout
    per_tree = 6 * geometry.node_stages
    batch = max(30, (geometry.num_trees * per_tree + geometry.ovf_entries) // 4)
    for count in (20, 10, 5, 0):
        initial = rule_set(layout, "acl", count, args.seed + 7)
        try:
            run = UpdateRun(geometry, initial)
        except FitError as err:
            failure = err
            continue
        transactions, step, number, kind = 0, 0, 0, None
        try:
            while transactions < 12 and kind != "rebuild":
                kind, _ = run.apply("insert", host_rule(layout, 20000 + number, number))
                number += 1
                step += 1
                if kind == "rebuild" or step == batch:
                    run.commit()
                    transactions += 1
                    step = 0
            if kind != "rebuild":
                failure = CaseError("bank_rebuild: the bank never filled")
                continue
            for k in range(8):
                run.apply("insert", host_rule(layout, 20000 + number + k, number + k))
            for k in range(0, number, max(1, number // 8)):
                run.apply("delete", 20000 + k)
            run.commit()
        except UpdateError as err:
            failure = err
            continue
        checked, written = run.write(
            args.out, "bank_rebuild", args.keys, args.seed,
            [f"{count} ACL-style rules, then /32 destinations counting up from 10.1.0.0",
             "until the bank is full and the last tree is rebuilt and swapped, then a",
             "few inserts and deletes, one COMMIT per transaction."])
        banked = sum(1 for kind, _ in run.outcomes if kind == "bank")
        print(f"bank_rebuild: {count} rules and {number + 8} inserts in {transactions + 1} "
              f"transactions, {banked} to the bank, {written} descriptors, "
              f"{checked} lookups checked")
        return
    raise failure


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default="ipv4", choices=sorted(LAYOUTS))
    parser.add_argument("--trees", type=int, default=4)
    parser.add_argument("--node-stages", type=int, default=12)
    parser.add_argument("--bucket-stages", type=int, default=8)
    parser.add_argument("--ovf-entries", type=int, default=0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=400)
    args = parser.parse_args()

    layout = LAYOUTS[args.profile]
    geometry = Geometry(layout, args.trees, args.node_stages, args.bucket_stages, None,
                        args.ovf_entries)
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

    except (FitError, CaseError, UpdateError) as err:
        print(f"make_cases: {err}", file=sys.stderr)
        return 1

    # A case that this build cannot hold leaves the later ones written, and
    # the tests that need it fail on the missing file
    status = 0
    for case in (wildcard_case, insert_delete_case, bank_case):
        try:
            case(args, geometry)
        except (FitError, CaseError, UpdateError) as err:
            print(f"make_cases: {err}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
