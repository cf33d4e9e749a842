"""Seeded rule and key generators.

The ACL-style tables follow the published structure of access control lists:
destinations are mostly hosts or small subnets inside a few of the owner's
blocks, sources are mostly long prefixes with some wildcards, destination
ports are mostly exact well-known values with some ranges, source ports are
mostly wildcards, and a few protocols make up the rest. The firewall-style
tables have many more wildcard addresses, short prefixes and port ranges.
Neither is tuned to the builder.
"""

import random

from layout import VALMASK
from rules import Rule, RuleSet, prefix_mask, field_interval

ACTIONS = {"PERMIT": 0x00000000000000a1, "DENY": 0x0000000000000d01,
           "LOG": 0x0000000000010a1, "MIRROR": 0x0000000001234567}

WELL_KNOWN = [80, 443, 22, 53, 25, 110, 143, 21, 23, 123, 161, 389, 445, 993, 995, 1433,
              1521, 3306, 3389, 5060, 8080, 8443]
PORT_RANGES = [(1024, 65535), (0, 1023), (6000, 6063), (5000, 5100), (8000, 8999),
               (49152, 65535), (137, 139), (20, 21), (33434, 33534)]


def _weighted(rng, table):
    total = sum(weight for weight, _ in table)
    pick = rng.uniform(0, total)
    for weight, value in table:
        pick -= weight
        if pick <= 0:
            return value
    return table[-1][1]


# Prefix-pair classes as (weight, SA lengths, DA lengths) for 32-bit
# addresses. Tables are written per pair of prefix lengths, and the pairs are
# far from independent: a rule open on both addresses is rare.
ACL_PAIRS = [(20, (32, 32), (32, 32)), (20, (24, 31), (32, 32)), (10, (16, 23), (32, 32)),
             (15, (0, 0), (32, 32)), (10, (32, 32), (24, 31)), (10, (24, 31), (24, 31)),
             (5, (0, 0), (24, 31)), (3, (32, 32), (0, 0)), (4, (24, 31), (16, 23)),
             (2, (8, 15), (32, 32)), (1, (0, 0), (16, 23))]
FW_PAIRS = [(18, (0, 0), (32, 32)), (12, (0, 0), (24, 31)), (5, (0, 0), (16, 23)),
            (8, (32, 32), (0, 0)), (8, (24, 31), (0, 0)), (4, (16, 23), (0, 0)),
            (10, (32, 32), (32, 32)), (10, (24, 31), (24, 31)), (8, (24, 31), (32, 32)),
            (8, (32, 32), (24, 31)), (6, (16, 23), (16, 23)), (3, (0, 0), (0, 0))]

ACL_PROTO = [(70, 6), (20, 17), (4, 1), (6, None)]
FW_PROTO = [(52, 6), (26, 17), (6, 1), (16, None)]

ACL_SP = [(92, "*"), (4, "exact"), (4, "range")]
FW_SP = [(72, "*"), (10, "exact"), (18, "range")]
ACL_DP = [(20, "*"), (65, "exact"), (15, "range")]
FW_DP = [(34, "*"), (36, "exact"), (30, "range")]

ACL_ACT = [(55, "PERMIT"), (40, "DENY"), (3, "LOG"), (2, "MIRROR")]
FW_ACT = [(45, "PERMIT"), (50, "DENY"), (5, "LOG")]

STYLES = {
    "acl": dict(pairs=ACL_PAIRS, proto=ACL_PROTO, sp=ACL_SP, dp=ACL_DP, act=ACL_ACT,
                flags=0.03),
    "fw": dict(pairs=FW_PAIRS, proto=FW_PROTO, sp=FW_SP, dp=FW_DP, act=FW_ACT, flags=0.08),
}


class _Addresses:
    """Owner blocks for destinations and a pool of outside networks."""

    def __init__(self, rng, count, width):
        self.rng = rng
        self.width = width
        self.blocks = [rng.getrandbits(16) for _ in range(max(4, count // 2500))]
        self.subnets = [(rng.choice(self.blocks) << 16) | (rng.getrandbits(8) << 8)
                        for _ in range(max(16, count // 12))]
        self.outside = [rng.getrandbits(24) << 8 for _ in range(max(16, count // 8))]

    def draw(self, lengths, inside):
        length = self.rng.randint(*lengths)
        if length == 0:
            return 0, 0
        pool = self.subnets if inside else self.outside
        base = self.rng.choice(pool) | self.rng.getrandbits(8)
        if length <= 16 and inside:
            base = (self.rng.choice(self.blocks) << 16) | self.rng.getrandbits(16)
        value = base & prefix_mask(32, length)
        if self.width == 32:
            return value, length
        # Wider addresses: the 32-bit pattern in the top bits, the length scaled
        wide_len = min(self.width, length * self.width // 32)
        wide = (value << (self.width - 32)) | self.rng.getrandbits(self.width - 32)
        return wide & prefix_mask(self.width, wide_len), wide_len


def _port(rng, kind, is_dest):
    if kind == "*":
        return 0, 65535
    if kind == "exact":
        if is_dest and rng.random() < 0.8:
            port = rng.choice(WELL_KNOWN)
        else:
            port = rng.randint(1, 65535)
        return port, port
    if rng.random() < 0.7:
        return rng.choice(PORT_RANGES)
    low = rng.randint(0, 65000)
    return low, min(65535, low + rng.randint(1, 2000))


def rule_set(layout, style, count, seed, ties=False):
    """A rule set of the given style. Rule ids and priorities count up from 1
    in table order; with ties, pairs of neighbours share a priority."""
    rng = random.Random(f"{style}:{layout.name}:{count}:{seed}")
    spec = STYLES[style]
    names = layout.names
    width = layout.fields[names.index("DA")].width
    addresses = _Addresses(rng, count, width)
    drafts = []
    for _ in range(count):
        values = {}
        sa_lengths, da_lengths = _weighted(rng, [(w, (sa, da)) for w, sa, da in spec["pairs"]])
        values["DA"] = addresses.draw(da_lengths, True)
        values["SA"] = addresses.draw(sa_lengths, rng.random() < 0.3)
        open_pair = sa_lengths[1] < 16 and da_lengths[1] < 16

        # A rule open on both addresses names its service
        proto = _weighted(rng, spec["proto"])
        if open_pair and proto is None:
            proto = 6
        values["proto"] = (0, 0) if proto is None else (proto, 0xff)
        ported = proto in (6, 17) or "proto" not in names
        dp_kind = "exact" if open_pair else _weighted(rng, spec["dp"])
        values["SP"] = _port(rng, _weighted(rng, spec["sp"]), False) if ported else (0, 65535)
        values["DP"] = _port(rng, dp_kind, True) if ported else (0, 65535)
        values["flags"] = (0, 0)
        if proto == 6 and rng.random() < spec["flags"]:
            values["flags"] = rng.choice([(0x10, 0x10), (0x02, 0x12), (0x04, 0x04), (0x01, 0x01)])
        fields = [values[f.name] for f in layout.fields]
        drafts.append((_specificity(layout, fields) + rng.uniform(0, 16), fields,
                       _weighted(rng, spec["act"])))

    # Specific rules first and broad ones last, as tables are written
    drafts.sort(key=lambda draft: -draft[0])
    rules = []
    for number, (_, fields, action) in enumerate(drafts, start=1):
        prio = (number + 1) // 2 if ties else number
        rules.append(Rule(number, prio, fields, action))
    return RuleSet(layout, rules, dict(ACTIONS))


def _specificity(layout, fields):
    """Bits a rule pins down, with addresses counted as 32-bit."""
    score = 0.0
    for fld, operands in zip(layout.fields, fields):
        low, high = field_interval(fld, operands)
        span = (high - low + 1).bit_length() - 1
        score += (fld.width - span) * min(1.0, 32 / fld.width)
    return score


def _inside(rng, fld, operands, edge):
    low, high = field_interval(fld, operands)
    if fld.match == VALMASK and not (low == 0 and high == fld.max):
        a, mask = operands
        return (a & mask) | (rng.getrandbits(fld.width) & ~mask & fld.max)
    if edge:
        choice = rng.randrange(4)
        if choice == 0:
            return low
        if choice == 1:
            return high
        if choice == 2 and low > 0:
            return low - 1
        if choice == 3 and high < fld.max:
            return high + 1
    return rng.randint(low, high)


def keys(layout, rules, count, seed):
    """Keys, half of them inside (or just beside) a random rule."""
    rng = random.Random(f"keys:{layout.name}:{count}:{seed}")
    out = []
    for number in range(count):
        if rules and number % 2 == 0:
            rule = rng.choice(rules)
            edge = rng.random() < 0.3
            key = tuple(_inside(rng, f, ops, edge) for f, ops in zip(layout.fields, rule.fields))
        else:
            key = []
            for fid, fld in enumerate(layout.fields):
                if rules and rng.random() < 0.5:
                    key.append(_inside(rng, fld, rng.choice(rules).fields[fid], False))
                else:
                    key.append(rng.getrandbits(fld.width))
            key = tuple(key)
        out.append(key)
    return out


def corner_keys(layout, rules, count, seed):
    """Keys at a corner of a random rule: every field at the rule's low or
    high end or just outside it."""
    rng = random.Random(f"corners:{layout.name}:{count}:{seed}")
    out = []
    for _ in range(count):
        rule = rng.choice(rules)
        key = []
        for fld, operands in zip(layout.fields, rule.fields):
            low, high = field_interval(fld, operands)
            value = rng.choice([low, high, low - 1, high + 1])
            key.append(min(max(value, 0), fld.max))
        out.append(tuple(key))
    return out
