"""A forest of trees for one rule set, its memory use and its descriptors.

Rules are sorted into groups by which of the two main fields they are wide
in, and each group gets a tree that does not cut its wide field. Narrow rules
fill the trees up to their merged buckets, and the last tree takes the rules
wide in both fields with whatever the others leave. A rule that a tree
pushes up joins the rules of the next tree, and what the last tree pushes
goes to the overflow bank.
"""

from dataclasses import dataclass

import numpy as np

import ecc
from buckets import merge
from cutting import RankSpace, TreeBuilder, Internal, Leaf, CapacityError
from descriptors import Descriptor
from layout import BASE_W, LEAF_W, ACTIONS
from placement import place, PlacementError


class FitError(Exception):
    def __init__(self, message, partial=None):
        super().__init__(message)
        self.partial = partial      # memory() of the best build that missed


@dataclass
class Options:
    dup_limits: tuple = (8, 32, 256)
    leaf_limit: int = 0
    fill_target: float = 0.97
    attempts: int = 6
    straddle: float = 0.1
    last_limits: tuple = (None, 256, 128, 64, 16, 4)
    last_steps: int = 3
    shadow: bool = True
    bank_first: float = 0.75
    futile: bool = False


class TreeBuild:
    def __init__(self, number, tree, placement, buckets):
        self.number = number
        self.tree = tree
        self.placement = placement
        self.buckets = buckets


def action_indices(ruleset, region):
    first = ACTIONS // 2 if region == 1 else 1
    limit = ACTIONS // 2 if region == 0 else ACTIONS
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
        """Rule numbers of the five largeness groups, each in address order.

        A rule is wide in a field when it spans more than 1/256 of the
        field's elementary intervals (and at least two leaves' worth). The
        two fields with the most endpoints are the main ones. Group 0 is
        narrow in both, group 1 wide in the first only, group 2 wide in the
        second only and group 3 wide in both. Group 4 takes the rules of
        group 3 that are narrow in another field with many endpoints (a
        port), which a tree can separate without cutting an address.
        """
        space, nfields = self.space, len(self.ruleset.layout.fields)
        count = len(self.ruleset.rules)
        self.major = np.argsort(-space.top, kind="stable")[:2]
        limits = np.maximum(2 * self.geo.bucket_stages, space.top // 256)
        wide = (space.hi - space.lo + 1) > limits[:, None]
        main = [wide[f] for f in self.major]
        if nfields < 2:
            main.append(np.zeros(count, dtype=bool))
        minor = np.ones(nfields, dtype=bool)
        minor[self.major] = False
        self.minor = minor
        separable = minor & (space.top >= 4 * limits)
        narrow_minor = (~wide[separable]).any(axis=0) if separable.any() else np.zeros(count, bool)
        self._group = np.select([main[0] & main[1] & narrow_minor, main[0] & main[1], main[0],
                                 main[1]], [4, 3, 1, 2], default=0)
        everything = self._order(np.arange(count, dtype=np.int64))
        return [everything[self._group[everything] == g] for g in range(5)]

    def _order(self, members):
        """Rules in address order, by the first main field and then the second."""
        space = self.space
        keys = [space.lo[f][members] for f in self.major[::-1]]
        return members[np.lexsort(keys)]

    def _plan(self, groups):
        """Cut fields, first rules and filler use of every tree, in build
        order.

        Group 1 gets a tree that never cuts its wide field, group 2 likewise,
        and group 4 a tree that cuts only the other fields and takes no
        filler, if the narrow rules are gone by then. The last tree takes
        group 3 with whatever the others leave. The trees in between start
        empty and take narrow rules, and once those run out, the rules meant
        for the last tree. With fewer trees, group 4, group 2 and then group
        1 go to the last tree.
        """
        nfields = len(self.ruleset.layout.fields)
        every = np.ones(nfields, dtype=bool)
        plan, last = [], [groups[3]]
        for g in (1, 2):
            if groups[g].size and len(plan) < self.geo.num_trees - 1:
                fields = every.copy()
                fields[self.major[g - 1]] = False
                plan.append((fields, groups[g], True))
            else:
                last.append(groups[g])
        if groups[4].size and len(plan) < self.geo.num_trees - 1:
            plan.append((self.minor, groups[4], False))
        else:
            last.append(groups[4])
        while len(plan) < self.geo.num_trees - 1:
            plan.append((every, groups[0][:0], True))
        plan.append((every, np.concatenate(last), True))
        return plan

    def _fit_tree(self, number, core, filler, fields):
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
        limit = self.dup_limit
        size = min(len(members), max(len(core), int(slot_cap * 0.8)))
        best = None
        for _ in range(opts.attempts):
            builder = TreeBuilder(self.space, geo.bucket_stages, geo.node_stages, limit,
                                  max_nodes=(node_cap + geo.leaf_span()[1]) * 5 // 4,
                                  leaf_limit=opts.leaf_limit or None,
                                  fields=fields, straddle=opts.straddle,
                                  shadow=opts.shadow, futile=opts.futile)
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
                if use > opts.fill_target * 0.97:
                    break
                if size < len(members):
                    size = min(len(members), int(size * opts.fill_target / max(use, 0.05)))
                elif len(result.tree.pushed) and limit < 4096:
                    limit *= 4
                else:
                    break
            else:
                if best is not None and best[0] == size:
                    break
                size = int(size * min(opts.fill_target / use, 0.97))
                if best is not None and size <= best[0]:
                    break
        if best is None:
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
        copies in the early trees and leaves fewer rules to the last one.
        When none fits, the error carries the memory use of the attempt that
        placed the most rules, with the bank full and the rest left out."""
        best = None
        for limit in self.options.dup_limits:
            self.dup_limit = limit
            self.trees = []
            self.partial = None
            try:
                self._build_once()
                return
            except FitError as err:
                failure = err
                if self.trace:
                    print(f"duplication limit {limit}: {err}")
            if self.partial is not None:
                self.trees.append(self.partial[0])
                self.bank = self.partial[1]
                use = self.memory()
                use["placed"] = sum(use["rules_per_tree"]) + use["bank"]
                if best is None or use["placed"] > best["placed"]:
                    best = use
        raise FitError(str(failure), best)

    def _deep(self, members, room):
        """Rules wide in both main fields that stack deepest over each other.

        Every corner of every member is a sample point. While some point lies
        in more than BUCKET_STAGES members, the member over most such points
        is taken out, at most `room` of them. No cut can separate rules that
        share a point, so these are the rules that make the last tree cut
        deep and copy the others, and the bank holds them at one entry each.
        """
        if room <= 0 or members.size <= self.geo.bucket_stages:
            return members[:0]
        lo, hi = self.space.lo[:, members], self.space.hi[:, members]
        points = np.concatenate([lo, hi], axis=1)
        cover = np.ones((points.shape[1], members.size), dtype=bool)
        for f in range(lo.shape[0]):
            cover &= (lo[f][None, :] <= points[f][:, None]) & (points[f][:, None] <= hi[f][None, :])
        live = np.ones(members.size, dtype=bool)
        taken = []
        while len(taken) < room:
            over = cover[:, live].sum(axis=1) > self.geo.bucket_stages
            if not over.any():
                break
            score = np.where(live, cover[over].sum(axis=0), -1)
            pick = int(np.argmax(score))
            live[pick] = False
            taken.append(pick)
        return members[np.array(taken, dtype=np.int64)]

    def _build_once(self):
        rules = self.ruleset.rules
        groups = self._groups()
        room = int(self.geo.bank_span()[1] * self.options.bank_first)
        early = self._deep(groups[3], room)
        self.early = [int(r) for r in early]
        if early.size:
            groups[3] = groups[3][~np.isin(groups[3], early)]
        plan = self._plan(groups)
        narrow, rest = groups[0], self._order(plan[-1][1])
        carry = narrow[:0]
        self.bank = []
        for number, (fields, own, fill) in enumerate(plan):
            if not fill and narrow.size:
                fields, fill = np.ones_like(fields), True
                rest = self._order(np.concatenate([rest, own]))
                own = own[:0]
            if number == len(plan) - 1:
                members = self._order(np.concatenate([narrow, rest, carry]))
                build, spill = self._fit_last(number, members, len(early))
                self.trees.append(build)
                self.bank = [int(r) for r in early] + [int(r) for r in spill]
                break
            if not fill:
                filler = narrow[:0]
            elif narrow.size:
                filler = narrow
            else:
                filler, rest = rest, rest[:0]
            build, left = self._fit_tree(number, np.concatenate([own, carry]), filler, fields)
            self.trees.append(build)

            # Pushed rules move on to the next tree. Narrow rules that did not
            # fit wait for the next tree too, and the rest go to the last one.
            carry = build.tree.pushed
            moving = np.zeros(len(rules), dtype=bool)
            moving[carry] = True
            left = left[~moving[left]]
            if filler is narrow:
                waiting = np.zeros(len(rules), dtype=bool)
                waiting[left] = True
                narrow = narrow[waiting[narrow]]
                left = left[~waiting[left]]
            rest = self._order(np.concatenate([rest, left]))
        placed = sum(len(t.tree.rules) for t in self.trees) + len(self.bank)
        if placed != len(rules):
            raise FitError(f"{placed} of {len(rules)} rules placed")

    def _fit_last(self, number, members, banked=0):
        """The last tree takes every rule it is given. It first tries without
        push-up, then with falling duplication limits, until what it pushes
        up fits the overflow bank. Between the first limit that fits and
        the one above it that did not, a few more limits are tried, so the
        tree copies rules up to the memory it has left rather than sending
        them to the bank."""
        room = self.geo.bank_span()[1] - banked
        above = None
        for limit in self.options.last_limits:
            result, spill = self._last_once(number, members, limit, room)
            if result is None or len(spill) > room:
                above = limit
                continue
            if limit is None or not len(spill):
                return result, spill
            low, high = limit, above if above is not None else 4 * limit
            for _ in range(self.options.last_steps):
                middle = (low + high) // 2
                if middle in (low, high):
                    break
                again, more = self._last_once(number, members, middle, room)
                if again is not None and len(more) <= len(spill):
                    result, spill, low = again, more, middle
                else:
                    high = middle
            return result, spill
        raise FitError(f"tree {number}: the last tree does not fit ({self._why})")

    def _last_once(self, number, members, limit, room):
        geo, opts = self.geo, self.options
        node_cap = sum(geo.level_span(level)[1] for level in range(geo.node_stages))
        bucket_start, bucket_cap = geo.bucket_span()
        builder = TreeBuilder(self.space, geo.bucket_stages, geo.node_stages, limit,
                              max_nodes=(node_cap + geo.leaf_span()[1]) * 5 // 4,
                              leaf_limit=opts.leaf_limit or None, straddle=opts.straddle,
                              shadow=opts.shadow, futile=opts.futile)
        try:
            tree = builder.build(members)
            use, result = self._try_tree(number, tree, bucket_start, bucket_cap)
        except CapacityError as err:
            self._why = str(err)
            use, result = 2.0, None
        spill = members[:0]
        if result is not None:
            spill = np.union1d(result.tree.pushed, result.tree.failed).astype(np.int64)
            if len(spill) > room:
                self._why = f"{len(spill)} rules left for {room} overflow entries"
        if self.trace:
            print(f"tree {number} (last): {len(members)} rules, limit {limit}, "
                  f"use {use:.3f}, {len(spill)} to the bank, "
                  f"{'fits' if result is not None and len(spill) <= room else self._why}",
                  flush=True)
        if result is not None and len(spill) > room:
            held = len(members) - len(spill)
            if self.partial is None or held > self.partial[2]:
                self.partial = (result, list(self.early) + [int(r) for r in spill[:room]], held)
        return result, spill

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
            "ovf": (len(self.bank), ecc.word_w(layout.slot_w)),
            "ovf_vis": (2 * len(self.bank), ecc.word_w(1)),
        }
        total = sum(count * width for count, width in words.values())
        return {"words": words, "bits": total, "buckets": buckets,
                "bytes_per_rule": total / 8 / max(1, len(self.ruleset.rules)),
                "slots_per_rule": slots / max(1, len(self.ruleset.rules)),
                "rules_per_tree": [len(t.tree.rules) for t in self.trees],
                "bank": len(self.bank), "nodes": nodes, "leaves": leaves, "slots": slots,
                "levels": [t.placement.level_use for t in self.trees]}

    # Descriptors

    def bank_entries(self):
        """Overflow entry of every bank rule, from the start of the region."""
        start = self.geo.bank_span()[0]
        return {start + k: number for k, number in enumerate(self.bank)}

    def descriptors(self, gen, stale=()):
        """Descriptors that load the build into generation `gen`. Overflow
        entries in `stale` may still be visible in `gen` from an earlier
        build and are hidden."""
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
        entries = self.bank_entries()
        for index, number in entries.items():
            rule = rules[number]
            out.append(Descriptor("OVF_WR", {
                "index": index, "vis": 1, "gen": gen,
                "rule": {"id": rule.rule_id, "prio": rule.prio, "fields": rule.fields,
                         "act": rule.action}}))
        for index in sorted(set(stale) - set(entries)):
            out.append(Descriptor("OVF_WR", {"index": index, "vis": 0, "gen": gen}))
        for t in range(self.geo.num_trees):
            root = self.trees[t].placement.root if t < len(self.trees) else None
            out.append(Descriptor("ROOT_WR", {"tree": t, "root": root, "gen": gen}))
        return out
