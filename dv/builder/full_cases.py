#!/usr/bin/env python3
"""Writes the full-size table cases of the long top-level tests (make test-full)."""

import argparse
import os
import random
import sys
import time
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import forest as forest_module
from cases import check_epochs, CaseError
from cutting import TreeBuilder
from descriptors import write_text
from forest import Forest, FitError, Options
from generate import rule_set, keys as mixed_keys
from layout import LAYOUTS, Geometry
from rules import Rule, RuleSet, field_interval, format_key
from update import Table, TreeState, UpdateError
from walker import LinearSearch

# Same generators, counts and seed as the fit check
TABLES = [("acl", 32768), ("fw", 16384)]


class PinRecorder(TreeBuilder):
    """Tree builder that remembers every rule it pins over shadowed rules.

    A pinned rule hides the rules behind it in some node, so deleting it
    would uncover rules that the node no longer holds. We record the pins of
    every attempt of the build, which is a superset of those of the build
    that is kept.
    """

    pinned_rules = set()

    def build(self, members):
        tree = super().build(members)
        PinRecorder.pinned_rules.update(int(r) for r in np.flatnonzero(self.pinned))
        return tree


class WholeTable(Table):
    """An update table loaded over the whole memory of every tree.

    The update module loads into the lower half so that a rebuild can use the
    upper one, but the full-size tables need both halves. Inserts and deletes
    work as usual. With no spare half there is no rebuild, so an insert that
    finds the trees and the overflow bank full is refused. load_forest
    follows Table.load but takes a build that has already been made.
    """

    def __init__(self, geometry):
        super().__init__(geometry)
        self.trees = [TreeState(geometry, None) for _ in range(geometry.num_trees)]

    def load_forest(self, forest, ruleset, placed):
        numbers = ruleset.rules
        self.actions = dict(forest.actions)
        self.records = {name: ruleset.actions.get(name, index)
                        for name, index in self.actions.items()}
        for number in placed:
            self.rules[numbers[number].rule_id] = numbers[number]
        for build in forest.trees:
            self._import(build.number, build.tree, build.placement, build.buckets, numbers)
        for index, number in forest.bank_entries().items():
            self.bank[index] = numbers[number].rule_id
        for fid in forest.major[:2]:
            ends = forest.space.endpoints[fid]
            limit = max(2 * self.geo.bucket_stages, len(ends) // 256)
            self.largeness.append((int(fid), ends, limit))
        for desc in forest.descriptors(self.next_gen):
            self._emit(desc.op, desc.args)

    def rebuild(self, t):
        raise UpdateError(f"tree {t}: no spare half for a rebuild")


def placed_numbers(forest):
    numbers = set()
    for build in forest.trees:
        numbers.update(int(r) for r in build.tree.rules)
    numbers.update(int(r) for r in forest.bank)
    return sorted(numbers)


def build_forest(ruleset, geometry):
    """The fit check's build of the rule set, or, when it does not fit, the
    attempt that places the most rules."""
    PinRecorder.pinned_rules = set()
    forest_module.TreeBuilder = PinRecorder
    try:
        best = None
        for limit in Options().dup_limits:
            attempt = Forest.__new__(Forest)
            try:
                attempt.__init__(ruleset, geometry, replace(Options(), dup_limits=(limit,)))
                return attempt, True
            except FitError as err:
                if err.partial is None:
                    continue
                count = len(placed_numbers(attempt))
                if best is None or count > best[0]:
                    best = (count, attempt)
        if best is None:
            raise CaseError("no attempt of the build placed any rule")
        return best[1], False
    finally:
        forest_module.TreeBuilder = TreeBuilder


def corner_keys(layout, rules, count, seed):
    """Keys at a corner of a random rule's box, each field at an end of the
    rule's range or one step outside it."""
    rng = random.Random(f"corners:{layout.name}:{count}:{seed}")
    out = []
    for _ in range(count):
        rule = rng.choice(rules)
        key = []
        for fld, operands in zip(layout.fields, rule.fields):
            low, high = field_interval(fld, operands)
            roll = rng.random()
            if roll < 0.4:
                value = low
            elif roll < 0.8:
                value = high
            elif roll < 0.9:
                value = low - 1 if low > 0 else high
            else:
                value = high + 1 if high < fld.max else low
            key.append(value)
        out.append(tuple(key))
    return out


def key_mix(layout, rules, count, seed):
    half = count // 2
    out = corner_keys(layout, rules, half, seed) + mixed_keys(layout, rules, count - half, seed)
    random.Random(f"mix:{seed}").shuffle(out)
    return out


def transactions(table, style, count, size, seed, pinned_ids, layout):
    """Inserts and deletes, `size` per COMMIT. Deletes take loaded rules that
    hide no other rule and rules inserted before. An insert that finds the
    trees and the overflow bank full is taken back and a delete done instead."""
    rng = random.Random(f"full_updates:{style}:{seed}")
    fresh = rule_set(layout, style, count, seed + 2000).rules
    rng.shuffle(fresh)
    loaded = [r for r in table.rules if r not in pinned_ids]
    rng.shuffle(loaded)
    inserted = []
    next_id = max(table.rules) + 1
    epochs, changed, outcomes = [], [], []
    deletes = inserts = 0
    done = 0
    while done < count:
        for _ in range(min(size, count - done)):
            if fresh and rng.random() < 0.55:
                template = fresh.pop()
                rule = Rule(next_id, rng.randint(1, 2 * len(table.rules)), list(template.fields),
                            template.action)
                next_id += 1
                try:
                    outcomes.append(table.insert(rule)[0])
                except UpdateError:
                    # Only the rule's entry is left to undo: a tree that
                    # refused it has been restored, and the action is known
                    del table.rules[rule.rule_id]
                    outcomes.append("refused")
                else:
                    inserted.append(rule.rule_id)
                    changed.append(rule)
                    inserts += 1
                    done += 1
                    continue
            pool = inserted if inserted and rng.random() < 0.4 else loaded
            victim = pool.pop(rng.randrange(len(pool)))
            changed.append(table.rules[victim])
            table.delete(victim)
            deletes += 1
            done += 1
        epochs.append((table.commit(), dict(table.actions)))
    kinds = {kind: outcomes.count(kind) for kind in sorted(set(outcomes))}
    return epochs, changed, inserts, deletes, kinds


def write_keys(layout, keys, path, header, search=None):
    with open(path, "w") as out:
        for line in header:
            out.write(f"# {line}\n")
        for key in keys:
            if search is None:
                out.write(format_key(layout, key) + "\n")
            else:
                best = search.lookup(key)
                out.write(format_key(layout, key, "miss" if best is None else best.rule_id)
                          + "\n")


def write_delta(base, previous, current, header):
    """One epoch as the change from the one before: a rule file of the rules
    added and a list of the rule ids removed, one per line."""
    before = {r.rule_id for r in previous.rules}
    after = {r.rule_id for r in current.rules}
    added = [r for r in current.rules if r.rule_id not in before]
    RuleSet(current.layout, added, {}).write(base + ".added.rules", header)
    with open(base + ".deleted", "w") as out:
        for rule_id in sorted(before - after):
            out.write(f"{rule_id}\n")


def full_case(args, geometry, style, count):
    layout = geometry.layout
    name = f"full_{style}"
    start = time.time()
    ruleset = rule_set(layout, style, count, args.seed)
    forest, whole = build_forest(ruleset, geometry)
    placed = placed_numbers(forest)
    pinned_ids = {ruleset.rules[n].rule_id for n in PinRecorder.pinned_rules}
    print(f"{name}: {len(placed)} of {count} rules placed ({'whole' if whole else 'best attempt'}), "
          f"{len(forest.bank)} in the overflow bank, {time.time() - start:.0f} s", flush=True)

    table = WholeTable(geometry)
    table.load_forest(forest, ruleset, placed)
    epochs = [(table.commit(), dict(table.actions))]
    first_commit = next(k for k, d in enumerate(table.out) if d.op == "COMMIT")
    load_count = len(table.out)
    update_epochs, changed, inserts, deletes, kinds = transactions(
        table, style, args.updates, args.per_commit, args.seed, pinned_ids, layout)
    epochs += update_epochs
    descs = table.take()
    print(f"{name}: {first_commit + 1} descriptors to the first COMMIT, {load_count} with the "
          f"copies to the other generation, {len(descs)} in all, "
          f"{inserts} inserts ({kinds}), {deletes} deletes in {len(update_epochs)} COMMITs",
          flush=True)

    # Every key of the load against the first epoch, then the update keys
    # against every epoch and both generations at the end
    placed_rules = epochs[0][0].rules
    load_keys = key_mix(layout, placed_rules, args.keys, args.seed)
    checked = check_epochs(geometry, descs[:first_commit + 1], epochs[:1], load_keys)
    all_rules = {r.rule_id: r for ruleset_e, _ in epochs for r in ruleset_e.rules}
    update_keys = key_mix(layout, changed, args.update_keys // 2, args.seed + 1)
    update_keys += mixed_keys(layout, list(all_rules.values()),
                              args.update_keys - len(update_keys), args.seed + 2)
    random.Random(f"update_keys:{args.seed}").shuffle(update_keys)
    checked += check_epochs(geometry, descs, epochs, update_keys[:args.check_keys], both=True)
    print(f"{name}: {checked} lookups checked against the linear search, "
          f"{time.time() - start:.0f} s", flush=True)

    header = [f"{style} table of {count} rules (seed {args.seed}), {len(placed)} placed, then "
              f"{inserts} inserts and {deletes} deletes in {len(update_epochs)} COMMITs.",
              f"Generated by dv/builder/full_cases.py for {layout.name}, {geometry.num_trees} "
              f"trees, {geometry.node_stages} levels, {geometry.bucket_stages} bucket stages, "
              f"{geometry.ovf_entries} overflow entries."]
    base = os.path.join(args.out, name)
    write_text(layout, descs, base + ".desc", header)
    epochs[0][0].write(base + ".e0.rules", header + ["Epoch 0."])
    for number in range(1, len(epochs)):
        write_delta(f"{base}.e{number}", epochs[number - 1][0], epochs[number][0],
                    header + [f"Epoch {number} from epoch {number - 1}."])
    write_keys(layout, load_keys, base + ".keys", header, LinearSearch(layout, placed_rules))
    write_keys(layout, update_keys, base + ".update.keys", header)
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default="ipv4", choices=sorted(LAYOUTS))
    parser.add_argument("--trees", type=int, default=4)
    parser.add_argument("--node-stages", type=int, default=12)
    parser.add_argument("--bucket-stages", type=int, default=8)
    parser.add_argument("--ovf-entries", type=int, default=256)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=20000)
    parser.add_argument("--updates", type=int, default=500)
    parser.add_argument("--per-commit", type=int, default=50)
    parser.add_argument("--update-keys", type=int, default=10000)
    parser.add_argument("--check-keys", type=int, default=3000)
    parser.add_argument("--only", help="one table style")
    args = parser.parse_args()

    layout = LAYOUTS[args.profile]
    geometry = Geometry(layout, args.trees, args.node_stages, args.bucket_stages, None,
                        args.ovf_entries)
    os.makedirs(args.out, exist_ok=True)
    try:
        for style, count in TABLES:
            if args.only in (None, style):
                full_case(args, geometry, style, count)
    except (FitError, CaseError, UpdateError) as err:
        print(f"full_cases: {err}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
