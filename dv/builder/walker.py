"""Lookup model over the table words that the descriptors write, and the
linear search it is checked against.

The walker knows only the descriptor and word layouts of the interface
specification. It applies every descriptor to a model of the tables, refuses
what the block would refuse, and flags any shared write to a word that the
running generation can reach, which a double-buffered build or an update
must never do. A slot or overflow entry counts as reached only where it is
visible in that generation, because an invisible word never takes part in a
lookup.
"""

import numpy as np

from layout import LEAVES_PER_TREE, ACTIONS, PREFIX, RANGE


def bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


class TableError(Exception):
    pass


class Walker:
    def __init__(self, geometry):
        self.geo = geometry
        self.layout = geometry.layout
        self.node = {}      # (tree, level, index) -> word
        self.base = {}      # (tree, gen, level, index)
        self.leaf = {}      # (tree, index)
        self.slot = {}      # (tree, stage, bucket)
        self.vis = {}       # (tree, gen, bucket)
        self.root = {}      # (tree, gen)
        self.action = {}
        self.ovf = {}       # index -> slot word
        self.ovf_vis = {}   # (gen, index) -> bit
        self.ovf_visible = {}
        self.current = 0
        self.commits = 0
        self.live_words = set()

    # Descriptor execution

    def apply(self, word):
        head = bits(word, 0, 128)
        data_a = bits(word, 128, 512)
        data_b = bits(word, 640, 64)
        opcode, tree, gen = bits(head, 0, 8), bits(head, 8, 3), bits(head, 11, 1)
        write_a, write_b = bits(head, 12, 1), bits(head, 13, 1)
        stage, index = bits(head, 20, 5), bits(head, 32, 16)
        geo = self.geo
        per_gen = (opcode in (0x01, 0x03, 0x05) and write_b) or opcode == 0x04
        if per_gen and gen == self.current:
            raise TableError(f"opcode {opcode:#x} writes live generation {gen}")
        if opcode in (0x01, 0x02, 0x03, 0x04) and tree >= geo.num_trees:
            raise TableError(f"tree {tree} out of range")
        if opcode == 0x00:
            return
        if opcode == 0x01:
            if not (write_a or write_b):
                raise TableError("NODE_WR without write flags")
            if stage >= geo.node_stages or index >= geo.depth(stage):
                raise TableError(f"node {stage}:{index} out of range")
            if write_a:
                self._shared(("node", tree, stage, index))
                self.node[(tree, stage, index)] = bits(data_a, 0, self.layout.node_w)
            if write_b:
                self.base[(tree, gen, stage, index)] = bits(data_b, 0, 30)
        elif opcode == 0x02:
            if index >= LEAVES_PER_TREE:
                raise TableError(f"leaf {index} out of range")
            self._shared(("leaf", tree, index))
            self.leaf[(tree, index)] = bits(data_a, 0, 32)
        elif opcode == 0x03:
            if not (write_a or write_b):
                raise TableError("RULE_WR without write flags")
            if stage >= geo.bucket_stages or index >= geo.buckets:
                raise TableError(f"slot {stage}:{index} out of range")
            if write_a:
                self._shared(("slot", tree, stage, index))
                self.slot[(tree, stage, index)] = bits(data_a, 0, self.layout.slot_w)
            if write_b:
                self.vis[(tree, gen, index)] = bits(data_b, 0, geo.bucket_stages)
        elif opcode == 0x04:
            self.root[(tree, gen)] = bits(data_b, 0, 20)
        elif opcode == 0x05:
            if not (write_a or write_b):
                raise TableError("OVF_WR without write flags")
            if index >= geo.ovf_entries:
                raise TableError(f"overflow entry {index} out of range")
            if write_a:
                self._shared(("ovf", index))
                self.ovf[index] = bits(data_a, 0, self.layout.slot_w)
                self.ovf_visible.clear()
            if write_b:
                self.ovf_vis[(gen, index)] = bits(data_b, 0, 1)
                self.ovf_visible.pop(gen, None)
        elif opcode == 0x06:
            if index >= ACTIONS:
                raise TableError(f"action {index} out of range")
            self._shared(("action", index))
            self.action[index] = bits(data_a, 0, 64)
        elif opcode == 0x07:
            self.current ^= 1
            self.commits += 1
            self.live_words = self.reachable(self.current)
        elif opcode in (0x08, 0x09):
            pass
        else:
            raise TableError(f"unknown opcode {opcode:#x}")

    def apply_all(self, words):
        for word in words:
            self.apply(word)

    def _shared(self, where):
        if where in self.live_words:
            raise TableError(f"shared write to {where} reachable by the running generation")

    # Reachable shared words of one generation

    def reachable(self, gen):
        words = set()
        for tree in range(self.geo.num_trees):
            root = self.root.get((tree, gen), 0)
            if not bits(root, 19, 1):
                continue
            todo = []
            if bits(root, 18, 1):
                self._reach_leaf(tree, gen, bits(root, 0, 13), words)
            else:
                todo.append((bits(root, 13, 5), bits(root, 0, 13)))
            while todo:
                level, index = todo.pop()
                words.add(("node", tree, level, index))
                node = self.node.get((tree, level, index), 0)
                base = self.base.get((tree, gen, level, index), 0)
                n_int = n_leaf = 0
                for n in range(8):
                    kind = bits(node, 11 + 2 * n, 2)
                    if kind == 1:
                        todo.append((bits(base, 0, 5), bits(base, 5, 12) + n_int))
                        n_int += 1
                    elif kind == 2:
                        self._reach_leaf(tree, gen, bits(base, 17, 13) + n_leaf, words)
                        n_leaf += 1
        for (vis_gen, index), visible in self.ovf_vis.items():
            if vis_gen == gen and visible:
                words.add(("ovf", index))
                self._reach_action(self.ovf.get(index, 0), words)
        return words

    def _reach_leaf(self, tree, gen, index, words):
        words.add(("leaf", tree, index))
        leaf = self.leaf.get((tree, index), 0)
        bucket, mask = bits(leaf, 0, 16), bits(leaf, 16, 16)
        mask &= self.vis.get((tree, gen, bucket), 0)
        for stage in range(self.geo.bucket_stages):
            if (mask >> stage) & 1:
                words.add(("slot", tree, stage, bucket))
                self._reach_action(self.slot.get((tree, stage, bucket), 0), words)

    def _reach_action(self, slot, words):
        off = self.layout.slot_match_w
        if bits(slot, off + 45, 1):
            words.add(("action", bits(slot, off + 32, 13)))

    # Lookup

    def _slot_fields(self, slot):
        out, off = [], 0
        for fld in self.layout.fields:
            a = bits(slot, off, fld.width)
            b = bits(slot, off + fld.width, fld.b_width)
            off += fld.width + fld.b_width
            out.append((fld.match, fld.width, a, b))
        return out

    @staticmethod
    def _fields_match(fields, key):
        for (match, width, a, b), value in zip(fields, key):
            if match == PREFIX:
                shift = width - min(b, width)
                if (value >> shift) != (a >> shift):
                    return False
            elif match == RANGE:
                if not a <= value <= b:
                    return False
            elif (value & b) != (a & b):
                return False
        return True

    def _slot_match(self, slot, key):
        return self._fields_match(self._slot_fields(slot), key)

    def tree_lookup(self, tree, gen, key):
        """Best (prio, rule_id, action) of one tree, None for a tree miss."""
        geo, layout = self.geo, self.layout
        root = self.root.get((tree, gen), 0)
        if not bits(root, 19, 1):
            return None
        fmw = layout.field_max_w
        leaf_index = None
        if bits(root, 18, 1):
            leaf_index = bits(root, 0, 13)
        else:
            level, index = bits(root, 13, 5), bits(root, 0, 13)
            while True:
                if level >= geo.node_stages or index >= geo.depth(level):
                    raise TableError(f"tree {tree}: node {level}:{index} out of range")
                node = self.node.get((tree, level, index), 0)
                base = self.base.get((tree, gen, level, index), 0)
                cuts = bits(node, 0, 2)
                if cuts == 0:
                    raise TableError(f"tree {tree}: node {level}:{index} has no cut")
                child = 0
                for c in range(cuts):
                    fid = bits(node, 2 + 3 * c, 3)
                    if fid >= len(layout.fields):
                        raise TableError(f"tree {tree}: bad field id")
                    if key[fid] > bits(node, 27 + c * fmw, fmw):
                        child |= 1 << c
                kinds = [bits(node, 11 + 2 * n, 2) for n in range(8)]
                kind = kinds[child]
                same = sum(1 for n in range(child) if kinds[n] == kind)
                if kind == 0:
                    return None
                if kind == 3:
                    raise TableError(f"tree {tree}: reserved child type")
                if kind == 2:
                    leaf_index = bits(base, 17, 13) + same
                    break
                next_level = bits(base, 0, 5)
                if next_level <= level or next_level >= geo.node_stages:
                    raise TableError(f"tree {tree}: child level {next_level} below {level}")
                level, index = next_level, bits(base, 5, 12) + same
        if leaf_index >= LEAVES_PER_TREE:
            raise TableError(f"tree {tree}: leaf {leaf_index} out of range")
        leaf = self.leaf.get((tree, leaf_index), 0)
        bucket, mask = bits(leaf, 0, 16), bits(leaf, 16, 16)
        if bucket >= geo.buckets:
            raise TableError(f"tree {tree}: bucket {bucket} out of range")
        vis = self.vis.get((tree, gen, bucket), 0)
        best = None
        off = layout.slot_match_w
        for stage in range(geo.bucket_stages):
            if not (mask >> stage) & 1 or not (vis >> stage) & 1:
                continue
            slot = self.slot.get((tree, stage, bucket), 0)
            if not bits(slot, off + 45, 1) or not self._slot_match(slot, key):
                continue
            cand = (bits(slot, off, 16), bits(slot, off + 16, 16), bits(slot, off + 32, 13))
            if best is None or cand[:2] < best[:2]:
                best = cand
        return best

    def bank_lookup(self, gen, key):
        """Best (prio, rule_id, action) of the overflow bank, None for a miss."""
        best = None
        off = self.layout.slot_match_w

        # Visible valid entries of the generation, decoded once until the
        # next overflow write
        if gen not in self.ovf_visible:
            visible = sorted(index for (vis_gen, index), bit in self.ovf_vis.items()
                             if vis_gen == gen and bit)
            entries = []
            for index in visible:
                slot = self.ovf.get(index, 0)
                if bits(slot, off + 45, 1):
                    cand = (bits(slot, off, 16), bits(slot, off + 16, 16),
                            bits(slot, off + 32, 13))
                    entries.append((self._slot_fields(slot), cand))
            self.ovf_visible[gen] = entries
        for fields, cand in self.ovf_visible[gen]:
            if (best is None or cand[:2] < best[:2]) and self._fields_match(fields, key):
                best = cand
        return best

    def lookup(self, key, gen=None):
        """(rule_id, action index) of the best rule, or None for a miss."""
        gen = self.current if gen is None else gen
        best = None
        for tree in range(self.geo.num_trees):
            cand = self.tree_lookup(tree, gen, key)
            if cand is not None and (best is None or cand[:2] < best[:2]):
                best = cand

        # The bank comes after the last tree, so it loses an exact tie
        cand = self.bank_lookup(gen, key)
        if cand is not None and (best is None or cand[:2] < best[:2]):
            best = cand
        return None if best is None else (best[1], best[2])


class LinearSearch:
    """Best rule by a plain scan over the rule set, vectorized over rules."""

    CHUNK = 64

    def __init__(self, layout, rules):
        self.layout = layout
        order = sorted(range(len(rules)), key=lambda i: (rules[i].prio, rules[i].rule_id))
        self.rules = [rules[i] for i in order]
        self.checks = []
        for fid, fld in enumerate(layout.fields):
            ops = [r.fields[fid] for r in self.rules]
            if fld.match == RANGE:
                low = np.array([a for a, _ in ops], dtype=np.uint64)
                high = np.array([b for _, b in ops], dtype=np.uint64)
                self.checks.append(("range", fid, low, high))
                continue
            for shift in range(0, fld.width, self.CHUNK):
                width = min(self.CHUNK, fld.width - shift)
                full = (1 << width) - 1
                masks, values = [], []
                for a, b in ops:
                    if fld.match == PREFIX:
                        length = min(b, fld.width)
                        mask = ((1 << fld.width) - 1) ^ ((1 << (fld.width - length)) - 1)
                    else:
                        mask = b
                    chunk_mask = (mask >> shift) & full
                    masks.append(chunk_mask)
                    values.append((a >> shift) & chunk_mask)
                self.checks.append(("mask", fid, shift, full,
                                    np.array(masks, dtype=np.uint64), np.array(values, dtype=np.uint64)))

    def lookup(self, key):
        hit = np.ones(len(self.rules), dtype=bool)
        for check in self.checks:
            if check[0] == "range":
                _, fid, low, high = check
                value = np.uint64(key[fid])
                hit &= (low <= value) & (value <= high)
            else:
                _, fid, shift, full, masks, values = check
                value = np.uint64((key[fid] >> shift) & full)
                hit &= (value & masks) == values
        where = np.flatnonzero(hit)
        if where.size == 0:
            return None
        return self.rules[where[0]]
