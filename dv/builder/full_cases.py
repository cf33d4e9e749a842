#!/usr/bin/env python3
"""Writes the full-size table cases of the long top-level tests (make test-full)."""

import argparse
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cases import check_epochs, CaseError
from descriptors import write_text
from forest import FitError
from generate import rule_set, keys as mixed_keys, corner_keys
from layout import LAYOUTS, Geometry
from rules import Rule, RuleSet, format_key
from update import Table, UpdateError
from walker import LinearSearch

# Same generators, counts and seed as the fit check
TABLES = [("acl", 32768), ("fw", 16384)]


def key_mix(layout, rules, count, seed):
    half = count // 2
    out = corner_keys(layout, rules, half, seed) + mixed_keys(layout, rules, count - half, seed)
    random.Random(f"mix:{seed}").shuffle(out)
    return out


class Updates:
    """Inserts and deletes on a table loaded over the whole memory, with no
    rebuild to fall back on.

    An insert that finds the trees and the bank full is taken back with a
    delete of the same rule. A delete of a rule that hides others puts them
    back, which can need room that is not there either, so a copy of the
    table is kept before such a delete and taken instead when it fails.
    """

    def __init__(self, table, style, seed, layout, count):
        self.table = table
        self.rng = random.Random(f"full_updates:{style}:{seed}")
        self.fresh = rule_set(layout, style, count, seed + 2000).rules
        self.rng.shuffle(self.fresh)
        self.loaded = [r for r in table.rules if r not in table.hidden]
        self.rng.shuffle(self.loaded)
        self.hiding = sorted(table.hidden)
        self.rng.shuffle(self.hiding)
        self.inserted = []
        self.next_id = max(table.rules) + 1
        self.changed = []
        self.counts = dict(inserts=0, deletes=0, refused_inserts=0, hiding_deletes=0,
                           refused_deletes=0, put_back=0)
        self.places = {}

    def insert(self):
        table = self.table
        template = self.fresh.pop()
        rule = Rule(self.next_id, self.rng.randint(1, 2 * len(table.rules)),
                    list(template.fields), template.action)
        self.next_id += 1
        try:
            kind = table.insert(rule)[0]
        except UpdateError:
            table.delete(rule.rule_id)
            self.counts["refused_inserts"] += 1
            return False
        self.places[kind] = self.places.get(kind, 0) + 1
        self.inserted.append(rule.rule_id)
        self.changed.append(rule)
        self.counts["inserts"] += 1
        return True

    def delete(self):
        # Hiding rules are few, so they get a share of their own
        roll = self.rng.random()
        if self.hiding and roll < 0.3:
            pool = self.hiding
        elif self.inserted and roll < 0.6:
            pool = self.inserted
        else:
            pool = self.loaded
        victim = pool.pop(self.rng.randrange(len(pool)))
        table = self.table
        rule = table.rules[victim]
        hidden = table.hidden.get(victim, set())
        if not hidden:
            table.delete(victim)
        else:
            back = {r for t, r in hidden if r in table.rules and r in table.trees[t].rules}

            saved = table.copy()
            try:
                table.delete(victim)
            except UpdateError:
                self.table = saved
                self.counts["refused_deletes"] += 1
                return False
            self.counts["hiding_deletes"] += 1
            self.counts["put_back"] += len(back)
            self.changed += [table.rules[r] for r in sorted(back)]
        self.changed.append(rule)
        self.counts["deletes"] += 1
        return True

    def run(self, count, size):
        """`size` updates per COMMIT. Returns the epochs and the descriptors."""
        epochs, descs, done = [], [], 0
        while done < count:
            for _ in range(min(size, count - done)):
                if self.fresh and self.rng.random() < 0.55 and self.insert():
                    done += 1
                    continue
                while not self.delete():
                    pass
                done += 1
            epochs.append((self.table.commit(), dict(self.table.actions)))
            descs += self.table.take()
        return epochs, descs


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
    table = Table(geometry)
    forest = table.load(ruleset, whole=True)
    placed = sum(len(build.tree.rules) for build in forest.trees) + len(forest.bank)
    hiding = len(table.hidden)
    print(f"{name}: {placed} of {count} rules placed, {len(forest.bank)} in the overflow bank, "
          f"{hiding} rules hide others, {time.time() - start:.0f} s", flush=True)
    if placed != count:
        raise CaseError(f"{name}: the build placed {placed} of {count} rules")

    epochs = [(table.commit(), dict(table.actions))]
    load = table.take()
    first_commit = next(k for k, d in enumerate(load) if d.op == "COMMIT")
    updates = Updates(table, style, args.seed, layout, args.updates)
    update_epochs, update_descs = updates.run(args.updates, args.per_commit)
    epochs += update_epochs
    descs = load + update_descs
    counts = updates.counts
    print(f"{name}: {first_commit + 1} descriptors to the first COMMIT, {len(load)} with the "
          f"copies to the other generation, {len(descs)} in all", flush=True)
    print(f"{name}: {counts['inserts']} inserts {updates.places}, {counts['refused_inserts']} "
          f"refused, {counts['deletes']} deletes in {len(update_epochs)} COMMITs, "
          f"{counts['hiding_deletes']} of hiding rules putting back {counts['put_back']}, "
          f"{counts['refused_deletes']} refused", flush=True)

    # Every key of the load against the first epoch, then the update keys
    # against every epoch and both generations at the end
    placed_rules = epochs[0][0].rules
    load_keys = key_mix(layout, placed_rules, args.keys, args.seed)
    checked = check_epochs(geometry, descs[:first_commit + 1], epochs[:1], load_keys)
    all_rules = {r.rule_id: r for ruleset_e, _ in epochs for r in ruleset_e.rules}
    update_keys = key_mix(layout, updates.changed, args.update_keys // 2, args.seed + 1)
    update_keys += mixed_keys(layout, list(all_rules.values()),
                              args.update_keys - len(update_keys), args.seed + 2)
    random.Random(f"update_keys:{args.seed}").shuffle(update_keys)
    checked += check_epochs(geometry, descs, epochs, update_keys[:args.check_keys], both=True)
    print(f"{name}: {checked} lookups checked against the linear search, "
          f"{time.time() - start:.0f} s", flush=True)

    header = [f"{style} table of {count} rules (seed {args.seed}), {placed} placed, then "
              f"{counts['inserts']} inserts and {counts['deletes']} deletes "
              f"({counts['hiding_deletes']} of hiding rules) in {len(update_epochs)} COMMITs.",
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
