# =============================================================================
# test_regs_header.py : C header against the specification, package and RTL
# =============================================================================

import re
import subprocess
import tempfile
from pathlib import Path

import cocotb

from csr_env import CsrEnv, val

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "rp_regs.h"
SPEC = ROOT / "doc" / "interface.rst"
PACKAGE = ROOT / "rtl" / "rp_pkg.sv"

# Field descriptions of the specification that are phrases, with the field
# name the header uses for them. None marks bits that hold no field.
PHRASES = {
    "word bits": "WORD_BITS",
    "lanes": "LANES",
    "banks": "BANKS",
    "log2 largest n": "LOG_N_MAX",
    "rescale built": "RESCALE",
    "scratchpad rows": "ROWS",
    "primes per set": "PRIMES",
    "resident sets": "SETS",
    "contexts in flight": "IN_FLIGHT",
    "command ring base": "BASE",
    "completion ring base": "BASE",
    "read 0": None,
    "log2 of the ring entries": "LOG_SIZE",
    "one enable per irq_status bit": "SOURCES",
    "retirements per threshold event": "COUNT",
    "one bit per resident parameter set": "SETS",
    "log2 n": "LOG_N",
    "q primes": "Q_COUNT",
    "p primes": "P_COUNT",
    "a primes": "A_COUNT",
    "auxiliary primes k_a": "A_COUNT",
    "partition sequence number of the first command after enable is set": "SEQ",
    "partition sequence number of the next descriptor to issue": "SEQ",
}

CPL_PHRASES = {
    "sequence number": "SEQ",
    "opcode": "OPCODE",
    "status": "STATUS",
    "detail": "DETAIL",
    "destination handle": "DST",
    "start cycle": "START_CYCLE",
    "retire cycle": "RETIRE_CYCLE",
}

TABLE_PHRASES = {
    "[4:0] log2 n": "RP_TBL_HEADER",
    "t, the plaintext modulus": "RP_TBL_T",
    "prime q_i": "RP_TBL_PRIME",
    "-q_i^-1": "RP_TBL_QINV",
    "r^2 mod": "RP_TBL_R2",
    "2^-1 r": "RP_TBL_HALF",
    "psi_i^(2^m)": "RP_TBL_SEED",
    "psi_i^(-2^m)": "RP_TBL_SEED_INV",
    "rho_i = floor": "RP_TBL_RECIP",
    "[(p/p_j)^-1 r]": "RP_TBL_MD_YINV",
    "[-p r^2]": "RP_TBL_MD_CORR",
    "[p^-1 r]": "RP_TBL_MD_PINV",
    "[lambda_j r^2]": "RP_TBL_TQ_LAMBDA",
    "theta'_i": "RP_TBL_TQ_THETA",
    "[(p/p_j) r^2]": "RP_TBL_MD_MAC",
    "[omega'_i r^2]": "RP_TBL_TQ_OMEGA",
    "[q_m^-1 r]": "RP_TBL_RS_QINV",
    "tiles and shares": "RP_TBL_PART",
}

CONV_PHRASES = {
    "[(q_l/q_s)^-1 r]": "RP_CONV_YINV",
    "[-q_l r^2]": "RP_CONV_CORR",
    "[(q_l/q_s) r^2]": "RP_CONV_MAC",
}

# package struct field of each header layout field, where the names differ
PACKAGE_FIELD = {"K": "auto_k", "EXT0": "p_present", "EXT1": "ext_high", "INT": "int_form", "E": "lift_e"}


# -----------------------------------------------------------------------------
# Specification tables
# -----------------------------------------------------------------------------

def rst_sections(text):
    """Map each section title to its lines, up to the next title."""
    lines = text.splitlines()
    sections, title, body = {}, None, []
    i = 0
    while i < len(lines):
        line = lines[i]
        under = lines[i + 1] if i + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[=\-]{3,}", under.strip()) and len(under.strip()) >= len(line.strip()) \
                and not re.fullmatch(r"[=\- ]+", line):
            if title is not None:
                sections[title] = body
            title, body = line.strip(), []
            i += 2
            continue
        body.append(line)
        i += 1
    if title is not None:
        sections[title] = body
    return sections


def rst_tables(lines):
    """Simple tables in lines, as (header cells, rows of cells)."""
    border = re.compile(r"^=+( +=+)+\s*$")
    tables = []
    i = 0
    while i < len(lines):
        if not border.match(lines[i]):
            i += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", lines[i])]

        def cells(line):
            out = []
            for k, start in enumerate(starts):
                end = starts[k + 1] if k + 1 < len(starts) else None
                out.append(line[start:end].strip() if end else line[start:].strip())
            return out

        i += 1
        header = []
        while not border.match(lines[i]):
            header.append(cells(lines[i]))
            i += 1
        i += 1
        rows = []
        while not border.match(lines[i]):
            row = cells(lines[i])
            if not row[0] and rows:
                for k, cell in enumerate(row):
                    if cell:
                        rows[-1][k] = (rows[-1][k] + " " + cell).strip()
            elif any(row):
                rows.append(row)
            i += 1
        i += 1
        tables.append((header[0] if header else [], rows))
    return tables


def spec_table(sections, section, first_columns):
    for header, rows in rst_tables(sections[section]):
        if header[:len(first_columns)] == first_columns:
            return rows
    raise AssertionError(f"no table {first_columns} in section {section}")


def bits_of(text):
    match = re.search(r"\[(\d+)(?::(\d+))?\]", text)
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def split_outside_brackets(text):
    """Split at the first colon that is not inside [...]."""
    depth = 0
    for k, char in enumerate(text):
        depth += (char == "[") - (char == "]")
        if char == ":" and depth == 0:
            return text[:k], text[k + 1:]
    return text, None


def field_parts(cell):
    """(high, low, name) of each bit field named in a register's cell."""
    out = []
    for part in re.split(r"[,;]", cell):
        if not re.search(r"\[\d+(:\d+)?\]", part):
            continue
        head, tail = split_outside_brackets(part)
        if tail is not None:
            # "[0] CLEAR: every ..." names the field before the colon,
            # "at 0x0E0 + 4s: [4:0] log2 N" after it
            part = head if re.search(r"\[\d+(:\d+)?\]", head) else tail
        high, low = bits_of(part)
        phrase = re.sub(r"\[\d+(:\d+)?\]", "", part)
        phrase = re.sub(r"\(.*?\)", "", phrase).strip()
        if re.fullmatch(r"[A-Z][A-Z0-9_]*", phrase):
            name = phrase
        else:
            key = phrase.lower()
            assert key in PHRASES, f"field description '{phrase}' has no header name in the test's table"
            name = PHRASES[key]
        out.append((high, low, name))
    return out


def spec_registers(sections):
    """Registers of the specification: {name: (offset, fields, fixed value)}."""
    registers = {}
    for offset, name, access, fields in spec_table(sections, "Registers", ["Offset", "Name", "Access"]):
        pair = re.search(r"\((0x[0-9A-Fa-f]+), (0x[0-9A-Fa-f]+)\)", fields)
        if name.endswith("[s]"):
            base = name[:-3]
            match = re.search(r"at (0x[0-9A-Fa-f]+) \+ 4s:", fields)
            assert match and int(match.group(1), 16) == int(offset, 16)
            registers[base] = (int(offset, 16), field_parts(fields), None, access)
        elif pair:
            base = name.replace("_LO/HI", "")
            assert int(pair.group(1), 16) == int(offset, 16)
            registers[base + "_LO"] = (int(pair.group(1), 16), [], None, access)
            registers[base + "_HI"] = (int(pair.group(2), 16), [], None, access)
        else:
            fixed = int(fields, 16) if re.fullmatch(r"0x[0-9A-Fa-f]+", fields) else None
            parts = []
            for high, low, field in field_parts(fields) if fixed is None else []:
                if high >= 32:
                    high, low = high - 32, low - 32
                elif name.endswith("_HI"):
                    raise AssertionError(f"{name}: field below bit 32")
                parts.append((high, low, field))
            registers[name] = (int(offset, 16), parts, fixed, access)
    return registers


# -----------------------------------------------------------------------------
# Header values through the C compiler
# -----------------------------------------------------------------------------

def header_values():
    text = HEADER.read_text()
    names = re.findall(r"^#define\s+(RP_[A-Z0-9_]+)[ \t]+\S", text, re.M)
    program = ["#include <stdio.h>", '#include "rp_regs.h"', "int main(void) {",
               "  unsigned long long words[2] = {0x0123456789ABCDEFull, 0xFEDCBA9876543210ull};",
               '  printf("FIELD_GET=%u\\n", (unsigned)RP_FIELD_GET(0x90404040u, RP_BUILD_LANES));',
               '  printf("FIELD_SET=%u\\n", (unsigned)RP_FIELD_SET(RP_STATUS_IN_FLIGHT, 5u));',
               '  printf("LAYOUT_GET=%llu\\n", (unsigned long long)RP_LAYOUT_GET(words, RP_CPL_RETIRE_CYCLE));']
    for name in names:
        program.append(f'  printf("{name}=%llu\\n", (unsigned long long)({name}));')
    for s in range(8):
        program.append(f'  printf("RP_REG_SET_INFO({s})=%llu\\n", (unsigned long long)RP_REG_SET_INFO({s}));')
    program += ["  return 0;", "}"]
    values = {}
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "probe.c"
        source.write_text("\n".join(program) + "\n")
        for compiler, std in (("gcc", "-std=c99"), ("g++", "-std=c++11")):
            binary = Path(work) / f"probe_{compiler}"
            args = [compiler, std, "-Wall", "-Wextra", "-pedantic", "-Werror", f"-I{HEADER.parent}", "-o",
                    str(binary)]
            args += ["-x", "c++", str(source)] if compiler == "g++" else [str(source)]
            result = subprocess.run(args, capture_output=True, text=True)
            assert result.returncode == 0, f"{compiler} rejects rp_regs.h:\n{result.stderr}"
            output = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout
            parsed = dict(line.split("=", 1) for line in output.splitlines())
            parsed = {k: int(v) for k, v in parsed.items()}
            assert not values or parsed == values
            values = parsed
    assert values["FIELD_GET"] == 0x40 and values["FIELD_SET"] == 0x500
    assert values["LAYOUT_GET"] == 0xFEDCBA98
    return values


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# -----------------------------------------------------------------------------
# Header against the specification
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_header_matches_spec(dut):
    values = header_values()
    sections = rst_sections(SPEC.read_text())
    registers = spec_registers(sections)

    # offsets, both ways
    header_regs = {k[len("RP_REG_"):] for k in values if k.startswith("RP_REG_") and "(" not in k}
    header_regs.discard("SET_INFO_BASE")
    spec_names = set(registers) - {"SET_INFO"}
    assert header_regs == spec_names, f"only in header {header_regs - spec_names}, only in spec {spec_names - header_regs}"
    for name, (offset, fields, fixed, access) in registers.items():
        if name == "SET_INFO":
            assert values["RP_REG_SET_INFO_BASE"] == offset
            for s in range(8):
                assert values[f"RP_REG_SET_INFO({s})"] == offset + 4 * s
        else:
            assert values[f"RP_REG_{name}"] == offset, f"{name}: header {values[f'RP_REG_{name}']:#x}, spec {offset:#x}"
        if fixed is not None:
            assert values[f"RP_{name}_VALUE"] == fixed, f"{name} value"

    # fields, both ways
    expected = {}
    for name, (offset, fields, fixed, access) in registers.items():
        for high, low, field in fields:
            if field is None:
                continue
            expected[f"RP_{name}_{field}_MASK"] = mask_of(high, low)
            expected[f"RP_{name}_{field}_SHIFT"] = low
    for macro, value in expected.items():
        assert macro in values, f"header lacks {macro}"
        assert values[macro] == value, f"{macro}: header {values[macro]:#x}, spec {value:#x}"
    register_prefixes = sorted((f"RP_{name}_" for name in registers), key=len, reverse=True)
    for macro in values:
        if macro.endswith(("_MASK", "_SHIFT")) and any(macro.startswith(p) for p in register_prefixes):
            assert macro in expected, f"header field {macro} is not in the specification"

    # ring size limits
    size_text = [r[3] for r in spec_table(sections, "Registers", ["Offset"]) if r[1] == "CMD_SIZE"][0]
    low, high = map(int, re.search(r"below (\d+) act as \d+, above (\d+)", size_text).groups())
    assert (values["RP_CMD_SIZE_LOG_MIN"], values["RP_CMD_SIZE_LOG_MAX"]) == (low, high)

    # status codes, invalid reasons, opcodes
    for code, name, _ in spec_table(sections, "Command ring", ["Code", "Name", "Meaning"]):
        assert values[f"RP_ST_{name}"] == int(code, 16), name
    for code, name, _ in spec_table(sections, "Command ring", ["Code", "Name", "Cause"]):
        assert values[f"RP_INV_{name}"] == int(code, 16), name
    opcodes = spec_table(sections, "Opcodes", ["Code", "Command", "Action"])
    for code, name, _ in opcodes:
        assert values[f"RP_OP_{name.upper()}"] == int(code, 16), name
    assert {k for k in values if k.startswith("RP_OP_")} == {f"RP_OP_{n.upper()}" for _, n, _ in opcodes}
    st_count = len(spec_table(sections, "Command ring", ["Code", "Name", "Meaning"]))
    assert len([k for k in values if k.startswith("RP_ST_")]) == st_count

    # descriptor
    described = set()
    for word, bits, field, _ in spec_table(sections, "Descriptor fields", ["Word", "Bits", "Field", "Use"]):
        high, low = bits_of(bits)
        name = re.sub(r"[\[\]]", "", field.upper())
        described.add(name)
        assert values[f"RP_DESC_{name}_WORD"] == int(word), name
        assert values[f"RP_DESC_{name}_SHIFT"] == low, name
        assert values[f"RP_DESC_{name}_MASK"] == mask_of(high, low), name
    in_header = {k[len("RP_DESC_"):-len("_WORD")] for k in values if k.startswith("RP_DESC_") and k.endswith("_WORD")}
    assert in_header == described, in_header ^ described

    # completion record
    described = set()
    for word, bits, field in spec_table(sections, "Command ring", ["Word", "Bits", "Field"]):
        key = next(k for k in CPL_PHRASES if field.lower().startswith(k))
        name = CPL_PHRASES[key]
        described.add(name)
        high, low = bits_of(bits)
        assert values[f"RP_CPL_{name}_WORD"] == int(word), name
        assert values[f"RP_CPL_{name}_SHIFT"] == low, name
        assert values[f"RP_CPL_{name}_MASK"] == mask_of(high, low), name
    in_header = {k[len("RP_CPL_"):-len("_WORD")] for k in values if k.startswith("RP_CPL_") and k.endswith("_WORD")}
    assert in_header == described

    # parameter-set table
    for offset, content in spec_table(sections, "Parameter-set table", ["Word offset", "Content"]):
        key = next((k for k in TABLE_PHRASES if content.lower().startswith(k)), None)
        assert key, f"table row '{content}' has no header name in the test's table"
        numbers = [int(n) for n in re.findall(r"\b(\d+)\b(?! i)", offset.replace(",", ""))]
        if TABLE_PHRASES[key] == "RP_TBL_SEED_INV":
            base, stride, inner = re.match(r"(\d+) \+ (\d+) i \+ (\d+)", offset).groups()
            assert values["RP_TBL_SEED"] == int(base) and values["RP_TBL_SEED_STRIDE"] == int(stride)
            assert values["RP_TBL_SEED_INV"] == int(inner)
        else:
            assert values[TABLE_PHRASES[key]] == numbers[0], f"{TABLE_PHRASES[key]} {numbers}"
        if key == "[4:0] log2 n":
            for high, low, field in field_parts(content):
                assert values[f"RP_TBL_HEADER_{field}_MASK"] == mask_of(high, low), field
                assert values[f"RP_TBL_HEADER_{field}_SHIFT"] == low, field
    # conversion table of modup
    for offset, content in spec_table(sections, "Conversion table", ["Word offset", "Content"]):
        key = next((k for k in CONV_PHRASES if content.lower().startswith(k)), None)
        assert key, f"conversion table row '{content}' has no header name in the test's table"
        assert values[CONV_PHRASES[key]] == int(re.match(r"(\d+)", offset).group(1)), CONV_PHRASES[key]
    words = re.search(r"table of a parameter set is ([\d,]+) little-endian 64-bit words",
                      " ".join(sections["Parameter-set table"]))
    assert values["RP_TBL_WORDS"] == int(words.group(1).replace(",", ""))
    assert values["RP_DESC_BYTES"] == 64 and values["RP_CPL_BYTES"] == 16


# -----------------------------------------------------------------------------
# Header against the package
# -----------------------------------------------------------------------------

def package_struct(text, name):
    """Field positions of a packed struct: {field: (low bit, width)}. A field of a packed union type gives each
    member of the union the position of the field."""
    structs = {m.group(2): m.group(1) for m in re.finditer(r"typedef struct packed \{([^{}]*)\}\s*(\w+);", text)}
    unions = {m.group(2): re.findall(r"logic\s*(?:\[\d+:0\])?\s+(\w+);", m.group(1))
              for m in re.finditer(r"typedef union packed \{([^{}]*)\}\s*(\w+);", text)}
    union_bits = {m.group(2): int(re.search(r"\[(\d+):0\]", m.group(1)).group(1)) + 1
                  for m in re.finditer(r"typedef union packed \{([^{}]*)\}\s*(\w+);", text)}
    body = structs[name]
    fields = []
    for match in re.finditer(r"(?:logic\s*(?:\[(\d+):0\])?|(\w+_u))\s+(\w+);", body):
        if match.group(2):
            fields.append((unions[match.group(2)], union_bits[match.group(2)]))
        else:
            width = int(match.group(1)) + 1 if match.group(1) else 1
            fields.append(([match.group(3)], width))
    position, out = 0, {}
    for names, width in reversed(fields):
        for field in names:
            out[field] = (position, width)
        position += width
    return out


@cocotb.test()
async def test_header_matches_package(dut):
    values = header_values()
    text = PACKAGE.read_text()
    for prefix in ("OP", "ST", "INV"):
        for name, code in re.findall(rf"\b{prefix}_([A-Z0-9_]+)\s*=\s*8'h([0-9a-fA-F]+)", text):
            if prefix == "INV" and name == "NONE":
                continue
            assert values[f"RP_{prefix}_{name}"] == int(code, 16), f"{prefix}_{name}"
    for name, number in re.findall(r"localparam int unsigned TBL_([A-Z0-9_]+)\s*=\s*(\d+);", text):
        assert values[f"RP_TBL_{name}"] == int(number), name
    for name, number in re.findall(r"localparam int unsigned CONV_([A-Z0-9_]+)\s*=\s*(\d+);", text):
        assert values[f"RP_CONV_{name}"] == int(number), name
    for macro, package_name in (("RP_TBL_WORDS", "RP_TBL_WORDS"), ("RP_DESC_BYTES", "RP_DESC_BYTES"),
                                ("RP_CPL_BYTES", "RP_CPL_BYTES")):
        number = re.search(rf"localparam int unsigned {package_name}\s*=\s*(\d+);", text).group(1)
        assert values[macro] == int(number)
    for prefix, struct in (("RP_DESC_", "rp_desc_t"), ("RP_CPL_", "rp_cpl_t")):
        fields = package_struct(text, struct)
        for macro in [k for k in values if k.startswith(prefix) and k.endswith("_WORD")]:
            name = macro[len(prefix):-len("_WORD")]
            low, width = fields[PACKAGE_FIELD.get(name, name.lower())]
            assert values[macro] == low // 64, name
            assert values[f"{prefix}{name}_SHIFT"] == low % 64, name
            assert values[f"{prefix}{name}_MASK"] == mask_of(low % 64 + width - 1, low % 64), name


# -----------------------------------------------------------------------------
# Header against the RTL
# -----------------------------------------------------------------------------

def spec_build(sections, column):
    rows = spec_table(sections, "Builds and configurations", ["Field"])

    def number(text):
        text = text.replace(",", "")
        power = re.fullmatch(r"2\^(\d+)", text)
        return int(power.group(1)) if power else int(re.match(r"\d+", text).group(0))

    table = {row[0]: row[1 + column] for row in rows}
    return {
        "WORD_BITS": number(table["Coefficient word"]),
        "LANES": number(table["Lanes"]),
        "BANKS": number(table["Banks"]),
        "LOG_N_MAX": number(table["Largest N"]),
        "RESCALE": int(table["rescale"] == "built"),
        "ROWS": number(table["Scratchpad rows"]),
        "PRIMES": number(table["Primes per set"]),
        "SETS": number(table["Resident sets"]),
    }


@cocotb.test()
async def test_header_matches_rtl(dut):
    values = header_values()
    sections = rst_sections(SPEC.read_text())
    registers = spec_registers(sections)
    env = CsrEnv(dut, seed=41)
    await env.start()

    build = spec_build(sections, val(dut.cfg_sel))
    fixed = {"ID": values["RP_ID_VALUE"], "VERSION": values["RP_VERSION_VALUE"]}
    got_build = await env.rd(values["RP_REG_BUILD"])
    got_geometry = await env.rd(values["RP_REG_GEOMETRY"])
    for field in ("WORD_BITS", "LANES", "BANKS", "LOG_N_MAX", "RESCALE"):
        mask, shift = values[f"RP_BUILD_{field}_MASK"], values[f"RP_BUILD_{field}_SHIFT"]
        assert (got_build & mask) >> shift == build[field], f"BUILD.{field}"
    for field in ("ROWS", "PRIMES", "SETS"):
        mask, shift = values[f"RP_GEOMETRY_{field}_MASK"], values[f"RP_GEOMETRY_{field}_SHIFT"]
        assert (got_geometry & mask) >> shift == build[field], f"GEOMETRY.{field}"
    assert got_build & ~sum(values[f"RP_BUILD_{f}_MASK"] for f in ("WORD_BITS", "LANES", "BANKS", "LOG_N_MAX",
                                                                     "RESCALE")) & 0xFFFFFFFF == 0
    assert got_geometry & ~sum(values[f"RP_GEOMETRY_{f}_MASK"] for f in ("ROWS", "PRIMES", "SETS")) & 0xFFFFFFFF == 0

    # reset values: fixed registers, 0 for the rest but the running counters
    for name in sorted(k[len("RP_REG_"):] for k in values if k.startswith("RP_REG_") and "(" not in k):
        addr = values[f"RP_REG_{name}"]
        got = await env.rd(addr)
        if name in fixed:
            assert got == fixed[name], name
        elif name in ("BUILD", "GEOMETRY"):
            continue
        elif name.startswith(("TIME_", "PERF_CYCLES_")):
            assert name.endswith("_HI") or got > 0, name
        else:
            assert got == 0, f"{name} resets to {got:#x}"
    for s in range(8):
        assert await env.rd(values[f"RP_REG_SET_INFO({s})"]) == 0

    # the bits that RW registers keep are exactly the header's fields
    for name, (offset, fields, fixed_value, access) in registers.items():
        if access != "RW":
            continue
        masks = [values[f"RP_{name}_{f}_MASK"] for _, _, f in fields if f is not None]
        keep = sum(masks) if masks else 0xFFFFFFFF
        if name == "CTRL":
            keep &= ~values["RP_CTRL_RESUME_MASK"]
        await env.wr(offset, 0xFFFFFFFF)
        got = await env.rd(offset)
        await env.wr(offset, 0)
        assert got == keep, f"{name}: RTL keeps {got:#x}, header fields {keep:#x}"
