"""Incremental insert and delete on a loaded table, in COMMIT transactions."""

import copy
from bisect import bisect_left

import numpy as np

from buckets import merge, BucketError
from cutting import RankSpace, TreeBuilder, Internal, Leaf
from descriptors import Descriptor
from forest import Forest, Options
from layout import ACTIONS
from placement import place, PlacementError
from rules import RuleSet, field_interval


class UpdateError(Exception):
    pass


class NoRoom(Exception):
    pass


class Node:
    __slots__ = ("cuts", "children", "level", "index", "nbase", "lbase")

    def __init__(self, cuts, children):
        self.cuts = cuts            # [(field id, endpoint value)]
        self.children = children    # Node, LeafRec or None per child number
        self.level = self.index = None
        self.nbase = None           # (level, index) of the internal children
        self.lbase = None


class LeafRec:
    __slots__ = ("rules", "index", "bucket", "mask")

    def __init__(self, rules):
        self.rules = set(rules)     # rule ids that must be visible in this leaf
        self.index = self.bucket = None
        self.mask = 0


# A stage or bank entry hidden in the next generation, free after the COMMIT
DYING = -1


class TreeState:
    def __init__(self, geometry, region):
        self.region = region
        self.root = None
        self.rules = set()
        geo = geometry.with_region(region)
        self.levels = []
        for level in range(geometry.node_stages):
            start, size = geo.level_span(level)
            self.levels.append((start, bytearray(size)))
        start, size = geo.leaf_span()
        self.leaves = (start, bytearray(size))
        start, size = geo.bucket_span()
        self.bucket_free = set(range(start, start + size))
        self.buckets = {}           # index -> stage list (rule id, DYING or None)
        self.bucket_span = (start, start + size)

    def give_back(self, kind, where):
        """Frees a word of this tree's region. Words of the region the tree
        has left are forgotten, since a later rebuild starts that region
        afresh."""
        if kind == "bucket":
            self.buckets.pop(where, None)
            if self.bucket_span[0] <= where < self.bucket_span[1]:
                self.bucket_free.add(where)
            return
        if kind == "leaf":
            space, index = self.leaves, where
        else:
            space, index = self.levels[where[0]], where[1]
        start, used = space
        if start <= index < start + len(used):
            used[index - start] = 0


def _take_run(space, count):
    start, used = space
    first = used.find(bytes(count))
    if first < 0:
        raise NoRoom(f"no {count} free words in a row")
    used[first:first + count] = b"\x01" * count
    return start + first


def _mark(space, index):
    start, used = space
    used[index - start] = 1


def _height(node):
    if not isinstance(node, Node):
        return 0
    return 1 + max((_height(c) for c in node.children), default=0)


class Table:
    """Host image of a loaded table and the descriptors that change it."""

    def __init__(self, geometry, dup_limit=8):
        self.geo = geometry
        self.layout = geometry.layout
        self.dup_limit = dup_limit
        self.current = 0
        self.rules = {}             # rule id -> Rule
        self.actions = {}           # name -> index
        self.records = {}           # name -> 64-bit record
        self.trees = [TreeState(geometry, 0) for _ in range(geometry.num_trees)]
        self.bank = [None] * geometry.ovf_entries
        self.hidden = {}            # hiding rule id -> {(tree, hidden rule id)}
        self.largeness = []
        self.out = []
        self._begin()

    @property
    def next_gen(self):
        return self.current ^ 1

    # Transactions

    def _begin(self):
        self.replay = []            # per-generation writes to repeat after COMMIT
        self.dirty_nodes = {}       # id -> (tree, node, content changed)
        self.dirty_leaves = {}
        self.dirty_roots = set()
        self.dirty_buckets = set()
        self.dirty_bank = set()
        self.fresh = set()
        self.release = []           # words to give back after the old generation
        self.rebuilt = set()        # trees rebuilt in this transaction

    def _emit(self, op, args):
        desc = Descriptor(op, args)
        self.out.append(desc)
        per_gen = "nbase" in args or "lbase" in args if op == "NODE_WR" else "vis" in args
        if op == "ROOT_WR" or per_gen:
            keep = {k: v for k, v in args.items() if k not in ("cuts", "children", "rule")}
            self.replay.append(Descriptor(op, keep))
        return desc

    def commit(self):
        """Ends the transaction: next-generation words, COMMIT, the same words
        for the old generation, then the freed words. Returns the rule set now
        current."""
        gen = self.next_gen
        for t, leaf in self.dirty_leaves.values():
            self._emit("LEAF_WR", {"tree": t, "index": leaf.index, "bucket": leaf.bucket,
                                   "mask": leaf.mask})
        for t, node, content in self.dirty_nodes.values():
            args = {"tree": t, "level": node.level, "index": node.index, "gen": gen}
            if content:
                args["cuts"] = node.cuts
                args["children"] = ["I" if isinstance(c, Node) else "L" if isinstance(c, LeafRec)
                                    else "E" for c in node.children]
            if node.nbase is not None:
                args["nbase"] = node.nbase
            if node.lbase is not None:
                args["lbase"] = node.lbase
            self._emit("NODE_WR", args)
        for t, bucket in sorted(self.dirty_buckets):
            self._emit("RULE_WR", {"tree": t, "stage": 0, "bucket": bucket,
                                   "vis": self._vis(t, bucket), "gen": gen})
        for t in sorted(self.dirty_roots):
            self._emit("ROOT_WR", {"tree": t, "root": self._root_word(t), "gen": gen})
        for index in sorted(self.dirty_bank):
            self._emit("OVF_WR", {"index": index, "gen": gen,
                                  "vis": int(self.bank[index] not in (None, DYING))})
        self.out.append(Descriptor("COMMIT"))
        self.current = gen
        for desc in self.replay:
            args = dict(desc.args, gen=self.next_gen)
            self.out.append(Descriptor(desc.op, args))

        # Words that neither generation reaches any more
        for kind, t, where in self.release:
            self.trees[t].give_back(kind, where)
        for state in self.trees:
            for stages in state.buckets.values():
                for s, rule in enumerate(stages):
                    if rule == DYING:
                        stages[s] = None
        self.bank = [None if rule == DYING else rule for rule in self.bank]
        self._begin()
        return self.ruleset()

    def copy(self):
        """A deep copy that can carry on the open transaction. The pending
        node and leaf writes are keyed by object, so the copy keys its own
        again."""
        other = copy.deepcopy(self)
        other.dirty_nodes = {id(v[1]): v for v in other.dirty_nodes.values()}
        other.dirty_leaves = {id(v[1]): v for v in other.dirty_leaves.values()}
        return other

    def ruleset(self):
        rules = sorted(self.rules.values(), key=lambda r: r.rule_id)
        return RuleSet(self.layout, rules, dict(self.records))

    def take(self):
        out, self.out = self.out, []
        return out

    def _vis(self, t, bucket):
        stages = self.trees[t].buckets.get(bucket, [])
        return sum(1 << s for s, rule in enumerate(stages) if rule not in (None, DYING))

    def _root_word(self, t):
        root = self.trees[t].root
        if root is None:
            return None
        if isinstance(root, LeafRec):
            return ("leaf", root.index)
        return (root.level, root.index)

    # Loading

    def load(self, ruleset, options=None, whole=False):
        """Builds the whole table into region 0 of every tree and the bank.
        Rules that the build left out of a node because a better rule hides
        them there are noted with the hiding rule, so that its delete can
        put them back. With whole, the build takes the whole memory, as the
        fit check's does, and a rebuild is refused for want of a spare half."""
        options = options or Options()
        region = None if whole else 0
        geo = self.geo.with_region(region)
        if whole:
            self.trees = [TreeState(self.geo, None) for _ in range(self.geo.num_trees)]
        forest = Forest(ruleset, geo, options)
        self.actions = dict(forest.actions)
        self.records = {name: ruleset.actions.get(name, index)
                        for name, index in self.actions.items()}
        numbers = ruleset.rules
        for rule in numbers:
            self.rules[rule.rule_id] = rule
        for build in forest.trees:
            self._import(build.number, build.tree, build.placement, build.buckets, numbers)
            self._note_hidden(build.number, build.tree, numbers)
        for index, number in forest.bank_entries().items():
            self.bank[index] = numbers[number].rule_id
        for fid in forest.major[:2]:
            ends = forest.space.endpoints[fid]
            limit = max(2 * self.geo.bucket_stages, len(ends) // 256)
            self.largeness.append((int(fid), ends, limit))
        for desc in forest.descriptors(self.next_gen):
            self._emit(desc.op, desc.args)
        return forest

    def _note_hidden(self, t, tree, numbers):
        for hider, hidden in tree.hidden.items():
            pairs = self.hidden.setdefault(numbers[hider].rule_id, set())
            pairs.update((t, numbers[r].rule_id) for r in hidden)

    def _import(self, t, tree, placement, buckets, numbers):
        state = self.trees[t]
        state.rules = {numbers[r].rule_id for r in tree.rules}
        for bucket in buckets:
            stages = [None] * self.geo.bucket_stages
            for stage, number in enumerate(bucket.rules):
                stages[stage] = numbers[number].rule_id
            state.buckets[bucket.index] = stages
            state.bucket_free.discard(bucket.index)

        def convert(node):
            if node is None:
                return None
            if isinstance(node, Leaf):
                leaf = LeafRec(numbers[r].rule_id for r in node.rules)
                leaf.index, leaf.bucket, leaf.mask = node.index, node.bucket, node.mask
                _mark(state.leaves, leaf.index)
                return leaf
            out = Node(list(node.cuts), [convert(c) for c in node.children])
            out.level, out.index = placement.position[id(node)]
            _mark(state.levels[out.level], out.index)
            if id(node) in placement.nbase:
                out.nbase = placement.nbase[id(node)]
            if id(node) in placement.lbase:
                out.lbase = placement.lbase[id(node)]
            return out

        state.root = convert(tree.root)

    # Rules and actions

    def _action(self, rule):
        if rule.action in self.actions:
            return
        used = set(self.actions.values())
        index = next(k for k in range(1, ACTIONS) if k not in used)
        self.actions[rule.action] = index
        self.records.setdefault(rule.action, index)
        self._emit("ACT_WR", {"index": index, "rec": self.records[rule.action],
                              "name": rule.action})

    def _rule_args(self, rule):
        return {"id": rule.rule_id, "prio": rule.prio, "fields": rule.fields, "act": rule.action}

    def _intervals(self, rule):
        return [field_interval(f, ops) for f, ops in zip(self.layout.fields, rule.fields)]

    # Delete

    def delete(self, rule_id):
        """Hides the rule in the next generation. Its slots and bank entry are
        given back after the old generation has been brought up to date.
        Rules that it hid in some node become reachable there and are put
        back into their trees."""
        if rule_id not in self.rules:
            raise UpdateError(f"rule {rule_id} is not in the table")
        del self.rules[rule_id]
        for t in range(len(self.trees)):
            self._withdraw(t, rule_id)
        for index, rule in enumerate(self.bank):
            if rule == rule_id:
                self.bank[index] = DYING
                self.dirty_bank.add(index)
        for t, hidden in sorted(self.hidden.pop(rule_id, ())):
            if hidden in self.rules and hidden in self.trees[t].rules:
                self._uncover(t, self.rules[hidden])

    def _withdraw(self, t, rule_id):
        """Takes the rule out of every leaf and stage of tree t."""
        state = self.trees[t]
        state.rules.discard(rule_id)
        for bucket, stages in state.buckets.items():
            for s, rule in enumerate(stages):
                if rule == rule_id:
                    stages[s] = DYING
                    self.dirty_buckets.add((t, bucket))
        for leaf in self._leaves(state.root):
            leaf.rules.discard(rule_id)

    def _uncover(self, t, rule):
        """Puts a rule whose hiding rule is gone into every leaf of tree t
        that it reaches, splitting leaves as an insert does. When the tree
        has no room, the rule leaves the tree and is placed as a new one."""
        saved = self._save(t)
        try:
            self._insert_tree(t, rule, self._reach(t, rule))
            return
        except NoRoom:
            self._restore(saved)
        self._withdraw(t, rule.rule_id)
        self._place(rule)

    def _leaves(self, node):
        if node is None:
            return []
        if isinstance(node, LeafRec):
            return [node]
        return [leaf for c in node.children for leaf in self._leaves(c)]

    # Insert

    def insert(self, rule):
        """Adds the rule to the first tree that takes it, else to the bank,
        else rebuilds the last tree with the bank's rules."""
        if rule.rule_id in self.rules:
            raise UpdateError(f"rule {rule.rule_id} is already in the table")
        self.rules[rule.rule_id] = rule
        self._action(rule)
        return self._place(rule)

    def _place(self, rule):
        last = self.geo.num_trees - 1
        for t in range(last if self._wide(rule) else 0, self.geo.num_trees):
            reached = self._reach(t, rule)
            if t < last and len(reached) > self.dup_limit or self._blocked(t, rule, reached):
                continue
            saved = self._save(t)
            try:
                self._insert_tree(t, rule, reached)
                self.trees[t].rules.add(rule.rule_id)
                return ("tree", t)
            except NoRoom:
                self._restore(saved)
        index = self._free_entry()
        if index is not None:
            self._bank_write(index, rule)
            return ("bank", index)
        self.rebuild(last)
        return ("rebuild", last)

    def _blocked(self, t, rule, reached):
        """A full leaf that hangs from a node at the last level can neither
        take the rule nor split, so the tree is skipped without trying."""
        last_level = self.geo.node_stages - 1
        for parent, _, leaf in reached:
            if leaf is None or parent is None or parent.level < last_level:
                continue
            stages = self.trees[t].buckets[leaf.bucket]
            if (rule.rule_id not in leaf.rules and rule.rule_id not in stages
                    and None not in stages and len(leaf.rules) >= self.geo.bucket_stages):
                return True
        return False

    def _wide(self, rule):
        """Wide in both main fields by the measure of the load, so the rule
        goes straight to the last tree as it would in a whole build."""
        if len(self.largeness) < 2:
            return False
        box = self._intervals(rule)
        for fid, ends, limit in self.largeness:
            low, high = box[fid]
            if bisect_left(ends, high) - bisect_left(ends, low) + 1 <= limit:
                return False
        return True

    def _save(self, t):
        """Snapshot of tree t and of the transaction, to undo a failed insert."""
        nodes = {k: v for k, v in self.dirty_nodes.items() if v[0] == t}
        leaves = {k: v for k, v in self.dirty_leaves.items() if v[0] == t}
        tree = copy.deepcopy((self.trees[t], nodes, leaves))
        plain = (set(self.dirty_roots), set(self.dirty_buckets), set(self.fresh),
                 list(self.release))
        return t, tree, plain, len(self.out), len(self.replay)

    def _restore(self, saved):
        t, (state, nodes, leaves), plain, out_len, replay_len = saved
        self.trees[t] = state
        self.dirty_roots, self.dirty_buckets, self.fresh, self.release = plain

        # The copies are new objects, so their dirty entries are keyed again
        self.dirty_nodes = {k: v for k, v in self.dirty_nodes.items() if v[0] != t}
        self.dirty_nodes.update({id(v[1]): v for v in nodes.values()})
        self.dirty_leaves = {k: v for k, v in self.dirty_leaves.items() if v[0] != t}
        self.dirty_leaves.update({id(v[1]): v for v in leaves.values()})
        del self.out[out_len:]
        del self.replay[replay_len:]

    def _free_entry(self):
        for index, rule in enumerate(self.bank):
            if rule is None:
                return index
        return None

    def _bank_write(self, index, rule):
        self.bank[index] = rule.rule_id
        self._emit("OVF_WR", {"index": index, "rule": self._rule_args(rule)})
        self.dirty_bank.add(index)

    def _reach(self, t, rule):
        """(parent, child number, child) of every leaf or empty child that the
        rule's box reaches. The parent is None for the root."""
        state = self.trees[t]
        if state.root is None:
            return [(None, 0, None)]
        if isinstance(state.root, LeafRec):
            return [(None, 0, state.root)]
        box = self._intervals(rule)
        out, todo = [], [state.root]
        while todo:
            node = todo.pop()
            for n, child in enumerate(node.children):
                inside = True
                for c, (fid, endpoint) in enumerate(node.cuts):
                    low, high = box[fid]
                    if (n >> c) & 1:
                        inside &= high > endpoint
                    else:
                        inside &= low <= endpoint
                if not inside:
                    continue
                if isinstance(child, Node):
                    todo.append(child)
                else:
                    out.append((node, n, child))
        return out

    def _insert_tree(self, t, rule, reached):
        for parent, n, leaf in reached:
            if leaf is None:
                self._new_leaf(t, parent, n, rule)
            elif rule.rule_id not in leaf.rules:
                self._add_to_leaf(t, parent, n, leaf, rule)

    def _add_to_leaf(self, t, parent, n, leaf, rule):
        state = self.trees[t]
        stages = state.buckets[leaf.bucket]
        if rule.rule_id in stages:
            stage = stages.index(rule.rule_id)
        elif None in stages:
            stage = stages.index(None)
            self._slot_write(t, leaf.bucket, stage, rule)
        elif len(leaf.rules) < self.geo.bucket_stages:
            self._rebucket(t, leaf, rule)
            self._leaf_moved(t, parent, n, leaf)
            return
        else:
            self._split(t, parent, n, leaf, rule)
            return
        leaf.rules.add(rule.rule_id)
        if not (leaf.mask >> stage) & 1:
            leaf.mask |= 1 << stage
            self._leaf_moved(t, parent, n, leaf)

    def _slot_write(self, t, bucket, stage, rule):
        self.trees[t].buckets[bucket][stage] = rule.rule_id
        self._emit("RULE_WR", {"tree": t, "stage": stage, "bucket": bucket,
                               "rule": self._rule_args(rule)})
        self.dirty_buckets.add((t, bucket))

    def _bucket_with_room(self, t, count):
        """A bucket with `count` free stages: the fullest used one, else a new one."""
        state = self.trees[t]
        best = None
        for index, stages in state.buckets.items():
            free = stages.count(None)
            if free >= count and (best is None or free < best[0]):
                best = (free, index)
        if best is not None:
            return best[1]
        if not state.bucket_free:
            raise NoRoom("no free merged bucket")
        index = min(state.bucket_free)
        state.bucket_free.discard(index)
        state.buckets[index] = [None] * self.geo.bucket_stages
        return index

    def _rebucket(self, t, leaf, rule):
        """Moves a leaf that still has a free stage of its own to a bucket with
        room for all its rules. The stages it leaves behind stay with their
        rules, which are correct wherever they are seen."""
        rules = sorted(leaf.rules | {rule.rule_id})
        bucket = self._bucket_with_room(t, len(rules))
        stages = self.trees[t].buckets[bucket]
        leaf.mask = 0
        for rule_id in rules:
            if rule_id in stages:
                stage = stages.index(rule_id)
            else:
                stage = stages.index(None)
                self._slot_write(t, bucket, stage, self.rules[rule_id])
            leaf.mask |= 1 << stage
        leaf.bucket = bucket
        leaf.rules = set(rules)

    def _new_leaf(self, t, parent, n, rule):
        leaf = LeafRec([])
        leaf.bucket = self._bucket_with_room(t, 1)
        stages = self.trees[t].buckets[leaf.bucket]
        stage = stages.index(None)
        self._slot_write(t, leaf.bucket, stage, rule)
        leaf.rules.add(rule.rule_id)
        leaf.mask = 1 << stage
        if parent is None:
            self.trees[t].root = leaf
            self._leaf_moved(t, None, 0, leaf)
            return
        parent.children[n] = leaf
        self._regroup(t, parent, content=True)

    # Moving words

    def _leaf_moved(self, t, parent, n, leaf):
        """The leaf's word changed. A fresh word is rewritten in place; a word
        that a generation can reach is written anew with its siblings."""
        state = self.trees[t]
        if ("leaf", t, leaf.index) in self.fresh:
            self.dirty_leaves[id(leaf)] = (t, leaf)
            return
        if parent is None:
            self._release_leaf(t, leaf)
            leaf.index = _take_run(state.leaves, 1)
            self.fresh.add(("leaf", t, leaf.index))
            self.dirty_leaves[id(leaf)] = (t, leaf)
            self.dirty_roots.add(t)
            return
        self._regroup(t, parent)

    def _release_leaf(self, t, leaf):
        """A word written in this transaction is unreachable and goes back at
        once; any other waits for the old generation."""
        if leaf.index is None:
            return
        where = ("leaf", t, leaf.index)
        if where in self.fresh:
            self.fresh.discard(where)
            self.trees[t].give_back("leaf", leaf.index)
            self.dirty_leaves.pop(id(leaf), None)
        else:
            self.release.append(("leaf", t, leaf.index))

    def _release_node(self, t, node):
        if node.index is None:
            return
        where = ("node", t, node.level, node.index)
        if where in self.fresh:
            self.fresh.discard(where)
            self.trees[t].give_back("node", (node.level, node.index))
        else:
            self.release.append(("node", t, (node.level, node.index)))

    def _regroup(self, t, node, inner=False, content=False):
        """Writes the node's leaf children (and with `inner` its internal
        children) to new groups of words and points the node's
        next-generation base at them. With `content` the node's own word
        changed as well."""
        state = self.trees[t]
        leaves = [c for c in node.children if isinstance(c, LeafRec)]
        for leaf in leaves:
            self._release_leaf(t, leaf)
        node.lbase = None
        if leaves:
            node.lbase = _take_run(state.leaves, len(leaves))
            for k, leaf in enumerate(leaves):
                leaf.index = node.lbase + k
                self.fresh.add(("leaf", t, leaf.index))
                self.dirty_leaves[id(leaf)] = (t, leaf)
        if inner:
            self._move_internal_group(t, node)
        if content:
            self._content_changed(t, node)
        else:
            self._base_changed(t, node)

    def _move_internal_group(self, t, node):
        state = self.trees[t]
        inner = [c for c in node.children if isinstance(c, Node)]
        for child in inner:
            self._release_node(t, child)
        node.nbase = None
        if not inner:
            return
        level, index = self._take_group(t, node.level, inner)
        node.nbase = (level, index)
        for k, child in enumerate(inner):
            child.level, child.index = level, index + k
            self.fresh.add(("node", t, level, index + k))
            self.dirty_nodes[id(child)] = (t, child, True)

    def _take_group(self, t, above, inner):
        """Shallowest level below `above` that holds the group, above every
        member's own children, with levels left for the tallest member."""
        state = self.trees[t]
        stages = self.geo.node_stages
        height = max(_height(c) for c in inner)
        limit = stages - height
        for child in inner:
            for grandchild in child.children:
                if isinstance(grandchild, Node) and grandchild.level is not None:
                    limit = min(limit, grandchild.level - 1)
        for level in range(above + 1, limit + 1):
            try:
                return level, _take_run(state.levels[level], len(inner))
            except NoRoom:
                continue
        raise NoRoom(f"no level below {above} holds {len(inner)} nodes")

    def _content_changed(self, t, node):
        """The node's content word changed, so a node that a generation can
        reach moves with its siblings (or, for the root, alone)."""
        if ("node", t, node.level, node.index) in self.fresh:
            self.dirty_nodes[id(node)] = (t, node, True)
            return
        parent = self._parent(t, node)
        if parent is None:
            self._release_node(t, node)
            level, index = self._take_group(t, -1, [node])
            node.level, node.index = level, index
            self.fresh.add(("node", t, level, index))
            self.dirty_nodes[id(node)] = (t, node, True)
            self.dirty_roots.add(t)
            return
        self._move_internal_group(t, parent)
        self._base_changed(t, parent)

    def _base_changed(self, t, node):
        key = id(node)
        content = key in self.dirty_nodes and self.dirty_nodes[key][2]
        self.dirty_nodes[key] = (t, node, content)

    def _parent(self, t, target):
        todo = [self.trees[t].root]
        while todo:
            node = todo.pop()
            if not isinstance(node, Node):
                continue
            for child in node.children:
                if child is target:
                    return node
                todo.append(child)
        return None

    # Split

    def _split(self, t, parent, n, leaf, rule):
        """Replaces a full leaf by a subtree over its rules and the new one,
        placed below the leaf's parent where the levels allow."""
        state = self.trees[t]
        first = 0 if parent is None else parent.level + 1
        hops = self.geo.node_stages - first
        if hops < 1:
            raise NoRoom("the leaf is at the last level")
        members = [self.rules[r] for r in sorted(leaf.rules | {rule.rule_id})]
        space = RankSpace(self.layout, members)
        tree = TreeBuilder(space, self.geo.bucket_stages, hops, shadow=False).build(
            np.arange(len(members)))
        if len(tree.failed) or len(tree.pushed):
            raise NoRoom("the leaf's rules cannot be split within the levels left")
        subtree = self._convert(t, tree.root, [m.rule_id for m in members])
        self._release_leaf(t, leaf)
        if parent is None:
            state.root = subtree
            if isinstance(subtree, LeafRec):
                self._leaf_moved(t, None, 0, subtree)
                return
            if isinstance(subtree, Node):
                subtree.level, subtree.index = self._take_group(t, -1, [subtree])
                self.fresh.add(("node", t, subtree.level, subtree.index))
                self._place_below(t, subtree)
                self.dirty_nodes[id(subtree)] = (t, subtree, True)
            self.dirty_roots.add(t)
            return
        parent.children[n] = subtree
        if isinstance(subtree, Node):
            self._regroup(t, parent, inner=True, content=True)
            self._place_below(t, subtree)
        else:
            self._regroup(t, parent)

    def _convert(self, t, node, ids):
        """Builder output to host records, with buckets merged into free
        buckets and their slots written. Positions come later."""
        if node is None:
            return None
        internals, leaves = [], []
        todo = [node]
        while todo:
            item = todo.pop()
            if isinstance(item, Leaf):
                leaves.append(item)
            elif isinstance(item, Internal):
                todo.extend(c for c in item.children if c is not None)
        merged = merge(leaves, self.geo.bucket_stages, 0, 1 << 30)
        state = self.trees[t]
        if len(merged) > len(state.bucket_free):
            raise NoRoom("no free merged buckets for the split")
        where = {}
        for bucket in merged:
            index = min(state.bucket_free)
            state.bucket_free.discard(index)
            state.buckets[index] = [None] * self.geo.bucket_stages
            where[bucket.index] = index
            for stage, number in enumerate(bucket.rules):
                self._slot_write(t, index, stage, self.rules[ids[number]])

        def build(item):
            if item is None:
                return None
            if isinstance(item, Leaf):
                leaf = LeafRec(ids[r] for r in item.rules)
                leaf.bucket, leaf.mask = where[item.bucket], item.mask
                return leaf
            return Node([(f, e) for f, e in item.cuts], [build(c) for c in item.children])

        return build(node)

    def _place_below(self, t, node):
        """Positions for everything below a node that already has one."""
        state = self.trees[t]
        leaves = [c for c in node.children if isinstance(c, LeafRec)]
        if leaves:
            node.lbase = _take_run(state.leaves, len(leaves))
            for k, leaf in enumerate(leaves):
                leaf.index = node.lbase + k
                self.fresh.add(("leaf", t, leaf.index))
                self.dirty_leaves[id(leaf)] = (t, leaf)
        inner = [c for c in node.children if isinstance(c, Node)]
        if inner:
            level, index = self._take_group(t, node.level, inner)
            node.nbase = (level, index)
            for k, child in enumerate(inner):
                child.level, child.index = level, index + k
                self.fresh.add(("node", t, level, index + k))
                self.dirty_nodes[id(child)] = (t, child, True)
            for child in inner:
                self._place_below(t, child)

    # Rebuild

    def rebuild(self, t):
        """Builds tree t again into the spare half of its memories from its
        own rules and every rule of the bank, and swaps the root. Bank entries
        whose rules the new tree holds are given back."""
        state = self.trees[t]
        if state.region is None:
            raise UpdateError(f"tree {t}: the table takes the whole memory, no half is spare")
        bank_rules = [r for r in self.bank if r not in (None, DYING)]
        unplaced = [rule_id for rule_id in self.rules
                    if rule_id not in bank_rules
                    and not any(rule_id in s.rules for s in self.trees)]
        ids = sorted(state.rules | set(bank_rules) | set(unplaced))
        members = [self.rules[r] for r in ids]

        # A second rebuild in one transaction stays in the same half, whose
        # words no generation reaches yet. Bank entries freed by the first
        # are still visible to the running generation until the COMMIT.
        region = state.region if t in self.rebuilt else state.region ^ 1
        self.rebuilt.add(t)
        geo = self.geo.with_region(region)
        space = RankSpace(self.layout, members)
        tree = TreeBuilder(space, self.geo.bucket_stages, self.geo.node_stages).build(
            np.arange(len(members)))
        if len(tree.failed) and len(tree.failed) > self.geo.ovf_entries:
            raise UpdateError(f"tree {t}: {len(tree.failed)} rules fit no leaf after a rebuild")
        try:
            placement = place(tree, geo)
            _, leaves = tree.walk()
            start, count = geo.bucket_span()
            buckets = merge(leaves, self.geo.bucket_stages, start, count)
        except (PlacementError, BucketError) as err:
            raise UpdateError(f"tree {t}: the rebuild does not fit its spare half ({err})")

        # Everything of the old tree goes once the old generation is updated
        if region != state.region:
            for level, (first, used) in enumerate(state.levels):
                for k, taken in enumerate(used):
                    if taken:
                        self.release.append(("node", t, (level, first + k)))
            first, used = state.leaves
            for k, taken in enumerate(used):
                if taken:
                    self.release.append(("leaf", t, first + k))
            for index in list(state.buckets):
                self.release.append(("bucket", t, index))

        self.trees[t] = TreeState(self.geo, region)
        self.dirty_nodes = {k: v for k, v in self.dirty_nodes.items() if v[0] != t}
        self.dirty_leaves = {k: v for k, v in self.dirty_leaves.items() if v[0] != t}
        self.dirty_buckets = {(u, b) for u, b in self.dirty_buckets if u != t}
        self._import(t, tree, placement, buckets, members)
        for pairs in self.hidden.values():
            pairs -= {pair for pair in pairs if pair[0] == t}
        self._note_hidden(t, tree, members)
        for bucket in buckets:
            for stage, number in enumerate(bucket.rules):
                self._emit("RULE_WR", {"tree": t, "stage": stage, "bucket": bucket.index,
                                       "rule": self._rule_args(members[number])})
            self.dirty_buckets.add((t, bucket.index))
        for item in self._nodes(self.trees[t].root):
            self.fresh.add(("node", t, item.level, item.index))
            self.dirty_nodes[id(item)] = (t, item, True)
        for leaf in self._leaves(self.trees[t].root):
            self.fresh.add(("leaf", t, leaf.index))
            self.dirty_leaves[id(leaf)] = (t, leaf)
        self.dirty_roots.add(t)

        # Bank entries the new tree holds
        held = self.trees[t].rules
        failed = [members[r].rule_id for r in tree.failed]
        for index, rule in enumerate(self.bank):
            if rule not in (None, DYING) and rule in held:
                self.bank[index] = DYING
                self.dirty_bank.add(index)
        for rule_id in failed:
            if rule_id in self.bank:
                continue
            index = self._free_entry()
            if index is None:
                raise UpdateError(f"tree {t}: the bank is full after a rebuild")
            self._bank_write(index, self.rules[rule_id])

    def _nodes(self, node):
        if not isinstance(node, Node):
            return []
        return [node] + [n for c in node.children for n in self._nodes(c)]
