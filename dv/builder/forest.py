"""A forest of trees for one rule set, its memory use and its descriptors.

Rules are sorted into groups by which of the two main fields they are wide
in, and each group gets a tree that does not cut its wide field. Narrow rules
fill the trees up to their merged buckets, and the last tree takes the rules
wide in both fields with whatever the others push up or leave. The last tree
pushes nothing: whatever it cannot hold makes the build fail.
"""

from dataclasses import dataclass

import numpy as np

import ecc
from buckets import merge
from cutting import RankSpace, TreeBuilder, Internal, Leaf, CapacityError
from descriptors import Descriptor
from layout import BASE_W, LEAF_W, ACTIONS
from rules import field_interval
from placement import place, PlacementError


class FitError(Exception):
    pass


@dataclass
class Options:
    dup_limits: tuple = (8, 32, 256)
    leaf_limit: int = 0
    fill_target: float = 0.97
    attempts: int = 6
    straddle: float = 0.1


class TreeBuild:
    def __init__(self, number, tree, placement, buckets):
        self.number = number
        self.tree = tree
        self.placement = placement
        self.buckets = buckets


def action_indices(ruleset, region):
    first = 4096 if region == 1 else 1
    limit = 4096 if region == 0 else ACTIONS
    names = list(ruleset.actions)
    for rule in ruleset.rules:
        if rule.action not in ruleset.actions and rule.action not in names:
            names.append(rule.action)
    if first + len(names) > limit:
        raise FitError(f"{len(names)} actions do not fit")
    return {name: first + k for k, name in enumerate(names)}


class Forest:
    def __init__(self, ruleset, geometry, options=None, trace=False):
        self.trace = trace
        self.ruleset = ruleset
        self.geo = geometry
        self.options = options or Options()
        self.trees = []
        self.space = RankSpace(ruleset.layout, ruleset.rules)
        self.actions = action_indices(ruleset, geometry.region)
        self._build()

    # Build

    def _groups(self):
        """Rule numbers of the four largeness groups, each in address order.

        A rule is wide in a field when it spans more than 1/256 of the
        field's elementary intervals (and at least two leaves' worth). We
        look at the two fields with the most endpoints. Group 0 is narrow in
        both, group 1 wide in the first only, group 2 wide in the second only
        and group 3 wide in both.
        """
        space, nfields = self.space, len(self.ruleset.layout.fields)
        count = len(self.ruleset.rules)
        self._major = np.argsort(-space.top, kind="stable")[:2]
        wide = []
        for f in self._major:
            limit = max(2 * self.geo.bucket_stages, space.top[f] // 256)
            wide.append(space.hi[f] - space.lo[f] + 1 > limit)
        if nfields < 2:
            wide.append(np.zeros(count, dtype=bool))
        self._group = np.select([wide[0] & wide[1], wide[0], wide[1]], [3, 1, 2], default=0)
        everything = self._order(np.arange(count, dtype=np.int64))
        return [everything[self._group[everything] == g] for g in range(4)]

    def _order(self, members):
        """Rules in address order, by the first main field and then the second."""
        space = self.space
        keys = [space.lo[f][members] for f in self._major[::-1]]
        return members[np.lexsort(keys)]

    def _plan(self, groups):
        """Cut fields and first rules of every tree, in build order.

        Group 1 gets a tree that never cuts its wide field, group 2 likewise,
        and the last tree takes group 3 with whatever the others leave. The
        trees in between start empty and take narrow rules, and once those
        run out, the rules meant for the last tree. With fewer trees, groups 2
        and then 1 go to the last tree.
        """
        nfields = len(self.ruleset.layout.fields)
        every = np.ones(nfields, dtype=bool)
        plan, last = [], [groups[3]]
        for g in (1, 2):
            if groups[g].size and len(plan) < self.geo.num_trees - 1:
                fields = every.copy()
                fields[self._major[g - 1]] = False
                plan.append((fields, groups[g]))
            else:
                last.append(groups[g])
        while len(plan) < self.geo.num_trees - 1:
            plan.append((every, groups[0][:0]))
        plan.append((every, np.concatenate(last)))
        return plan

    def _fit_tree(self, number, core, filler, last, fields):
        """Builds tree `number` from its own rules and a slice of `filler`.
        The slice grows while the tree has room and shrinks when it
        overflows. A tree that takes every remaining rule and still has room
        raises its duplication limit, so it keeps rules it would otherwise
        push up."""
        geo, opts = self.geo, self.options
        members = np.concatenate([core, filler])
        node_cap = sum(geo.level_span(level)[1] for level in range(geo.node_stages))
        bucket_start, bucket_cap = geo.bucket_span()
        slot_cap = bucket_cap * geo.bucket_stages
        limit = None if last else self.dup_limit
        if last:
            size = len(members)
        else:
            size = min(len(members), max(len(core), int(slot_cap * 0.8)))
        best = None
        for _ in range(opts.attempts):
            builder = TreeBuilder(self.space, geo.bucket_stages, geo.node_stages, limit,
                                  max_nodes=(node_cap + geo.leaf_span()[1]) * 5 // 4,
                                  leaf_limit=opts.leaf_limit or None,
                                  fields=None if last else fields, straddle=opts.straddle)
            try:
                tree = builder.build(members[:size])
                use, result = self._try_tree(number, tree, bucket_start, bucket_cap)
            except CapacityError as err:
                self._why = str(err)
                use, result = 2.0, None
            if self.trace:
                print(f"tree {number}: {size} of {len(members)} rules ({len(core)} own), "
                      f"limit {limit}, use {use:.3f}, "
                      f"{'fits' if result is not None else self._why}", flush=True)
            if result is not None:
                if best is None or len(result.tree.rules) > len(best[1].tree.rules):
                    best = (size, result)
                if last or use > opts.fill_target * 0.97:
                    break
                if size < len(members):
                    size = min(len(members), int(size * opts.fill_target / max(use, 0.05)))
                elif len(result.tree.pushed) and limit < 4096:
                    limit *= 4
                else:
                    break
            else:
                if last or (best is not None and best[0] == size):
                    break
                size = int(size * min(opts.fill_target / use, 0.97))
                if best is not None and size <= best[0]:
                    break
        if best is None:
            if last:
                raise FitError(f"tree {number}: the last tree does not fit ({self._why})")
            empty = TreeBuilder(self.space, geo.bucket_stages, geo.node_stages).build(members[:0])
            result = TreeBuild(number, empty, place(empty, geo), [])
            return result, members
        size, result = best
        if len(result.tree.failed):
            raise FitError(f"tree {number}: {len(result.tree.failed)} rules fit no leaf")
        left = np.concatenate([result.tree.pushed, members[size:]])
        return result, left

    def _try_tree(self, number, tree, bucket_start, bucket_cap):
        geo = self.geo
        internals, leaves = tree.walk()
        leaf_cap = geo.leaf_span()[1]
        try:
            placement = place(tree, geo)
        except PlacementError as err:
            self._why = str(err)
            node_cap = sum(geo.level_span(level)[1] for level in range(geo.node_stages))
            return max(1.2, len(internals) / node_cap, len(leaves) / leaf_cap), None
        buckets = merge(leaves, geo.bucket_stages, bucket_start, 1 << 30)
        use = max(len(buckets) / bucket_cap, len(leaves) / leaf_cap)
        if len(buckets) > bucket_cap:
            self._why = f"{len(buckets)} merged buckets against {bucket_cap}"
            return use, None
        return use, TreeBuild(number, tree, placement, buckets)

    def _build(self):
        """Tries the duplication limits in turn: a higher limit keeps more
        copies in the early trees and leaves fewer rules to the last one."""
        for limit in self.options.dup_limits:
            self.dup_limit = limit
            self.trees = []
            try:
                self._build_once()
                return
            except FitError as err:
                failure = err
                if self.trace:
                    print(f"duplication limit {limit}: {err}")
        raise failure

    def _build_once(self):
        rules = self.ruleset.rules
        groups = self._groups()
        plan = self._plan(groups)
        narrow, rest = groups[0], self._order(plan[-1][1])
        for number, (fields, own) in enumerate(plan):
            last = number == len(plan) - 1
            if last:
                own, filler = self._order(np.concatenate([narrow, rest])), own[:0]
            elif narrow.size:
                filler = narrow
            else:
                filler, rest = rest, rest[:0]
            build, left = self._fit_tree(number, own, filler, last, fields)
            self.trees.append(build)

            # Narrow rules that did not fit wait for the next tree, the rest
            # go on to the last tree.
            if filler is narrow:
                waiting = np.zeros(len(rules), dtype=bool)
                waiting[left] = True
                waiting[build.tree.pushed] = False
                narrow = narrow[waiting[narrow]]
                left = left[~waiting[left]]
            rest = self._order(np.concatenate([rest, left]))
        placed = sum(len(t.tree.rules) for t in self.trees)
        if placed != len(rules):
            raise FitError(f"{placed} of {len(rules)} rules placed")

    # Memory use

    def memory(self):
        layout, geo = self.ruleset.layout, self.geo
        nodes = sum(len(t.placement.nodes) for t in self.trees)
        leaves = sum(len(t.placement.leaves) for t in self.trees)
        buckets = sum(len(t.buckets) for t in self.trees)
        slots = sum(len(b.rules) for t in self.trees for b in t.buckets)
        words = {
            "node": (nodes, ecc.word_w(layout.node_w)),
            "base": (2 * nodes, ecc.word_w(BASE_W)),
            "leaf": (leaves, ecc.word_w(LEAF_W)),
            "slot": (slots, ecc.word_w(layout.slot_w)),
            "vis": (2 * buckets, ecc.word_w(geo.bucket_stages)),
        }
        total = sum(count * width for count, width in words.values())
        return {"words": words, "bits": total, "buckets": buckets,
                "bytes_per_rule": total / 8 / max(1, len(self.ruleset.rules)),
                "slots_per_rule": slots / max(1, len(self.ruleset.rules)),
                "rules_per_tree": [len(t.tree.rules) for t in self.trees],
                "levels": [t.placement.level_use for t in self.trees]}

    # Descriptors

    def descriptors(self, gen):
        layout, rules = self.ruleset.layout, self.ruleset.rules
        out = []
        for name, index in self.actions.items():
            rec = self.ruleset.actions.get(name, index)
            out.append(Descriptor("ACT_WR", {"index": index, "rec": rec, "name": name}))
        for build in self.trees:
            t = build.number
            for bucket in build.buckets:
                for stage, number in enumerate(bucket.rules):
                    rule = rules[number]
                    args = {"tree": t, "stage": stage, "bucket": bucket.index,
                            "rule": {"id": rule.rule_id, "prio": rule.prio, "fields": rule.fields,
                                     "act": rule.action}}
                    if stage == len(bucket.rules) - 1:
                        args.update(vis=(1 << len(bucket.rules)) - 1, gen=gen)
                    out.append(Descriptor("RULE_WR", args))
            for leaf in build.placement.leaves:
                out.append(Descriptor("LEAF_WR", {"tree": t, "index": leaf.index,
                                                  "bucket": leaf.bucket, "mask": leaf.mask}))
            for node, (level, index) in reversed(build.placement.nodes):
                kinds = ["I" if isinstance(c, Internal) else "L" if isinstance(c, Leaf) else "E"
                         for c in node.children]
                args = {"tree": t, "level": level, "index": index, "cuts": node.cuts,
                        "children": kinds, "gen": gen}
                if id(node) in build.placement.nbase:
                    args["nbase"] = build.placement.nbase[id(node)]
                if id(node) in build.placement.lbase:
                    args["lbase"] = build.placement.lbase[id(node)]
                out.append(Descriptor("NODE_WR", args))
        for t in range(self.geo.num_trees):
            root = self.trees[t].placement.root if t < len(self.trees) else None
            out.append(Descriptor("ROOT_WR", {"tree": t, "root": root, "gen": gen}))
        return out
