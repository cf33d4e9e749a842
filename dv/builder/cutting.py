"""Endpoint-cutting trees with push-up.

The cut choice follows "Fast Packet Classification using Recursive
Endpoint-Cutting and Bucket Compression on FPGA" (section 3.1): every field
whose count of distinct values in the node reaches the mean over the fields is
a cut field (at most three, largest counts first), and each gets one minus-1
endpoint picked by the weighted segment-balanced rule. Rules that would be
copied into more leaves than the duplication limit are pushed up into the next
tree (section 3.2). A tree may be kept off some fields, and a chosen cut that
runs through many of a node's rules is dropped while the levels allow. We
work in rank space: every field value is replaced by the index of its
elementary interval, so 128-bit fields cost the same as 16-bit ones.
"""

from bisect import bisect_left
from collections import deque

import numpy as np

from rules import field_interval, field_exact


class CapacityError(Exception):
    pass


class RankSpace:
    def __init__(self, layout, rules):
        self.layout = layout
        self.rules = rules
        count = len(rules)
        nfields = len(layout.fields)
        self.lo = np.zeros((nfields, count), dtype=np.int64)
        self.hi = np.zeros((nfields, count), dtype=np.int64)
        self.exact = np.zeros((nfields, count), dtype=bool)
        self.endpoints = []
        self.top = np.zeros(nfields, dtype=np.int64)
        for fid, fld in enumerate(layout.fields):
            intervals = [field_interval(fld, r.fields[fid]) for r in rules]
            points = set()
            for low, high in intervals:
                if low > 0:
                    points.add(low - 1)
                if high < fld.max:
                    points.add(high)
            ends = sorted(points)
            self.endpoints.append(ends)
            self.top[fid] = len(ends)
            if fld.width <= 62:
                table = np.array(ends, dtype=np.int64)
                lows = np.array([lo for lo, _ in intervals], dtype=np.int64)
                highs = np.array([hi for _, hi in intervals], dtype=np.int64)
                self.lo[fid] = np.searchsorted(table, lows, side="left")
                self.hi[fid] = np.searchsorted(table, highs, side="left")
            else:
                self.lo[fid] = [bisect_left(ends, lo) for lo, _ in intervals]
                self.hi[fid] = [bisect_left(ends, hi) for _, hi in intervals]
            self.exact[fid] = [field_exact(fld, r.fields[fid]) for r in rules]
        order = sorted(range(count), key=lambda i: (rules[i].prio, rules[i].rule_id))
        self.rank = np.empty(count, dtype=np.int64)
        self.rank[order] = np.arange(count)

    def endpoint(self, fid, rank):
        return self.endpoints[fid][rank]


class Internal:
    __slots__ = ("cuts", "children", "hop")

    def __init__(self, cuts, children, hop):
        self.cuts = cuts            # [(field id, endpoint value)]
        self.children = children    # Internal, Leaf or None per child number
        self.hop = hop


class Leaf:
    __slots__ = ("rules", "index", "bucket", "mask")

    def __init__(self, rules):
        self.rules = rules          # rule numbers, best first
        self.index = self.bucket = self.mask = None


class Tree:
    def __init__(self, root, rules, pushed, failed, hidden=None):
        self.root = root            # Internal, Leaf or None
        self.rules = rules          # rule numbers held by this tree
        self.pushed = pushed        # rule numbers left for the next tree
        self.failed = failed        # rule numbers that fit nowhere (last tree)
        self.hidden = hidden or {}  # hiding rule number -> rule numbers it hid

    def walk(self):
        """Internal nodes and leaves, parents first."""
        internals, leaves = [], []
        todo = deque([self.root] if self.root is not None else [])
        while todo:
            node = todo.popleft()
            if isinstance(node, Leaf):
                leaves.append(node)
                continue
            internals.append(node)
            todo.extend(c for c in node.children if c is not None)
        return internals, leaves


class _Work:
    __slots__ = ("lo", "hi", "rules", "hop", "cuts", "children", "leaf")

    def __init__(self, lo, hi, rules, hop):
        self.lo, self.hi, self.rules, self.hop = lo, hi, rules, hop
        self.cuts = self.children = self.leaf = None


class TreeBuilder:
    """Builds one tree over a subset of the rules.

    dup_limit is the most leaves a rule may sit in before it is pushed up
    (None keeps every rule, as the last tree must). max_hops is the number of
    internal levels on any path. fields masks the fields the tree may cut.
    With straddle set, a chosen cut that runs through more than that share
    of the node's rules is dropped while another chosen cut stays. With
    shadow, a rule whose part inside a node's box lies inside a better rule
    is dropped from the node, and the pair is kept in `hidden` of the tree.
    With futile, a node whose cuts leave one child with all its rules keeps
    the best ones and pushes the rest.
    """

    def __init__(self, space, bucket_stages, max_hops, dup_limit=None, max_cuts=3,
                 max_nodes=1 << 30, leaf_limit=None, fields=None, straddle=None, shadow=True,
                 futile=False, compact=True, pairwise=1024):
        self.space = space
        self.shadow = shadow
        self.compact = compact
        self.pairwise = pairwise
        self._upper = np.zeros((0, 0), dtype=bool)
        self.futile = futile
        self.fields = None if fields is None else np.asarray(fields, dtype=bool)
        self.straddle = straddle
        self.leaf_limit = leaf_limit or bucket_stages
        self.max_nodes = max_nodes
        self.stages = bucket_stages
        self.max_hops = max_hops
        self.dup_limit = dup_limit
        self.max_cuts = max_cuts

    def build(self, members):
        space = self.space
        count = space.lo.shape[1]
        self.pushed = np.zeros(count, dtype=bool)
        self.hidden = {}
        self.copies = np.zeros(count, dtype=np.int64)
        self.failed = []
        members = np.asarray(members, dtype=np.int64)
        members = members[np.argsort(space.rank[members], kind="stable")]
        if members.size == 0:
            return Tree(None, members, members, [])
        self.copies[members] = 1
        nfields = space.lo.shape[0]
        root = _Work(np.zeros(nfields, dtype=np.int64), space.top.copy(), members, 0)
        queue = deque([root])
        made = 1
        while queue:
            children = self._split(queue.popleft())
            made += len(children)
            if made > self.max_nodes:
                raise CapacityError(f"more than {self.max_nodes} nodes and leaves")
            queue.extend(children)
        tree_root = self._finish(root)
        kept = members[~self.pushed[members]]
        failed = np.array(sorted(set(self.failed)), dtype=np.int64)
        kept = np.setdiff1d(kept, failed)
        pushed = members[self.pushed[members]]
        return Tree(tree_root, kept, pushed, failed, self.hidden)

    # One node

    def _clip(self, work, rules):
        lo = np.maximum(self.space.lo[:, rules], work.lo[:, None])
        hi = np.minimum(self.space.hi[:, rules], work.hi[:, None])
        return lo, hi

    def _hide(self, box_lo, box_hi, rules, lo, hi):
        """Rules of the box that a better rule covers inside the box, as a
        mask. They never win a key that reaches the box, wherever the better
        rule is placed, because the forest returns the best rule over every
        tree and the bank. Only a rule that is exact in every field can
        hide, since a value-mask field is held as its widest range."""
        count = rules.size
        hidden = np.zeros(count, dtype=bool)
        if count < 2:
            return hidden, None
        exact = np.all(self.space.exact[:, rules], axis=0)

        # A rule over the whole box hides every rule behind it
        whole = exact & np.all((lo == box_lo[:, None]) & (hi == box_hi[:, None]), axis=0)
        first = int(np.argmax(whole)) if whole.any() else count
        hidden[first + 1:] = True
        by = np.full(count, first, dtype=np.int64)
        live = min(first + 1, count)
        if live < 2 or live > self.pairwise:
            return hidden, by

        # Pairs, better rule first (rules are in rank order)
        if self._upper.shape[0] < live:
            self._upper = np.triu(np.ones((live, live), dtype=bool), 1)
        low, high = lo[:, :live], hi[:, :live]
        cover = np.all((low[:, :, None] <= low[:, None, :]) & (high[:, :, None] >= high[:, None, :]),
                       axis=0)
        cover &= self._upper[:live, :live] & exact[:live, None]
        some = cover.any(axis=0)
        hidden[:live] |= some
        by[:live] = np.where(some, np.argmax(cover, axis=0), by[:live])
        return hidden, by

    def _note(self, rules, hidden, by):
        if not hidden.any():
            return
        for r, q in zip(rules[hidden], rules[by[hidden]]):
            self.hidden.setdefault(int(q), set()).add(int(r))

    def _drop_hidden(self, box_lo, box_hi, rules, lo, hi):
        hidden, by = self._hide(box_lo, box_hi, rules, lo, hi)
        if not hidden.any():
            return rules, lo, hi
        self._note(rules, hidden, by)
        self.copies[rules[hidden]] -= 1
        keep = ~hidden
        return rules[keep], lo[:, keep], hi[:, keep]

    def _overflow(self, work, rules):
        """Keep the best rules that fit a leaf and push the rest."""
        kept, spill = rules[:self.stages], rules[self.stages:]
        if self.dup_limit is None:
            self.failed.extend(int(r) for r in spill)
        self.pushed[spill] = True
        work.leaf = kept
        return []

    def _split(self, work):
        space = self.space
        rules = work.rules[~self.pushed[work.rules]]

        # Region compaction: the box shrinks to the bounding box of its
        # rules, so no cut is spent on empty space
        if self.compact and rules.size:
            work.lo = np.maximum(work.lo, space.lo[:, rules].min(axis=1))
            work.hi = np.minimum(work.hi, space.hi[:, rules].max(axis=1))
        lo, hi = self._clip(work, rules)
        if self.shadow:
            rules, lo, hi = self._drop_hidden(work.lo, work.hi, rules, lo, hi)
        if rules.size <= self.leaf_limit or (rules.size <= self.stages
                                               and work.hop >= self.max_hops):
            work.leaf = rules
            return []
        if work.hop >= self.max_hops:
            return self._overflow(work, rules)

        # Cut fields
        nfields = lo.shape[0]
        span = work.hi[:, None] + 2
        distinct = np.array([np.unique(lo[f] * span[f] + hi[f]).size for f in range(nfields)])
        cuttable = np.array([(lo[f] > work.lo[f]).any() or (hi[f] < work.hi[f]).any()
                             for f in range(nfields)])
        if self.fields is not None:
            cuttable &= self.fields
        if not cuttable.any():
            return self._overflow(work, rules)
        mean = distinct.mean() if self.fields is None else distinct[self.fields].mean()
        chosen = [f for f in np.argsort(-distinct, kind="stable")
                  if cuttable[f] and distinct[f] >= mean][:self.max_cuts]
        if not chosen:
            chosen = [int(np.argmax(np.where(cuttable, distinct, -1)))]

        # Weighted segment-balanced cut points
        cuts = []
        for f in chosen:
            ends = np.unique(np.concatenate([lo[f][lo[f] > work.lo[f]] - 1,
                                             hi[f][hi[f] < work.hi[f]]]))
            first = np.searchsorted(ends, lo[f], side="left")
            last = np.searchsorted(ends, hi[f], side="left")
            steps = (np.bincount(first, minlength=ends.size + 2)
                     - np.bincount(last + 1, minlength=ends.size + 2))
            weight = np.cumsum(np.cumsum(steps)[:ends.size + 1])
            m = int(np.searchsorted(weight, weight[-1] / 2.0, side="right"))
            cuts.append((int(f), int(ends[min(m, ends.size - 1)])))

        # Drop cuts that copy many rules. Small nodes and nodes short of
        # levels keep every chosen cut, because their fanout is what keeps a
        # tree within its levels and its deepest level memories.
        few_levels = rules.size / self.stages >= 2 ** (self.max_hops - work.hop - 1)
        small = rules.size <= 2 * self.stages
        if self.straddle is not None and len(cuts) > 1 and not (few_levels or small):
            across = [int(((lo[f] <= j) & (hi[f] > j)).sum()) for f, j in cuts]
            keep = [c for c, a in zip(cuts, across) if a <= self.straddle * rules.size]
            cuts = keep or [cuts[int(np.argmin(across))]]

        # Children
        left = [lo[f] <= j for f, j in cuts]
        right = [hi[f] > j for f, j in cuts]
        members = np.ones((1 << len(cuts), rules.size), dtype=bool)
        boxes = []
        for n in range(1 << len(cuts)):
            box_lo, box_hi = work.lo.copy(), work.hi.copy()
            for c, (f, j) in enumerate(cuts):
                if (n >> c) & 1:
                    members[n] &= right[c]
                    box_lo[f] = j + 1
                else:
                    members[n] &= left[c]
                    box_hi[f] = j
            boxes.append((box_lo, box_hi))

        # Rules hidden in a child count no copy there, so they neither push
        # a rule up nor make a cut look futile
        if self.shadow:
            for n, (box_lo, box_hi) in enumerate(boxes):
                inside = np.flatnonzero(members[n])
                if inside.size < 2:
                    continue
                child_lo = np.maximum(lo[:, inside], box_lo[:, None])
                child_hi = np.minimum(hi[:, inside], box_hi[:, None])
                hidden, by = self._hide(box_lo, box_hi, rules[inside], child_lo, child_hi)
                self._note(rules[inside], hidden, by)
                members[n, inside[hidden]] = False
        # With futile set, a cut that leaves some child with every rule ends
        # the node as if at the last level
        if self.futile and members.all(axis=1).any():
            return self._overflow(work, rules)
        per_rule = members.sum(axis=0)
        copies = self.copies[rules] - 1 + per_rule
        if self.dup_limit is not None:
            push = copies > self.dup_limit
            if push.any():
                self.pushed[rules[push]] = True
                members[:, push] = False
        self.copies[rules] = copies

        work.cuts = cuts
        work.children = []
        out = []
        for n in range(1 << len(cuts)):
            subset = rules[members[n]]
            if subset.size == 0:
                work.children.append(None)
                continue
            child = _Work(boxes[n][0], boxes[n][1], subset, work.hop + 1)
            work.children.append(child)
            out.append(child)
        return out

    # Final tree, without pushed rules and empty subtrees

    def _finish(self, work):
        if work.leaf is not None:
            rules = work.leaf[~self.pushed[work.leaf]]
            return Leaf([int(r) for r in rules]) if rules.size else None
        children = [None if c is None else self._finish(c) for c in work.children]
        if all(c is None for c in children):
            return None
        cuts = [(f, self.space.endpoint(f, j)) for f, j in work.cuts]
        return Internal(cuts, children, work.hop)
