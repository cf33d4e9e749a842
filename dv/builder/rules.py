"""Rules, keys and their text files."""

from dataclasses import dataclass

from layout import PREFIX, RANGE, VALMASK


def parse_number(text):
    text = text.strip()
    if "." in text:
        parts = text.split(".")
        if len(parts) != 4:
            raise ValueError(f"bad address {text!r}")
        value = 0
        for part in parts:
            octet = int(part)
            if not 0 <= octet <= 255:
                raise ValueError(f"bad address {text!r}")
            value = (value << 8) | octet
        return value
    return int(text, 0)


def format_address(value, width):
    if width == 32:
        return ".".join(str((value >> s) & 255) for s in (24, 16, 8, 0))
    return f"0x{value:0{width // 4}x}"


def parse_field(fld, text):
    """Field operands (A, B) from the text form."""
    text = text.strip()
    if fld.match == PREFIX:
        if text == "*":
            return 0, 0
        if "/" in text:
            value, length = text.split("/")
            value, length = parse_number(value), int(length, 0)
        else:
            value, length = parse_number(text), fld.width
        if not 0 <= length <= fld.width or not 0 <= value <= fld.max:
            raise ValueError(f"{fld.name}={text}: out of range")
        return value, length
    if fld.match == RANGE:
        if text == "*":
            return 0, fld.max
        if "-" in text:
            low, high = (parse_number(part) for part in text.split("-"))
        else:
            low = high = parse_number(text)
        if not 0 <= low <= high <= fld.max:
            raise ValueError(f"{fld.name}={text}: bad range")
        return low, high
    if text == "*":
        return 0, 0
    if "/" in text:
        value, mask = (parse_number(part) for part in text.split("/"))
    else:
        value, mask = parse_number(text), fld.max
    if not (0 <= value <= fld.max and 0 <= mask <= fld.max):
        raise ValueError(f"{fld.name}={text}: out of range")
    return value, mask


def format_field(fld, operands):
    a, b = operands
    if fld.match == PREFIX:
        if b == 0:
            return "*"
        return f"{format_address(a, fld.width)}/{b}"
    if fld.match == RANGE:
        if (a, b) == (0, fld.max):
            return "*"
        return str(a) if a == b else f"{a}-{b}"
    if b == 0:
        return "*"
    return str(a) if b == fld.max else f"0x{a:x}/0x{b:x}"


def prefix_mask(width, length):
    length = min(length, width)
    return ((1 << width) - 1) ^ ((1 << (width - length)) - 1)


def field_interval(fld, operands):
    """Smallest value range holding every match of the field (exact unless a
    value-mask field has a mask that is not a run of high bits)."""
    a, b = operands
    if fld.match == RANGE:
        return a, b
    mask = prefix_mask(fld.width, b) if fld.match == PREFIX else b
    low = a & mask
    return low, low | (fld.max ^ mask)


def field_exact(fld, operands):
    if fld.match != VALMASK:
        return True
    inverse = fld.max ^ operands[1]
    return inverse & (inverse + 1) == 0


def field_match(fld, operands, value):
    a, b = operands
    if fld.match == PREFIX:
        mask = prefix_mask(fld.width, b)
        return (value & mask) == (a & mask)
    if fld.match == RANGE:
        return a <= value <= b
    return (value & b) == (a & b)


@dataclass
class Rule:
    rule_id: int
    prio: int
    fields: list
    action: str

    def matches(self, layout, key):
        return all(field_match(f, ops, v) for f, ops, v in zip(layout.fields, self.fields, key))

    def text_fields(self, layout):
        return " ".join(f"{f.name}={format_field(f, ops)}" for f, ops in zip(layout.fields, self.fields))


@dataclass
class RuleSet:
    layout: object
    rules: list
    actions: dict          # name -> 64-bit record, in definition order

    def write(self, path, header=None):
        with open(path, "w") as out:
            for line in header or []:
                out.write(f"# {line}\n")
            for name, rec in self.actions.items():
                out.write(f"ACTION name={name} rec=0x{rec:016x}\n")
            for rule in self.rules:
                out.write(f"RULE id={rule.rule_id} prio={rule.prio} {rule.text_fields(self.layout)} "
                          f"act={rule.action}\n")


def tokens(line):
    line = line.split("#", 1)[0].strip()
    if not line:
        return None, {}
    words = line.split()
    pairs = {}
    for word in words[1:]:
        if "=" not in word:
            raise ValueError(f"bad token {word!r}")
        name, value = word.split("=", 1)
        pairs[name] = value
    return words[0], pairs


def read_rules(path, layout):
    rules, actions = [], {}
    with open(path) as src:
        for line in src:
            kind, pairs = tokens(line)
            if kind is None:
                continue
            if kind == "ACTION":
                actions[pairs["name"]] = int(pairs["rec"], 0)
            elif kind == "RULE":
                fields = [parse_field(f, pairs.get(f.name, "*")) for f in layout.fields]
                rules.append(Rule(int(pairs["id"], 0), int(pairs["prio"], 0), fields, pairs["act"]))
            else:
                raise ValueError(f"{path}: unknown line {line.strip()!r}")
    return RuleSet(layout, rules, actions)


def format_key(layout, key, expect=None):
    parts = ["KEY"]
    for fld, value in zip(layout.fields, key):
        text = format_address(value, fld.width) if fld.match == PREFIX else str(value)
        parts.append(f"{fld.name}={text}")
    if expect is not None:
        parts.append(f"expect={expect}")
    return " ".join(parts)


def read_keys(path, layout):
    keys = []
    with open(path) as src:
        for line in src:
            kind, pairs = tokens(line)
            if kind is None:
                continue
            key = tuple(parse_number(pairs.get(f.name, "0")) for f in layout.fields)
            keys.append((key, pairs.get("expect")))
    return keys
