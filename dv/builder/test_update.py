#!/usr/bin/env python3
"""Table builder tests of the overflow bank, push-up and incremental updates."""

import os
import random
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cases import check_epochs, CaseError
from descriptors import Descriptor, Encoder, parse_desc_line
from forest import Forest, Options
from generate import rule_set, keys
from layout import LAYOUTS, Geometry
from make_cases import host_rule, wildcard
from layout import RANGE
from rules import Rule, RuleSet
from update import Table, UpdateError
from walker import Walker, TableError

IPV4 = LAYOUTS["ipv4"]


def run_steps(test, geometry, initial, steps, key_count=300, seed=1, aim=(), watch=None):
    """Loads the table, applies the steps as transactions and checks every
    epoch and, at the end, both generations against the linear search.
    Keys aim at the changed rules and at the rules in `aim` as well.
    watch(step, table) is called after every COMMIT."""
    table = Table(geometry)
    table.load(initial)
    if watch is not None:
        watch(-1, table)
    epochs = [(table.commit(), dict(table.actions))]
    outcomes, changed = [], []
    for step in steps:
        for kind, item in step:
            if kind == "insert":
                outcomes.append(table.insert(item))
                changed.append(item)
            else:
                changed.append(table.rules[item])
                table.delete(item)
        epochs.append((table.commit(), dict(table.actions)))
        if watch is not None:
            watch(len(epochs) - 2, table)
    descs = table.take()
    changed += list(aim)
    sample = keys(geometry.layout, changed, key_count // 2, seed)
    sample += keys(geometry.layout, [r for e in epochs for r in e[0].rules], key_count // 2,
                   seed + 1)
    checked = check_epochs(geometry, descs, epochs, sample, both=True)
    test.assertEqual(checked, len(sample) * (len(epochs) + 1))
    return table, outcomes, descs


def mixed_steps(layout, initial, count, seed, transactions=4):
    rng = random.Random(seed)
    fresh = rule_set(layout, "fw", transactions * count, seed + 100).rules
    live = [r.rule_id for r in initial.rules]
    steps, next_id = [], 7000
    for _ in range(transactions):
        step = []
        for k in range(count):
            template = fresh.pop()
            step.append(("insert", Rule(next_id, rng.randint(1, 400), template.fields,
                                        template.action)))
            live.append(next_id)
            next_id += 1
            if k % 2:
                step.append(("delete", live.pop(rng.randrange(len(live)))))
        steps.append(step)
    return steps


class WalkerBankTest(unittest.TestCase):
    def setUp(self):
        self.geometry = Geometry(IPV4, 1, 12, 8, None, 4)
        self.walker = Walker(self.geometry)
        self.encoder = Encoder(IPV4)

    def apply(self, line):
        self.walker.apply(self.encoder.encode(parse_desc_line(IPV4, line)))

    def test_bank_rules(self):
        with self.assertRaises(TableError):
            self.apply("OVF_WR index=4 id=1 prio=1 act=1 vis=0x01 gen=1")
        with self.assertRaises(TableError):
            self.apply("OVF_WR index=1 vis=0x01 gen=0")
        with self.assertRaises(TableError):
            self.apply("OVF_WR index=1")
        self.apply("OVF_WR index=1 id=1 prio=1 DA=10.0.0.0/8 act=1 vis=0x01 gen=1")
        self.apply("COMMIT")
        self.assertEqual(self.walker.lookup((0, 0x0A000001, 6, 1, 2, 0)), (1, 1))
        with self.assertRaises(TableError):
            self.apply("OVF_WR index=1 id=2 prio=1 act=1")
        self.apply("OVF_WR index=1 vis=0x00 gen=0")
        self.apply("OVF_WR index=2 id=2 prio=1 act=1")

    def test_tree_wins_exact_tie(self):
        for line in ["RULE_WR tree=0 stage=0 bucket=0x000 id=5 prio=3 act=2 vis=0x01 gen=1",
                     "LEAF_WR tree=0 index=0x0000 bucket=0x000 mask=0x0001",
                     "ROOT_WR tree=0 root=leaf:0x0000 gen=1",
                     "OVF_WR index=0 id=5 prio=3 act=7 vis=0x01 gen=1",
                     "OVF_WR index=3 id=4 prio=3 DP=80 act=9 vis=0x01 gen=1", "COMMIT"]:
            self.apply(line)
        self.assertEqual(self.walker.lookup((1, 2, 3, 4, 5, 6)), (5, 2))
        self.assertEqual(self.walker.lookup((1, 2, 3, 4, 80, 6)), (4, 9))


class PushUpTest(unittest.TestCase):
    def test_pushed_rules_go_on(self):
        ruleset = rule_set(IPV4, "fw", 600, 3)
        geometry = Geometry(IPV4, 4, 12, 8)
        forest = Forest(ruleset, geometry, Options(dup_limits=(2,), attempts=1))
        held = [set(int(r) for r in t.tree.rules) for t in forest.trees]
        pushed = sum(len(t.tree.pushed) for t in forest.trees[:-1])
        self.assertGreater(pushed, 0)
        for number, build in enumerate(forest.trees[:-1]):
            later = set().union(*held[number + 1:], forest.bank)
            for rule in build.tree.pushed:
                self.assertIn(int(rule), later)
        descs = forest.descriptors(1) + [Descriptor("COMMIT")]
        check_epochs(geometry, descs, [(ruleset, forest.actions)],
                     keys(IPV4, ruleset.rules, 600, 3))

    def test_last_tree_spills_to_bank(self):
        ruleset = rule_set(IPV4, "fw", 120, 4)
        geometry = Geometry(IPV4, 1, 4, 2, None, 64)
        forest = Forest(ruleset, geometry)
        self.assertGreater(len(forest.bank), 0)
        descs = forest.descriptors(1) + [Descriptor("COMMIT")]
        check_epochs(geometry, descs, [(ruleset, forest.actions)],
                     keys(IPV4, ruleset.rules, 600, 4))


class UpdateTest(unittest.TestCase):
    def test_layouts(self):
        for profile in ("min", "ipv4", "ipv6"):
            with self.subTest(profile=profile):
                layout = LAYOUTS[profile]
                initial = rule_set(layout, "acl", 120, 11)
                run_steps(self, Geometry(layout, 4, 12, 8), initial,
                          mixed_steps(layout, initial, 10, 12))

    def test_geometries(self):
        builds = [(1, 4, 2, 0, 8, 2), (8, 12, 8, 512, 150, 12), (1, 20, 16, 256, 100, 8),
                  (2, 6, 4, 8, 40, 4)]
        for trees, levels, stages, ovf, count, changes in builds:
            with self.subTest(trees=trees, levels=levels, stages=stages, ovf=ovf):
                geometry = Geometry(IPV4, trees, levels, stages, None, ovf)
                initial = rule_set(IPV4, "acl", count, trees + levels)
                run_steps(self, geometry, initial, mixed_steps(IPV4, initial, changes, levels))

    def test_delete_everything_and_refill(self):
        initial = rule_set(IPV4, "acl", 60, 13)
        steps = [[("delete", r.rule_id) for r in initial.rules],
                 [("insert", Rule(r.rule_id + 100, r.prio, r.fields, r.action))
                  for r in initial.rules[:30]]]
        table, _, _ = run_steps(self, Geometry(IPV4, 2, 12, 8), initial, steps)
        self.assertEqual(len(table.rules), 30)

    def test_wildcard_goes_to_last_tree(self):
        initial = rule_set(IPV4, "fw", 120, 1)
        geometry = Geometry(IPV4, 4, 12, 8)
        steps = [[("insert", wildcard(IPV4, 9000, 60))], [("delete", 9000)]]
        _, outcomes, _ = run_steps(self, geometry, initial, steps)
        self.assertEqual(outcomes[0], ("tree", 3))

    def test_bank_fills_and_tree_is_rebuilt(self):
        geometry = Geometry(IPV4, 2, 6, 4, None, 16)
        initial = rule_set(IPV4, "acl", 10, 14)
        steps = [[("insert", host_rule(IPV4, 20000 + n, n)) for n in range(k, k + 25)]
                 for k in range(0, 100, 25)]
        table, outcomes, descs = run_steps(self, geometry, initial, steps)
        kinds = [kind for kind, _ in outcomes]
        self.assertIn("bank", kinds)
        self.assertIn("rebuild", kinds)
        self.assertLess(sum(1 for entry in table.bank if entry is not None), 16)
        self.assertTrue(any(d.op == "ROOT_WR" and d.args["tree"] == 1 for d in descs))

    def test_bank_zero_entries(self):
        geometry = Geometry(IPV4, 1, 4, 2, None, 0)
        initial = rule_set(IPV4, "acl", 6, 15)
        steps = [[("insert", host_rule(IPV4, 20000 + n, n)) for n in range(7)]]
        _, outcomes, descs = run_steps(self, geometry, initial, steps)
        self.assertIn("rebuild", [kind for kind, _ in outcomes])
        self.assertFalse(any(d.op == "OVF_WR" for d in descs))

    def hiding_table(self):
        """A generated table with a better rule over 10.9.0.0/16 (any port)
        that hides rules inside it, and a worse rule on port 80 of any
        address, hidden only where it crosses the /16."""
        layout = IPV4
        initial = rule_set(layout, "fw", 150, 21)
        fields = [(0, f.max) if f.match == RANGE else (0, 0) for f in layout.fields]
        dest = layout.index("DA")
        hider = list(fields)
        hider[dest] = (0x0A090000, 16)
        rules = [Rule(9000, 0, hider, "DENY")]
        for n in range(6):
            inner = list(fields)
            inner[dest] = (0x0A090000 + 256 * n + 7, 32)
            rules.append(Rule(9001 + n, 500 + n, inner, "PERMIT"))
        wide = list(fields)
        wide[layout.index("DP")] = (80, 80)
        rules.append(Rule(9010, 600, wide, "LOG"))
        return RuleSet(layout, initial.rules + rules, dict(initial.actions)), rules

    def check_hidden(self, table, hider, hidden):
        pairs = table.hidden.get(hider, set())
        for rule_id in hidden:
            self.assertIn(rule_id, {r for _, r in pairs})
        stored = {r for state in table.trees for stages in state.buckets.values()
                  for r in stages}
        for rule_id in hidden:
            self.assertNotIn(rule_id, stored)

    def test_hidden_rule_deleted_first(self):
        initial, extra = self.hiding_table()
        geometry = Geometry(IPV4, 2, 12, 8)
        ids = [r.rule_id for r in extra]
        seen = []

        def watch(step, table):
            if step == -1:
                self.check_hidden(table, 9000, ids[1:7])
            seen.append(set(table.rules))

        steps = [[("delete", 9001)], [("delete", 9000)], [("delete", 9002)]]
        run_steps(self, geometry, initial, steps, key_count=1200, aim=extra, watch=watch)
        self.assertNotIn(9000, seen[-1])

    def test_hiding_rule_deleted_first(self):
        initial, extra = self.hiding_table()
        ids = [r.rule_id for r in extra]
        for geometry in (Geometry(IPV4, 2, 12, 8), Geometry(IPV4, 1, 20, 16, None, 256)):
            with self.subTest(trees=geometry.num_trees):
                tables = []

                def watch(step, table):
                    if step == -1:
                        self.check_hidden(table, 9000, ids[1:7])
                    tables.append(table)

                steps = [[("delete", 9000)], [("delete", 9003)],
                         [("insert", Rule(9000, 0, extra[0].fields, "DENY"))], [("delete", 9000)]]
                run_steps(self, geometry, initial, steps, key_count=1200, aim=extra,
                          watch=watch)

    def test_whole_load_refuses_rebuild(self):
        initial = rule_set(IPV4, "acl", 200, 17)
        geometry = Geometry(IPV4, 2, 12, 8, None, 4)
        table = Table(geometry)
        forest = table.load(initial, whole=True)
        self.assertIsNone(forest.geo.region)
        epochs = [(table.commit(), dict(table.actions))]
        for rule in initial.rules[:20]:
            table.delete(rule.rule_id)
        epochs.append((table.commit(), dict(table.actions)))
        check_epochs(geometry, table.take(), epochs, keys(IPV4, initial.rules, 600, 17),
                     both=True)
        with self.assertRaises(UpdateError):
            table.rebuild(1)

    def test_bad_update_is_caught(self):
        initial = rule_set(IPV4, "acl", 80, 16)
        geometry = Geometry(IPV4, 2, 12, 8)
        table = Table(geometry)
        table.load(initial)
        epochs = [(table.commit(), dict(table.actions))]
        table.delete(initial.rules[0].rule_id)
        epochs.append((table.commit(), dict(table.actions)))
        descs = table.take()

        # Without the old generation brought up to date the next COMMIT
        # shows the deleted rule again.
        cut = [k for k, d in enumerate(descs) if d.op == "COMMIT"][1] + 1
        stale = descs[:cut] + [Descriptor("COMMIT")]
        target = keys(IPV4, [initial.rules[0]], 200, 1)
        with self.assertRaises(CaseError):
            check_epochs(geometry, stale, epochs + [epochs[1]], target)


if __name__ == "__main__":
    unittest.main(verbosity=2)
