"""Node levels and word indices of one tree.

A node's internal children sit at one base in one level and its leaf children
at one base in the leaf memory. Internal children may sit any number of levels
below their parent, and the levels in between pass the lookup through. We use
that freedom to spread the nodes over the levels, as the memory-balancing use
of no-op stages in "Set Pruning Segment Trees for Packet Classification"
(sections III and V): a group goes to the shallowest level below its parent
that still has room and still leaves enough levels for its own subtree.
"""

import heapq

from cutting import Internal, Leaf


class PlacementError(Exception):
    def __init__(self, what, message):
        super().__init__(message)
        self.what = what


class Placement:
    def __init__(self):
        self.root = None        # None, ('leaf', index) or (level, index)
        self.position = {}      # id(internal) -> (level, index)
        self.nbase = {}         # id(internal) -> (level, index) of its first internal child
        self.lbase = {}         # id(internal) -> index of its first leaf child
        self.nodes = []         # internals with their positions
        self.leaves = []
        self.level_use = []


def _heights(node, memo):
    if not isinstance(node, Internal):
        return 0
    h = 1 + max((_heights(c, memo) for c in node.children), default=0)
    memo[id(node)] = h
    return h


def place(tree, geometry):
    out = Placement()
    stages = geometry.node_stages
    spans = [geometry.level_span(level) for level in range(stages)]
    next_free = [start for start, _ in spans]
    leaf_start, leaf_size = geometry.leaf_span()
    leaf_next = leaf_start
    out.level_use = [0] * stages

    def take_leaves(leaves):
        nonlocal leaf_next
        if leaf_next + len(leaves) > leaf_start + leaf_size:
            raise PlacementError("leaves", f"more than {leaf_size} leaves")
        base = leaf_next
        for leaf in leaves:
            leaf.index = leaf_next
            leaf_next += 1
            out.leaves.append(leaf)
        return base

    def take_level(low, size, count):
        for level in range(low, stages - size + 1):
            start, depth = spans[level]
            if next_free[level] + count <= start + depth:
                index = next_free[level]
                next_free[level] += count
                out.level_use[level] += count
                return level, index
        raise PlacementError("nodes", f"no level from {low} holds {count} nodes of height {size}")

    root = tree.root
    if root is None:
        return out
    if isinstance(root, Leaf):
        out.root = ("leaf", take_leaves([root]))
        return out
    heights = {}
    _heights(root, heights)
    level, index = take_level(0, heights[id(root)], 1)
    out.root = (level, index)
    out.position[id(root)] = (level, index)

    # Taller groups first, shallow parents first
    todo = [(level, -heights[id(root)], 0, root)]
    order = 1
    while todo:
        level, _, _, node = heapq.heappop(todo)
        out.nodes.append((node, out.position[id(node)]))
        inner = [c for c in node.children if isinstance(c, Internal)]
        leaves = [c for c in node.children if isinstance(c, Leaf)]
        if leaves:
            out.lbase[id(node)] = take_leaves(leaves)
        if inner:
            size = max(heights[id(c)] for c in inner)
            child_level, base = take_level(level + 1, size, len(inner))
            out.nbase[id(node)] = (child_level, base)
            for k, child in enumerate(inner):
                out.position[id(child)] = (child_level, base + k)
                heapq.heappush(todo, (child_level, -heights[id(child)], order, child))
                order += 1
    return out
