"""Command descriptors: table word encodings, the bench's text form and ring images."""

from dataclasses import dataclass, field

from layout import PREFIX
from rules import parse_field, format_field, parse_number, tokens

OPCODES = {"NOP": 0x00, "NODE_WR": 0x01, "LEAF_WR": 0x02, "RULE_WR": 0x03, "ROOT_WR": 0x04,
           "OVF_WR": 0x05, "ACT_WR": 0x06, "COMMIT": 0x07, "CTR_RD": 0x08, "TBL_RD": 0x09}
TABLES = {"NODE": 0, "BASE": 1, "LEAF": 2, "ROOT": 3, "SLOT": 4, "VIS": 5, "ACTION": 6,
          "OVF": 7, "COUNTER": 8}
CHILD_CODES = {"E": 0, "I": 1, "L": 2, "X": 3}
CHILD_NAMES = {code: name for name, code in CHILD_CODES.items()}

DESC_W = 1024
DATA_A_OFF, DATA_A_W = 128, 512
DATA_B_OFF, DATA_B_W = 640, 64

HEADER_FIELDS = (  # name, low bit, width
    ("opcode", 0, 8), ("tree", 8, 3), ("gen", 11, 1), ("write_a", 12, 1), ("write_b", 13, 1),
    ("clear", 14, 1), ("table", 16, 4), ("stage", 20, 5), ("index", 32, 16), ("rdbk_addr", 64, 64))


# Table words

def node_word(layout, cuts, children):
    """cuts: [(field id, endpoint)], children: list of 'E' 'I' 'L' 'X'."""
    word = len(cuts)
    for c, (fid, endpoint) in enumerate(cuts):
        word |= fid << (2 + 3 * c)
        word |= endpoint << (27 + c * layout.field_max_w)
    for n, kind in enumerate(children):
        word |= CHILD_CODES[kind] << (11 + 2 * n)
    return word


def base_word(node_level, node_index, leaf_base):
    return node_level | (node_index << 5) | (leaf_base << 17)


def leaf_word(bucket, mask):
    return bucket | (mask << 16)


def root_word(root):
    """root: None, ('leaf', index) or (level, index)."""
    if root is None:
        return 0
    if root[0] == "leaf":
        return root[1] | (1 << 18) | (1 << 19)
    return root[1] | (root[0] << 13) | (1 << 19)


def slot_word(layout, fields, prio, rule_id, action, valid=1):
    word, off = 0, 0
    for fld, (a, b) in zip(layout.fields, fields):
        word |= a << off
        word |= b << (off + fld.width)
        off += fld.width + fld.b_width
    word |= prio << off
    word |= rule_id << (off + 16)
    word |= action << (off + 32)
    word |= valid << (off + 45)
    return word


# Descriptors

@dataclass
class Descriptor:
    op: str
    args: dict = field(default_factory=dict)
    comment: str = ""


def _num(value, digits=0):
    return f"0x{value:0{digits}x}" if digits else str(value)


def _endpoint_text(fld, value):
    return f"0x{value:x}" if fld.match == PREFIX else str(value)


def format_desc(layout, desc):
    a = desc.args
    op = desc.op
    parts = [op]
    if op == "NODE_WR":
        parts += [f"tree={a['tree']}", f"level={a['level']}", f"index={_num(a['index'], 3)}"]
        if "cuts" in a:
            cuts = ",".join(f"{layout.fields[f].name}:{_endpoint_text(layout.fields[f], e)}"
                            for f, e in a["cuts"])
            parts += [f"cut={cuts}", "child=" + ",".join(a["children"])]
        if "nbase" in a:
            parts.append(f"nbase={a['nbase'][0]}:{_num(a['nbase'][1], 3)}")
        if "lbase" in a:
            parts.append(f"lbase={_num(a['lbase'], 4)}")
        if "nbase" in a or "lbase" in a:
            parts.append(f"gen={a['gen']}")
    elif op == "LEAF_WR":
        parts += [f"tree={a['tree']}", f"index={_num(a['index'], 4)}",
                  f"bucket={_num(a['bucket'], 3)}", f"mask={_num(a['mask'], 4)}"]
    elif op in ("RULE_WR", "OVF_WR"):
        if op == "RULE_WR":
            parts += [f"tree={a['tree']}", f"stage={a['stage']}", f"bucket={_num(a['bucket'], 3)}"]
        else:
            parts.append(f"index={a['index']}")
        if "rule" in a:
            rule = a["rule"]
            text = " ".join(f"{f.name}={format_field(f, ops)}" for f, ops in zip(layout.fields, rule["fields"]))
            parts += [f"id={rule['id']}", f"prio={rule['prio']}", text, f"act={rule['act']}"]
        elif a.get("empty"):
            parts.append("valid=0")
        if "vis" in a:
            parts += [f"vis={_num(a['vis'], 2)}", f"gen={a['gen']}"]
    elif op == "ROOT_WR":
        root = a["root"]
        text = "none" if root is None else (
            f"leaf:{_num(root[1], 4)}" if root[0] == "leaf" else f"{root[0]}:{_num(root[1], 3)}")
        parts += [f"tree={a['tree']}", f"root={text}", f"gen={a['gen']}"]
    elif op == "ACT_WR":
        parts += [f"index={a['index']}", f"rec={_num(a['rec'], 16)}"]
        if a.get("name"):
            parts.append(f"name={a['name']}")
    elif op == "CTR_RD":
        parts += [f"ctr={_num(a['ctr'], 4)}", f"clear={a['clear']}"]
    elif op == "TBL_RD":
        parts += [f"table={a['table']}", f"tree={a.get('tree', 0)}", f"stage={a.get('stage', 0)}",
                  f"index={a.get('index', 0)}", f"gen={a.get('gen', 0)}", f"addr={_num(a['addr'])}"]
    elif op == "RAW":
        for name, _, _ in HEADER_FIELDS:
            if name in a:
                parts.append(f"{name}={_num(a[name]) if name != 'opcode' else _num(a[name], 2)}")
        for name in ("data_a", "data_b"):
            if name in a:
                parts.append(f"{name}={_num(a[name])}")
    elif op not in ("COMMIT", "NOP"):
        raise ValueError(f"unknown descriptor {op}")
    line = " ".join(parts)
    return f"{line}  # {desc.comment}" if desc.comment else line


def _parse_root(text):
    if text == "none":
        return None
    where, index = text.split(":")
    return ("leaf", parse_number(index)) if where == "leaf" else (int(where, 0), parse_number(index))


def parse_desc_line(layout, line):
    op, p = tokens(line)
    if op is None:
        return None
    a = {}
    num = lambda name, default=None: parse_number(p[name]) if name in p else default
    if op == "NODE_WR":
        a.update(tree=num("tree"), level=num("level"), index=num("index"))
        if "cut" in p:
            cuts = []
            for item in p["cut"].split(","):
                name, endpoint = item.split(":")
                cuts.append((layout.index(name), parse_number(endpoint)))
            a["cuts"] = cuts
            a["children"] = p["child"].split(",")
        if "nbase" in p:
            level, index = p["nbase"].split(":")
            a["nbase"] = (int(level, 0), parse_number(index))
        if "lbase" in p:
            a["lbase"] = num("lbase")
        if "nbase" in p or "lbase" in p:
            a["gen"] = num("gen", 0)
    elif op == "LEAF_WR":
        a.update(tree=num("tree"), index=num("index"), bucket=num("bucket"), mask=num("mask"))
    elif op in ("RULE_WR", "OVF_WR"):
        if op == "RULE_WR":
            a.update(tree=num("tree"), stage=num("stage"), bucket=num("bucket"))
        else:
            a["index"] = num("index")
        if "id" in p:
            a["rule"] = {"id": num("id"), "prio": num("prio"), "act": p["act"],
                         "fields": [parse_field(f, p.get(f.name, "*")) for f in layout.fields]}
        elif p.get("valid") == "0":
            a["empty"] = True
        if "vis" in p:
            a.update(vis=num("vis"), gen=num("gen", 0))
    elif op == "ROOT_WR":
        a.update(tree=num("tree"), root=_parse_root(p["root"]), gen=num("gen", 0))
    elif op == "ACT_WR":
        a.update(index=num("index"), rec=num("rec"))
        if "name" in p:
            a["name"] = p["name"]
    elif op == "CTR_RD":
        a.update(ctr=num("ctr"), clear=num("clear", 0))
    elif op == "TBL_RD":
        a.update(table=p["table"], tree=num("tree", 0), stage=num("stage", num("level", 0)),
                 index=num("index", 0), gen=num("gen", 0), addr=num("addr", 0))
    elif op == "RAW":
        for name in [f[0] for f in HEADER_FIELDS] + ["data_a", "data_b"]:
            if name in p:
                a[name] = num(name)
    elif op not in ("COMMIT", "NOP"):
        raise ValueError(f"unknown descriptor {op!r}")
    return Descriptor(op, a)


def read_text(layout, path):
    with open(path) as src:
        return [d for d in (parse_desc_line(layout, line) for line in src) if d is not None]


def write_text(layout, descs, path, header=None):
    with open(path, "w") as out:
        for line in header or []:
            out.write(f"# {line}\n")
        for desc in descs:
            out.write(format_desc(layout, desc) + "\n")


# Binary descriptors

def _header(**values):
    word = 0
    for name, low, width in HEADER_FIELDS:
        value = values.get(name, 0)
        if value >> width:
            raise ValueError(f"header field {name}={value} does not fit")
        word |= value << low
    return word


class Encoder:
    """Turns descriptors into 1024-bit words. Action names are resolved from
    the ACT_WR lines seen so far, as the testbench reader does."""

    def __init__(self, layout):
        self.layout = layout
        self.action_names = {}

    def action_index(self, act):
        act = str(act)
        if act in self.action_names:
            return self.action_names[act]
        return parse_number(act)

    def encode(self, desc):
        a, op = desc.args, desc.op
        layout = self.layout
        head, data_a, data_b = {"opcode": OPCODES.get(op, 0)}, 0, 0
        if op == "NODE_WR":
            head.update(tree=a["tree"], stage=a["level"], index=a["index"])
            if "cuts" in a:
                head["write_a"] = 1
                data_a = node_word(layout, a["cuts"], a["children"])
            if "nbase" in a or "lbase" in a:
                level, index = a.get("nbase", (0, 0))
                head.update(write_b=1, gen=a["gen"])
                data_b = base_word(level, index, a.get("lbase", 0))
        elif op == "LEAF_WR":
            head.update(tree=a["tree"], index=a["index"], write_a=1)
            data_a = leaf_word(a["bucket"], a["mask"])
        elif op in ("RULE_WR", "OVF_WR"):
            if op == "RULE_WR":
                head.update(tree=a["tree"], stage=a["stage"], index=a["bucket"])
            else:
                head["index"] = a["index"]
            if "rule" in a:
                rule = a["rule"]
                head["write_a"] = 1
                data_a = slot_word(layout, rule["fields"], rule["prio"], rule["id"],
                                   self.action_index(rule["act"]))
            elif a.get("empty"):
                head["write_a"] = 1
            if "vis" in a:
                head.update(write_b=1, gen=a["gen"])
                data_b = a["vis"]
        elif op == "ROOT_WR":
            head.update(tree=a["tree"], gen=a["gen"], write_b=1)
            data_b = root_word(a["root"])
        elif op == "ACT_WR":
            head.update(index=a["index"], write_a=1)
            data_a = a["rec"]
            if a.get("name"):
                self.action_names[a["name"]] = a["index"]
        elif op == "CTR_RD":
            head.update(index=a["ctr"], clear=a["clear"])
        elif op == "TBL_RD":
            head.update(table=TABLES[a["table"]], tree=a["tree"], stage=a["stage"],
                        index=a["index"], gen=a["gen"], rdbk_addr=a["addr"])
        elif op == "RAW":
            head = {name: a[name] for name, _, _ in HEADER_FIELDS if name in a}
            data_a, data_b = a.get("data_a", 0), a.get("data_b", 0)
        if data_a >> DATA_A_W or data_b >> DATA_B_W:
            raise ValueError(f"{op}: data too wide")
        return _header(**head) | (data_a << DATA_A_OFF) | (data_b << DATA_B_OFF)


def encode_all(layout, descs):
    encoder = Encoder(layout)
    return [encoder.encode(d) for d in descs]


def write_ring(words, path):
    with open(path, "w") as out:
        for word in words:
            out.write(f"{word:0256x}\n")


def read_ring(path):
    with open(path) as src:
        return [int(line, 16) for line in src if line.strip()]
