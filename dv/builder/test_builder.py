#!/usr/bin/env python3
"""Table builder tests: word encodings, text form, and lookups through the
emitted words against a linear search."""

import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc
from cases import check_epochs, write_case, CaseError
from descriptors import (Descriptor, Encoder, encode_all, format_desc, parse_desc_line,
                         node_word, base_word, leaf_word, root_word, slot_word,
                         write_ring, read_ring)
from forest import Forest
from generate import rule_set, keys
from layout import LAYOUTS, Geometry
from rules import Rule, RuleSet, parse_field, read_rules
from walker import Walker, TableError

IPV4 = LAYOUTS["ipv4"]


def four_rules():
    """Table 1 of "Fast Packet Classification using Recursive Endpoint-Cutting
    and Bucket Compression on FPGA" (section 2.1)."""
    text = [
        (1, "140.116.82.25/32", "140.116.236.10/32", "*", "*", "*", "DENY"),
        (2, "140.116.82.0/24", "140.116.20.77/32", "6", "*", "80", "DENY"),
        (3, "140.116.82.0/32", "140.116.20.55/32", "17", "*", "1024-65535", "PERMIT"),
        (4, "*", "*", "*", "*", "*", "PERMIT"),
    ]
    rules = []
    for number, sa, da, proto, sp, dp, act in text:
        values = [sa, da, proto, sp, dp, "*"]
        rules.append(Rule(number, number, [parse_field(f, v) for f, v in zip(IPV4.fields, values)], act))
    return RuleSet(IPV4, rules, {"DENY": 0xd1, "PERMIT": 0xa2})


def run_lookups(test, ruleset, geometry, key_count=600, seed=1):
    forest = Forest(ruleset, geometry)
    descs = forest.descriptors(1) + [Descriptor("COMMIT")]
    sample = keys(geometry.layout, ruleset.rules, key_count, seed)
    checked = check_epochs(geometry, descs, [(ruleset, forest.actions)], sample)
    test.assertEqual(checked, key_count)
    return forest


class EccTest(unittest.TestCase):
    def test_example(self):
        self.assertEqual(ecc.encode(0xA5, 8), 0x03A5)
        self.assertEqual(ecc.encode(0x01, 8), (0b10011 << 8) | 0x01)
        self.assertEqual(ecc.encode(0, 123), 0)

    def test_widths(self):
        for data, check in [(1, 3), (8, 5), (37, 7), (64, 8), (65, 11), (123, 16), (411, 55)]:
            self.assertEqual(ecc.check_w(data), check)

    def test_single_error_syndrome(self):
        word = ecc.encode(0x123456789ABCDEF0, 64)
        for bit in (0, 17, 63):
            flipped = word ^ (1 << bit)
            data = flipped & ((1 << 64) - 1)
            self.assertNotEqual(ecc.encode(data, 64) >> 64, word >> 64)


class WordTest(unittest.TestCase):
    def test_slot_of_rule_two(self):
        rule = four_rules().rules[1]
        word = slot_word(IPV4, rule.fields, 2, 2, 1)
        want = (0x8C745200 | (24 << 32) | (0x8C74144D << 38) | (32 << 70) | (6 << 76)
                | (0xFF << 84) | (0 << 92) | (0xFFFF << 108) | (80 << 124) | (80 << 140)
                | (2 << 172) | (2 << 188) | (1 << 204) | (1 << 217))
        self.assertEqual(word, want)
        self.assertEqual(IPV4.slot_w, 218)
        self.assertEqual(LAYOUTS["min"].slot_w, 116)
        self.assertEqual(LAYOUTS["ipv6"].slot_w, 398)

    def test_node_base_leaf_root(self):
        word = node_word(IPV4, [(1, 0x8C7414FF)], ["L", "L"])
        self.assertEqual(word, 1 | (1 << 2) | (2 << 11) | (2 << 13) | (0x8C7414FF << 27))
        word = node_word(IPV4, [(1, 5), (4, 79), (0, 9)], ["I", "L", "L", "E", "E", "E", "E", "I"])
        self.assertEqual(word & 3, 3)
        self.assertEqual((word >> 2) & 0x1FF, 1 | (4 << 3) | (0 << 6))
        self.assertEqual((word >> 11) & 0xFFFF, 1 | (2 << 2) | (2 << 4) | (1 << 14))
        self.assertEqual((word >> 59) & 0xFFFFFFFF, 79)
        self.assertEqual(base_word(4, 0x10, 0x100), 4 | (0x10 << 5) | (0x100 << 17))
        self.assertEqual(leaf_word(0x12, 0x3), 0x30012)
        self.assertEqual(root_word((3, 0x40)), 0x40 | (3 << 13) | (1 << 19))
        self.assertEqual(root_word(("leaf", 0x100)), 0x100 | (3 << 18))
        self.assertEqual(root_word(None), 0)

    def test_descriptor_header(self):
        line = ("RULE_WR tree=1 stage=2 bucket=0x012 id=2 prio=2 SA=140.116.82.0/24 "
                "DA=140.116.20.77/32 proto=6 SP=* DP=80 act=7 vis=0x03 gen=1")
        word = Encoder(IPV4).encode(parse_desc_line(IPV4, line))
        head = 3 | (1 << 8) | (1 << 11) | (1 << 12) | (1 << 13) | (2 << 20) | (0x12 << 32)
        self.assertEqual(word & ((1 << 128) - 1), head)
        self.assertEqual(word >> 640, 0x3)
        self.assertEqual((word >> (128 + 204)) & 0x1FFF, 7)
        with tempfile.TemporaryDirectory() as tmp:
            path = os.path.join(tmp, "ring")
            write_ring([word], path)
            with open(path) as src:
                line = src.read().strip()
            self.assertEqual(len(line), 256)
            self.assertEqual(int(line[-32:], 16), head)
            self.assertEqual(read_ring(path), [word])

    def test_root_and_commit(self):
        encoder = Encoder(IPV4)
        word = encoder.encode(parse_desc_line(IPV4, "ROOT_WR tree=2 root=3:0x040 gen=1"))
        self.assertEqual(word & 0xFFFF, 0x04 | (2 << 8) | (1 << 11) | (1 << 13))
        self.assertEqual(word >> 640, root_word((3, 0x40)))
        self.assertEqual(encoder.encode(parse_desc_line(IPV4, "COMMIT")), 0x07)


class TextFormTest(unittest.TestCase):
    def test_round_trip(self):
        for profile in ("min", "ipv4", "ipv6"):
            layout = LAYOUTS[profile]
            ruleset = rule_set(layout, "acl", 120, 3)
            forest = Forest(ruleset, Geometry(layout, 2, 8, 4))
            descs = forest.descriptors(1) + [Descriptor("COMMIT")]
            lines = [format_desc(layout, d) for d in descs]
            again = [parse_desc_line(layout, line) for line in lines]
            self.assertEqual([format_desc(layout, d) for d in again], lines)
            self.assertEqual(encode_all(layout, again), encode_all(layout, descs))

    def test_rule_file_round_trip(self):
        ruleset = rule_set(IPV4, "fw", 60, 5)
        with tempfile.TemporaryDirectory() as tmp:
            path = os.path.join(tmp, "x.rules")
            ruleset.write(path)
            again = read_rules(path, IPV4)
        self.assertEqual(again.actions, ruleset.actions)
        self.assertEqual([(r.rule_id, r.prio, r.fields, r.action) for r in again.rules],
                         [(r.rule_id, r.prio, r.fields, r.action) for r in ruleset.rules])

    def test_other_lines(self):
        for line in ["CTR_RD ctr=0x0002 clear=1", "NOP",
                     "TBL_RD table=NODE tree=0 stage=3 index=5 gen=0 addr=65536",
                     "RAW opcode=0x3f tree=1 index=9 data_a=0x55 data_b=0x1",
                     "ACT_WR index=2 rec=0x0000000000000002 name=DENY",
                     "RULE_WR tree=0 stage=1 bucket=0x012 valid=0"]:
            desc = parse_desc_line(IPV4, line)
            self.assertEqual(parse_desc_line(IPV4, format_desc(IPV4, desc)), desc)
        raw = Encoder(IPV4).encode(parse_desc_line(IPV4, "RAW opcode=0x3f tree=1 index=9 data_a=0x55"))
        self.assertEqual(raw, 0x3F | (1 << 8) | (9 << 32) | (0x55 << 128))


class LookupTest(unittest.TestCase):
    def test_four_rule_table(self):
        ruleset = four_rules()
        geometry = Geometry(IPV4, 4, 12, 8)
        forest = Forest(ruleset, geometry)
        walker = Walker(geometry)
        walker.apply_all(encode_all(IPV4, forest.descriptors(1) + [Descriptor("COMMIT")]))
        deny, permit = forest.actions["DENY"], forest.actions["PERMIT"]
        packets = [((0x8C745219, 0x8C74EC0A, 6, 1222, 80, 0), (1, deny)),
                   ((0x8C745201, 0x8C74144D, 6, 1333, 80, 0), (2, deny)),
                   ((0x8C745200, 0x8C741437, 17, 1024, 1055, 0), (3, permit))]
        for key, want in packets:
            self.assertEqual(walker.lookup(key), want)
        self.assertEqual(walker.action[deny], 0xd1)

    def test_profiles(self):
        for profile in ("min", "ipv4", "ipv6"):
            for style, count in (("acl", 400), ("fw", 200)):
                with self.subTest(profile=profile, style=style):
                    ruleset = rule_set(LAYOUTS[profile], style, count, 7, ties=True)
                    run_lookups(self, ruleset, Geometry(LAYOUTS[profile], 4, 12, 8))

    def test_parameter_range(self):
        builds = [(1, 20, 16, 300), (8, 4, 16, 300), (8, 20, 2, 300), (1, 12, 8, 200),
                  (4, 4, 2, 120), (8, 12, 16, 400), (1, 4, 2, 40)]
        for trees, levels, stages, count in builds:
            with self.subTest(trees=trees, levels=levels, stages=stages):
                ruleset = rule_set(IPV4, "acl", count, trees * 100 + levels)
                forest = run_lookups(self, ruleset, Geometry(IPV4, trees, levels, stages))
                self.assertLessEqual(len(forest.trees), trees)

    def test_larger_table(self):
        ruleset = rule_set(IPV4, "acl", 4000, 11)
        forest = run_lookups(self, ruleset, Geometry(IPV4, 4, 12, 8), key_count=2000)
        self.assertGreater(sum(len(t.tree.rules) for t in forest.trees), 0)

    def test_hiding(self):
        # Rule 1 covers rules 2 and 3 and hides them. Rule 4 holds flags
        # 0x02/0x12, whose range runs from 0x02 to 0xef, over rule 5
        # (flags 0x12), which it must not hide because it does not match it.
        text = [(1, "10.9.0.0/16", "*", "DENY"), (2, "10.9.1.0/24", "*", "PERMIT"),
                (3, "10.9.1.7/32", "*", "DENY"), (4, "10.8.0.0/16", "0x02/0x12", "DENY"),
                (5, "10.8.0.0/16", "0x12/0xff", "PERMIT"), (6, "*", "*", "PERMIT")]
        rules = []
        for number, da, flags, act in text:
            values = ["*", da, "*", "*", "*", flags]
            rules.append(Rule(number, number, [parse_field(f, v)
                                               for f, v in zip(IPV4.fields, values)], act))
        ruleset = RuleSet(IPV4, rules, {"DENY": 0xd1, "PERMIT": 0xa2})
        geometry = Geometry(IPV4, 1, 12, 2)
        forest = Forest(ruleset, geometry)
        stored = {rules[r].rule_id for t in forest.trees for b in t.buckets for r in b.rules}
        self.assertNotIn(2, stored)
        self.assertNotIn(3, stored)
        self.assertIn(5, stored)
        walker = Walker(geometry)
        walker.apply_all(encode_all(IPV4, forest.descriptors(1) + [Descriptor("COMMIT")]))
        deny, permit = forest.actions["DENY"], forest.actions["PERMIT"]
        packets = [((1, 0x0A090107, 6, 1, 80, 0), (1, deny)),
                   ((1, 0x0A080107, 6, 1, 80, 0x12), (5, permit)),
                   ((1, 0x0A080107, 6, 1, 80, 0x02), (4, deny)),
                   ((1, 0x0B080107, 6, 1, 80, 0x02), (6, permit))]
        for key, want in packets:
            self.assertEqual(walker.lookup(key), want)
        run_lookups(self, ruleset, geometry)

    def test_mismatch_is_caught(self):
        ruleset = rule_set(IPV4, "acl", 200, 4)
        geometry = Geometry(IPV4, 2, 12, 8)
        forest = Forest(ruleset, geometry)
        descs = forest.descriptors(1) + [Descriptor("COMMIT")]
        leaf = next(d for d in descs if d.op == "LEAF_WR" and bin(d.args["mask"]).count("1") > 1)
        leaf.args["mask"] &= leaf.args["mask"] - 1
        sample = keys(IPV4, ruleset.rules, 3000, 2)
        with self.assertRaises(CaseError):
            check_epochs(geometry, descs, [(ruleset, forest.actions)], sample)

    def test_live_generation_refused(self):
        geometry = Geometry(IPV4, 1, 12, 8)
        walker = Walker(geometry)
        with self.assertRaises(TableError):
            walker.apply(Encoder(IPV4).encode(parse_desc_line(IPV4, "ROOT_WR tree=0 root=none gen=0")))


class UpdateTest(unittest.TestCase):
    def test_three_epochs(self):
        first = rule_set(IPV4, "acl", 150, 21)
        second = rule_set(IPV4, "acl", 170, 22)
        third = rule_set(IPV4, "fw", 120, 23)
        for trees, levels, stages in ((4, 12, 8), (1, 20, 16), (8, 4, 2)):
            with self.subTest(trees=trees, levels=levels, stages=stages):
                geometry = Geometry(IPV4, trees, levels, stages)
                with tempfile.TemporaryDirectory() as tmp:
                    checked, _ = write_case(tmp, "update", geometry, [first, second, third],
                                            300, 1, [], [0, 1, 0])
                    self.assertEqual(checked, 900)
                    self.assertTrue(os.path.exists(os.path.join(tmp, "update.e2.rules")))

    def test_region_overlap_is_caught(self):
        first = rule_set(IPV4, "acl", 100, 31)
        second = rule_set(IPV4, "acl", 100, 32)
        geometry = Geometry(IPV4, 2, 12, 8)
        with tempfile.TemporaryDirectory() as tmp:
            with self.assertRaises(TableError):
                write_case(tmp, "bad", geometry, [first, second], 50, 1, [], [0, 0])


if __name__ == "__main__":
    unittest.main(verbosity=2)
