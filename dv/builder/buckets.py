"""Bucket merge mapping of leaves to merged buckets.

As in "Fast Packet Classification using Recursive Endpoint-Cutting and Bucket
Compression on FPGA" (section 3.3), leaves are taken largest first and each is
put into a merged bucket that can hold the union of its rules and the bucket's
rules, so a rule shared by leaves of one bucket is stored once. We try the
buckets that already share rules with the leaf first, the one sharing most,
and otherwise the fullest bucket with room, before opening a new one.
"""

from collections import defaultdict


class BucketError(Exception):
    pass


class MergedBucket:
    __slots__ = ("index", "stage_of", "rules")

    def __init__(self, index):
        self.index = index
        self.stage_of = {}      # rule number -> stage
        self.rules = []         # rule number per used stage, in stage order


def merge(leaves, stages, start, capacity):
    buckets = []
    holders = defaultdict(list)             # rule number -> buckets that hold it
    by_free = [[] for _ in range(stages + 1)]
    by_set = {}

    def add(bucket, rules):
        for rule in rules:
            if rule not in bucket.stage_of:
                bucket.stage_of[rule] = len(bucket.rules)
                bucket.rules.append(rule)
                holders[rule].append(bucket)

    for leaf in sorted(leaves, key=lambda leaf: -len(leaf.rules)):
        rules = tuple(leaf.rules)
        bucket = by_set.get(rules)
        if bucket is None:
            shared = defaultdict(int)
            for rule in rules:
                for holder in holders[rule]:
                    shared[holder.index] += 1
            best, best_shared = None, 0
            for index, count in shared.items():
                candidate = buckets[index - start]
                if len(candidate.rules) + len(rules) - count <= stages and count > best_shared:
                    best, best_shared = candidate, count
            if best is None:
                for free in range(len(rules), stages + 1):
                    while by_free[free] and stages - len(by_free[free][-1].rules) != free:
                        by_free[free].pop()
                    if by_free[free]:
                        best = by_free[free][-1]
                        break
            if best is None:
                if len(buckets) >= capacity:
                    raise BucketError(f"more than {capacity} merged buckets")
                best = MergedBucket(start + len(buckets))
                buckets.append(best)
            add(best, rules)
            free = stages - len(best.rules)
            if free:
                by_free[free].append(best)
            by_set[rules] = best
            bucket = best
        leaf.bucket = bucket.index
        leaf.mask = 0
        for rule in rules:
            leaf.mask |= 1 << bucket.stage_of[rule]
    return buckets
