# =============================================================================
# rp_asm.py : command assembler and disassembler for descriptors
# =============================================================================

import re
import struct

# -----------------------------------------------------------------------------
# Opcodes and descriptor fields
# -----------------------------------------------------------------------------

OPCODES = {
    "basis":   0x01,
    "load":    0x02,
    "store":   0x03,
    "ntt":     0x04,
    "intt":    0x05,
    "add":     0x06,
    "sub":     0x07,
    "mul":     0x08,
    "mac":     0x09,
    "ksw":     0x0A,
    "auto":    0x0B,
    "rescale": 0x0C,
    "tqscale": 0x0D,
    "modup":   0x0E,
    "moddown": 0x0F,
    "fence":   0x10,
    "hoist":   0x12,
    "hrot":    0x13,
}
NAMES = {code: name for name, code in OPCODES.items()}

# name: (word, low bit, width)
FIELDS = {
    "opcode":      (0, 0,  8),
    "dst":         (0, 8,  8),
    "src_a":       (0, 16, 8),
    "src_b":       (0, 24, 8),
    "scratch":     (0, 32, 8),
    "set":         (0, 40, 3),
    "level":       (0, 48, 8),
    "eval":        (0, 56, 1),
    "p_present":   (0, 57, 1),
    "polys":       (0, 58, 2),
    "create":      (0, 60, 1),
    "ext_high":    (0, 61, 1),
    "int_form":    (0, 62, 1),
    "dst_row":     (1, 0,  16),
    "scratch_row": (1, 16, 16),
    "sel_d":       (1, 32, 2),
    "sel_a":       (1, 34, 2),
    "sel_b":       (1, 36, 2),
    "dnum":        (1, 48, 8),
    "addr":        (2, 0,  64),
    "group":       (3, 0,  8),
    "window":      (3, 8,  8),
    "lift_e":      (3, 16, 8),
    "drop":        (3, 24, 8),
    "tprimes":     (3, 24, 8),
    "k":           (3, 32, 32),
    "t":           (4, 0,  64),
}

# spellings accepted in key=value operands
ALIASES = {
    "row":     "dst_row",
    "tbl":     "addr",
    "key":     "addr",
    "g":       "group",
    "w":       "window",
    "op":      "opcode",
    "a":       "src_a",
    "b":       "src_b",
    "p":       "p_present",
    "e":       "lift_e",
    "int":     "int_form",
}

BINARY = ("add", "sub", "mul", "mac")
UNARY_TRANSFORM = ("ntt", "intt")
KEYED = ("ksw", "auto", "rescale", "tqscale", "modup", "moddown", "hoist")
SCALE = ("rescale", "tqscale", "modup", "moddown")


class AsmError(ValueError):
    pass


# -----------------------------------------------------------------------------
# Encoding
# -----------------------------------------------------------------------------

def encode(fields):
    words = [0] * 8
    for name, value in fields.items():
        if name.startswith("_"):
            continue
        word, low, width = FIELDS[name]
        value = int(value)
        if value < 0 or value >> width:
            raise AsmError(f"{name} = {value} does not fit {width} bits")
        words[word] |= value << low
    return struct.pack("<8Q", *words)


def decode(data):
    words = struct.unpack("<8Q", bytes(data[:64]))
    return {name: (words[word] >> low) & ((1 << width) - 1)
            for name, (word, low, width) in FIELDS.items()}


# -----------------------------------------------------------------------------
# Assembler
# -----------------------------------------------------------------------------

_HANDLE = re.compile(r"^h(\d+)(?:\.(\d))?$")


def _number(text):
    return int(text.replace("_", ""), 0)


def _handle(text):
    match = _HANDLE.match(text)
    if not match:
        raise AsmError(f"expected a handle like h3 or h3.1, got {text!r}")
    number = int(match.group(1))
    select = 0 if match.group(2) is None else int(match.group(2)) + 1
    return number, select


def assemble(line):
    """One command line into a field dictionary (encode() gives the bytes)."""
    text = line.split("#")[0].strip()
    if not text:
        raise AsmError("empty command")
    tokens = text.split()
    name = tokens[0].lower()
    if name != "raw" and name not in OPCODES:
        raise AsmError(f"unknown command {name!r}")
    fields = {"opcode": OPCODES.get(name, 0)}
    info = {}
    positional = []
    for token in tokens[1:]:
        if "=" in token:
            key, value = token.split("=", 1)
            key = key.lower()
            if key == "scratch":
                handle, _ = _handle(value.split("@")[0])
                fields["scratch"] = handle
                if "@" in value:
                    fields["scratch_row"] = _number(value.split("@")[1])
            elif name == "basis" and key in ("n", "q"):
                info[key] = _number(value)
            elif name == "basis" and key == "p":
                info["p"] = _number(value)
            else:
                fields[ALIASES.get(key, key)] = _number(value)
        elif token in ("eval", "coef"):
            fields["eval"] = int(token == "eval")
        elif token == "p":
            fields["p_present"] = 1
        elif token == "aux":
            fields["ext_high"] = 1
            fields["p_present"] = 0
        elif token == "int":
            fields["int_form"] = 1
        elif token == "create":
            fields["create"] = 1
        else:
            positional.append(token)

    if name == "basis":
        if positional:
            fields["set"] = _number(positional[0])
    elif name == "load":
        fields["dst"], _ = _handle(positional[0])
        if len(positional) > 1:
            fields["addr"] = _number(positional[1])
        fields.setdefault("polys", 1)
        fields.setdefault("level", 1)
    elif name == "store":
        fields["src_a"], _ = _handle(positional[0])
        if len(positional) > 1:
            fields["addr"] = _number(positional[1])
    elif name in UNARY_TRANSFORM or name in KEYED:
        dst, sel_d = _handle(positional[0])
        source, sel_a = _handle(positional[1]) if len(positional) > 1 else (dst, sel_d)
        fields.update(dst=dst, src_a=source)
        if sel_a:
            fields["sel_a"] = sel_a
    elif name == "hrot":
        if len(positional) != 3:
            raise AsmError("hrot needs a destination, a source and a raised handle")
        fields.update(dst=_handle(positional[0])[0], src_a=_handle(positional[1])[0],
                      src_b=_handle(positional[2])[0])
    elif name in BINARY:
        if len(positional) != 3:
            raise AsmError(f"{name} needs a destination and two sources")
        dst, sel_d = _handle(positional[0])
        src_a, sel_a = _handle(positional[1])
        src_b, sel_b = _handle(positional[2])
        fields.update(dst=dst, src_a=src_a, src_b=src_b)
        for key, value in (("sel_d", sel_d), ("sel_a", sel_a), ("sel_b", sel_b)):
            if value:
                fields[key] = value
    elif name == "raw" and positional:
        raise AsmError("raw takes only key=value fields")

    # a destination row implies creation
    if "dst_row" in fields and name in BINARY + UNARY_TRANSFORM:
        fields.setdefault("create", 1)
    if info:
        fields["_info"] = info
    return fields


def assemble_bytes(line):
    return encode(assemble(line))


def assemble_program(text):
    """Command lines, comments and blank lines allowed, into a list of field dicts."""
    program = []
    for line in text.splitlines():
        if line.split("#")[0].strip():
            program.append(assemble(line))
    return program


# -----------------------------------------------------------------------------
# Disassembler
# -----------------------------------------------------------------------------

def _h(number, select=0):
    return f"h{number & 0x3F}" + (f".{select - 1}" if select else "")


def disassemble(data):
    """Readable text of a descriptor (bytes or field dictionary)."""
    fields = decode(data) if isinstance(data, (bytes, bytearray)) else dict(decode(encode(data)))
    text = _text(fields)
    # the int flag of any other opcode is shown, because it makes the command INVALID
    if fields["int_form"] and fields["opcode"] in NAMES and not text.endswith(" int") and " int " not in text:
        text += " int"
    return text


def _text(fields):
    opcode = fields["opcode"]
    name = NAMES.get(opcode)
    if name is None:
        return f"raw op=0x{opcode:02x} dst={fields['dst']} a={fields['src_a']} b={fields['src_b']}"
    if name == "basis":
        return f"basis {fields['set']} tbl=0x{fields['addr']:x}"
    if name == "load":
        text = (f"load {_h(fields['dst'])} 0x{fields['addr']:x} set={fields['set']} "
                f"level={fields['level']} {'eval' if fields['eval'] else 'coef'} polys={fields['polys']}")
        if fields["p_present"] and fields["ext_high"]:
            text += " p_present=1 ext_high=1"
        elif fields["p_present"]:
            text += " p"
        elif fields["ext_high"]:
            text += " aux"
        text += f" row={fields['dst_row']}"
        return text + (" int" if fields["int_form"] else "")
    if name == "store":
        return f"store {_h(fields['src_a'])} 0x{fields['addr']:x}"
    if name == "fence":
        return "fence"
    if name == "hrot":
        return (f"hrot {_h(fields['dst'])} {_h(fields['src_a'])} {_h(fields['src_b'])} row={fields['dst_row']} "
                f"key=0x{fields['addr']:x} g={fields['group']} w={fields['window']} k={fields['k']} "
                f"scratch={_h(fields['scratch'])}@{fields['scratch_row']}")
    if name in BINARY:
        text = (f"{name} {_h(fields['dst'], fields['sel_d'])} {_h(fields['src_a'], fields['sel_a'])} "
                f"{_h(fields['src_b'], fields['sel_b'])}")
    else:
        text = f"{name} {_h(fields['dst'], fields['sel_d'])} {_h(fields['src_a'], fields['sel_a'])}"
    if fields["create"] or name in SCALE + ("hoist",):
        text += f" row={fields['dst_row']}"
    if name == "modup" or (name == "tqscale" and fields["int_form"]):
        text += f" tbl=0x{fields['addr']:x}"
    if fields["int_form"]:
        text += " int"
        if name == "modup":
            text += f" e={fields['lift_e']}"
    if name == "hoist":
        text += f" key=0x{fields['addr']:x} dnum={fields['dnum']}"
    if name in ("ksw", "auto"):
        text += (f" key=0x{fields['addr']:x} dnum={fields['dnum']} g={fields['group']} "
                 f"w={fields['window']}")
        if name == "auto":
            text += f" k={fields['k']}"
        if fields["tprimes"]:
            text += f" tprimes={fields['tprimes']}"
    if name == "rescale" and fields["drop"]:
        text += f" drop={fields['drop']}"
    if name in KEYED:
        text += f" scratch={_h(fields['scratch'])}@{fields['scratch_row']}"
    if name == "tqscale":
        text += f" t={fields['t']}"
    return text
