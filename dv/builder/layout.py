"""Key layouts, build geometry and table word widths."""

import os
from dataclasses import dataclass

PREFIX, RANGE, VALMASK = "prefix", "range", "valmask"

# The layout build shrinks the memories with the defines of the RTL package,
# which the Makefile also hands over here
NODES_PER_TREE = int(os.environ.get("CLA_NODES_PER_TREE", 4096))
LEAVES_PER_TREE = int(os.environ.get("CLA_LEAVES_PER_TREE", 8192))
RULE_SLOTS = int(os.environ.get("CLA_RULE_SLOTS", 49152))
ACTIONS = int(os.environ.get("CLA_ACTIONS", 8192))
PRIO_W = 16
RULE_ID_W = 16
ACTION_IDX_W = 13
OVF_ENTRIES = 256


def prefix_len_w(width):
    bits = 1
    while (1 << bits) < width + 1:
        bits += 1
    return bits


@dataclass(frozen=True)
class Field:
    name: str
    width: int
    match: str

    @property
    def max(self):
        return (1 << self.width) - 1

    @property
    def b_width(self):
        return prefix_len_w(self.width) if self.match == PREFIX else self.width


@dataclass(frozen=True)
class Layout:
    name: str
    fields: tuple

    @property
    def field_max_w(self):
        return max(f.width for f in self.fields)

    @property
    def names(self):
        return [f.name for f in self.fields]

    def index(self, name):
        return self.names.index(name)

    # Slot word: per field {B, A} with A low, then prio, rule id, action, valid
    def slot_field_off(self, fid):
        return sum(f.width + f.b_width for f in self.fields[:fid])

    @property
    def slot_match_w(self):
        return self.slot_field_off(len(self.fields))

    @property
    def slot_w(self):
        return self.slot_match_w + PRIO_W + RULE_ID_W + ACTION_IDX_W + 1

    @property
    def node_w(self):
        return 27 + 3 * self.field_max_w


LAYOUTS = {
    "min": Layout("min", (Field("DA", 32, PREFIX), Field("DP", 16, RANGE))),
    "ipv4": Layout("ipv4", (
        Field("SA", 32, PREFIX), Field("DA", 32, PREFIX), Field("proto", 8, VALMASK),
        Field("SP", 16, RANGE), Field("DP", 16, RANGE), Field("flags", 8, VALMASK))),
    "ipv6": Layout("ipv6", (
        Field("SA", 128, PREFIX), Field("DA", 128, PREFIX), Field("proto", 8, VALMASK),
        Field("SP", 16, RANGE), Field("DP", 16, RANGE))),
}

BASE_W = 30
LEAF_W = 32
ROOT_W = 20


def level_depth(node_stages, level):
    if level >= node_stages:
        return 0
    if level < 3:
        return (4, 32, 128)[level]
    return (NODES_PER_TREE - 164) // (node_stages - 3)


@dataclass(frozen=True)
class Geometry:
    """One build of the block: tree count, depths and the region a table uses.

    Region None is the whole memory. Regions 0 and 1 are the lower and upper
    halves of every node level, of the leaves and of the buckets, so that one
    generation can be built while the other one runs. The overflow bank is
    never split.
    """
    layout: Layout
    num_trees: int = 4
    node_stages: int = 12
    bucket_stages: int = 8
    region: object = None
    ovf_entries: int = OVF_ENTRIES

    @property
    def buckets(self):
        return RULE_SLOTS // (self.num_trees * self.bucket_stages)

    def depth(self, level):
        return level_depth(self.node_stages, level)

    def _span(self, size):
        if self.region is None:
            return 0, size
        half = size // 2
        return (0, half) if self.region == 0 else (half, size - half)

    def level_span(self, level):
        return self._span(self.depth(level))

    def leaf_span(self):
        return self._span(LEAVES_PER_TREE)

    def bucket_span(self):
        return self._span(self.buckets)

    def bank_span(self):
        return self._span(self.ovf_entries)

    def with_region(self, region):
        return Geometry(self.layout, self.num_trees, self.node_stages, self.bucket_stages, region,
                        self.ovf_entries)
