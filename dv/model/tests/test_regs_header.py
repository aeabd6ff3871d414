import os
import re

import pytest

from orcmodel import desc

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
HEADER = os.path.join(ROOT, "sw", "hw_orc_regs.h")
INTERFACE = os.path.join(ROOT, "doc", "interface.rst")
REGS_VH = os.path.join(ROOT, "rtl", "include", "hw_regs.vh")


# header parsing
def header_macros():
    macros = {}
    text = open(HEADER).read().replace("\\\n", " ")
    for line in text.splitlines():
        found = re.match(r"#define\s+(\w+)(\(([\w\s,]*)\))?\s+(.+)$", line)
        if found is None:
            continue
        name, _, params, body = found.groups()
        macros[name] = ([item.strip() for item in params.split(",")] if params is not None else None, body.strip())
    return macros


def header_structs():
    structs = {}
    for name, body in re.findall(r"struct\s+(\w+)\s*\{([^}]*)\}", open(HEADER).read()):
        members = []
        for member in re.findall(r"uint32_t\s+(\w+)(?:\[(\d+)\])?;", body):
            members += [member[0]] * int(member[1] or 1)
        structs[name] = members
    return structs


MACROS = header_macros()
STRUCTS = header_structs()


def evaluate(name, *arguments):
    # the header is plain C integer arithmetic, so it evaluates as Python once the casts and
    # unsigned suffixes are gone
    params, body = MACROS[name]
    assert (params is None and not arguments) or len(params) == len(arguments), f"{name} takes {params}"
    for param, value in zip(params or (), arguments):
        body = re.sub(rf"\b{param}\b", str(value), body)
    for other in sorted(MACROS, key=len, reverse=True):
        if other != name and MACROS[other][0] is None and re.search(rf"\b{other}\b", body):
            body = re.sub(rf"\b{other}\b", str(evaluate(other)), body)
    body = body.replace("(uint32_t)", "")
    body = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)u\b", r"\1", body)
    assert re.fullmatch(r"[\s0-9a-fA-Fx()+\-*<>&|~]*", body), f"{name} holds more than arithmetic: {body}"
    return eval(body, {"__builtins__": {}}) & 0xFFFF_FFFF


def field_of(name, position=0, arity=1):
    # bit range that an extracting or placing macro covers, as (msb, lsb)
    def apply(value):
        arguments = [0] * arity
        arguments[position] = value
        return evaluate(name, *arguments)
    if re.search(r"\(\w+\)\s*>>", MACROS[name][1]):
        bits = [bit for bit in range(32) if apply(1 << bit)]
        assert apply(1 << bits[0]) == 1, f"{name} does not shift its field down to bit 0"
    else:
        bits = [bit for bit in range(32) if apply(0xFFFF_FFFF) >> bit & 1]
    assert bits == list(range(bits[0], bits[-1] + 1)), f"{name} covers the bits {bits}"
    return bits[-1], bits[0]


def bit_of(name):
    value = evaluate(name)
    assert value and value & (value - 1) == 0, f"{name} is {value:#x}, not one bit"
    return value.bit_length() - 1


# document parsing
def rst_tables(heading):
    text = open(INTERFACE).read()
    start = text.index(f"\n{heading}\n")
    following = re.search(r"\n[^\n]+\n-{3,}\n", text[start + len(heading) + 2:])
    section = text[start:start + len(heading) + 2 + following.start()] if following else text[start:]
    tables = []
    for block in re.split(r"\.\. list-table::", section)[1:]:
        rows = []
        for line in block.splitlines():
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
            elif line.strip() and not line.startswith("   :") and rows:
                break
        tables.append(rows[1:])
    return tables


def doc_number(text):
    return int(text.replace("_", ""), 16)


def doc_range(text):
    # "[7:4]" or "[3]" as (msb, lsb)
    found = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    msb = int(found.group(1))
    return msb, int(found.group(2) or msb)


def doc_fields(cell):
    found = re.findall(r"(\[\d+(?::\d+)?\])\s+(``\w+``|[a-z][a-z ]*[a-z])", cell)
    return {name.strip("`"): doc_range(bits) for bits, name in found}


REGISTERS = {row[1].strip("`"): row for row in rst_tables("Register map")[0]}
DESCRIPTOR = rst_tables("Descriptor")[0]
RECORD = rst_tables("Completion record")[0]
ERRORS = rst_tables("Errors")[0]


# registers
def test_register_offsets_match():
    named = {name: row for name, row in REGISTERS.items() if name != "ring"}
    assert len(named) == 14, f"the register table lists {sorted(named)}"
    for name, row in named.items():
        assert evaluate(f"HW_ORC_{name}") == doc_number(row[0]), f"HW_ORC_{name} against offset {row[0]}"
    extra = {name[7:] for name, (params, _) in MACROS.items()
             if params is None and re.fullmatch(r"HW_ORC_[A-Z_]+", name) and 0 <= evaluate(name) < 0x400
             and evaluate(name) % 4 == 0 and name[7:] in [reg.name for reg in desc.Reg]}
    assert extra <= set(named), f"header offsets without a register in the document: {extra - set(named)}"


def test_ring_window_matches():
    low, high = (doc_number(part) for part in REGISTERS["ring"][0].split(" to "))
    assert evaluate("HW_ORC_RING_BASE") == low
    assert evaluate("HW_ORC_RING_SLOTS") == 16 and evaluate("HW_ORC_RING_SLOT_BYTES") == 64
    assert low + evaluate("HW_ORC_RING_SLOTS") * evaluate("HW_ORC_RING_SLOT_BYTES") == high + 1
    for slot, word in ((0, 0), (0, 15), (1, 0), (7, 9), (15, 15)):
        assert evaluate("HW_ORC_RING_WORD", slot, word) == 0x400 + 64 * slot + 4 * word


def test_constant_values_match():
    assert evaluate("HW_ORC_ID_VALUE") == doc_number(REGISTERS["ID"][3])
    assert evaluate("HW_ORC_VERSION_VALUE") == doc_number(REGISTERS["VERSION"][3])
    assert evaluate("HW_ORC_ID_VALUE") == desc.ID_VALUE


def test_cap_fields_match():
    cell = REGISTERS["CAP"][3]
    assert "[0] inflate built" in cell and "[1] filter built" in cell
    assert bit_of("HW_ORC_CAP_INF") == 0 and bit_of("HW_ORC_CAP_FLT") == 1
    for macro, text in (("HW_ORC_CAP_SLOTS", "job slots"), ("HW_ORC_CAP_ENGINES", "engines"),
                        ("HW_ORC_CAP_RING", "ring slots")):
        found = re.search(r"(\[\d+:\d+\])\s+" + text, cell)
        assert found, f"CAP has no field '{text}'"
        assert field_of(macro) == doc_range(found.group(1)), f"{macro} against CAP {found.group(1)} {text}"
    ring = int(re.search(r"ring slots \((\d+)\)", cell).group(1))
    assert ring == evaluate("HW_ORC_RING_SLOTS")


def test_control_and_status_fields_match():
    assert doc_fields(REGISTERS["CTRL"][3]) == {"ENABLE": (0, 0)}
    assert bit_of("HW_ORC_CTRL_ENABLE") == 0
    fields = doc_fields(REGISTERS["STATUS"][3])
    assert fields["IDLE"] == (bit_of("HW_ORC_STATUS_IDLE"),) * 2
    assert fields["ABORTING"] == (bit_of("HW_ORC_STATUS_ABORTING"),) * 2
    assert fields["job slots in use"] == field_of("HW_ORC_STATUS_BUSY")


def test_abort_fields_match():
    cell = REGISTERS["ABORT"][3]
    assert re.search(r"\[3:0\] ring index", cell) and re.search(r"\[31\] abort all", cell)
    assert field_of("HW_ORC_ABORT_INDEX") == (3, 0)
    assert bit_of("HW_ORC_ABORT_ALL") == 31


def test_irq_bits_match():
    fields = doc_fields(REGISTERS["IRQ_STATUS"][3])
    assert len(fields) == 6, f"IRQ_STATUS fields {fields}"
    for name, (msb, lsb) in fields.items():
        assert msb == lsb == bit_of(f"HW_ORC_IRQ_{name}"), f"HW_ORC_IRQ_{name} against [{msb}]"
        assert desc.Irq[name] == 1 << lsb
    assert "same bits as ``IRQ_STATUS``" in REGISTERS["IRQ_ENABLE"][3]


@pytest.mark.parametrize("name", ["GLOBAL_ERR", "ABORT_INFO"])
def test_info_fields_match(name):
    cell = REGISTERS[name][3]
    assert cell.startswith("[0] valid, [7:4] ring index"), f"{name}: {cell}"
    assert bit_of("HW_ORC_INFO_VALID") == 0
    assert field_of("HW_ORC_INFO_INDEX") == (7, 4)


def test_access_types():
    access = {name: row[2] for name, row in REGISTERS.items()}
    assert access == {"ID": "RO", "VERSION": "RO", "CAP": "RO", "CTRL": "RW", "STATUS": "RO", "RING_TAIL": "RW",
                      "RING_HEAD": "RO", "RING_DONE": "RO", "ABORT": "WO", "IRQ_STATUS": "RW1C",
                      "IRQ_ENABLE": "RW", "GLOBAL_ERR": "RW1C", "ECC_COUNT": "RO", "ABORT_INFO": "RW1C",
                      "ring": "RW"}


def test_design_offsets_match():
    found = dict(re.findall(r"localparam REG_(\w+) = 12'h([0-9a-fA-F]+);", open(REGS_VH).read()))
    for name, row in REGISTERS.items():
        if name != "ring":
            assert int(found[name], 16) == doc_number(row[0]), f"REG_{name} against offset {row[0]}"
    assert int(found["RING_BASE"], 16) == 0x400 and int(found["RING_LIMIT"], 16) == 0x7FF


# descriptor
DESCRIPTOR_MEMBERS = [
    ("stream_lo", "stream address [31:0]"), ("control", "stream address [39:32]"), ("stream_len", "stream length"),
    ("chunk_limit", "chunk-size limit"), ("count", "expected value count"), ("out_capacity", "output capacity"),
    ("out_lo", "output address [31:6]"), ("bitmap_in_lo", "bitmap-in address"),
    ("bitmap_out_lo", "bitmap-out address"), ("record_lo", "record address"), ("addr_hi", "address bits [39:32]"),
    ("reserved", "reserved"), ("bound_a_lo", "bound A"), ("bound_a_hi", "bound A"), ("bound_b_lo", "bound B"),
    ("bound_b_hi", "bound B"),
]


def descriptor_rows(word):
    return [row for row in DESCRIPTOR if str(word) in re.split(r",\s*", row[0])]


def test_descriptor_layout_matches():
    assert [member for member, _ in DESCRIPTOR_MEMBERS] == STRUCTS["hw_orc_desc"]
    for word, (member, text) in enumerate(DESCRIPTOR_MEMBERS):
        rows = descriptor_rows(word)
        assert any(text in " ".join(row[1:]) for row in rows), f"descriptor word {word} ({member}): {rows}"


def test_control_word_matches():
    arguments = ["stream address [39:32]", "codec", "output width", "signed", "bitmap-out enable", "filter mode",
                 "operator A", "operator B"]
    rows = descriptor_rows(1)
    for position, text in enumerate(arguments):
        row = next(row for row in rows if row[2].startswith(text))
        bits = tuple(int(part) for part in row[1].split(":")) if ":" in row[1] else (int(row[1]),) * 2
        assert field_of("HW_ORC_CONTROL", position, len(arguments)) == bits, f"HW_ORC_CONTROL {text} against {row}"


def coding(row):
    return {name.strip(): int(value) for value, name in re.findall(r"(\d+) ([^,]+)", row[2].split(":", 1)[1])}


def test_descriptor_codings_match():
    rows = descriptor_rows(1)
    by_field = {row[2].split(":")[0]: row for row in rows if ":" in row[2]}
    codecs = coding(by_field["codec"])
    assert codecs == {"none": evaluate("HW_ORC_CODEC_NONE"), "zlib": evaluate("HW_ORC_CODEC_ZLIB")}
    widths = coding(by_field["output width"])
    for bits in (8, 16, 32, 64):
        assert widths[f"{bits}-bit"] == evaluate(f"HW_ORC_WIDTH_{bits}")
    modes = coding(by_field["filter mode"])
    assert modes == {"none": evaluate("HW_ORC_MODE_NONE"), "predicate": evaluate("HW_ORC_MODE_PRED"),
                     "bitmap": evaluate("HW_ORC_MODE_BITMAP"),
                     "predicate AND bitmap": evaluate("HW_ORC_MODE_PRED_BITMAP")}
    operators = coding(by_field["operator A"])
    names = {"<": "LT", "<=": "LE", ">": "GT", ">=": "GE", "==": "EQ", "!=": "NE"}
    assert {names[symbol]: value for symbol, value in operators.items()} == \
        {name: evaluate(f"HW_ORC_OP_{name}") for name in names.values()}


# completion record
RECORD_MEMBERS = ["status", "err_offset", "dec_offset_lo", "dec_offset_hi", "values", "rows", "out_bytes",
                  "bitmap_bytes", "ecc_fixed"] + ["reserved"] * 7
RECORD_TEXT = ["ring index", "error stream offset", "error decoded offset", "error decoded offset",
               "values decoded", "rows selected", "output bytes written", "bitmap bytes written",
               "corrected staging errors"]


def test_record_layout_matches():
    assert STRUCTS["hw_orc_record"] == RECORD_MEMBERS
    for word, text in enumerate(RECORD_TEXT):
        rows = [row for row in RECORD if re.split(r",\s*", row[0])[0] == str(word)
                or str(word) in re.split(r",\s*", row[0])]
        assert any(text in row[2] for row in rows), f"record word {word}: {rows}"
    assert any(row[0] == "9 to 15" and row[2] == "zero" for row in RECORD)


def test_record_word0_matches():
    rows = {row[2].split(":")[0].split(" (")[0].split(",")[0]: row for row in RECORD if row[0] == "0"}
    assert field_of("HW_ORC_REC_INDEX") == doc_range(f"[{rows['ring index'][1]}]")
    assert field_of("HW_ORC_REC_STATUS") == doc_range(f"[{rows['status'][1]}]")
    assert field_of("HW_ORC_REC_CODE") == doc_range(f"[{rows['error code'][1]}]")
    assert bit_of("HW_ORC_REC_VALID") == int(rows["1"][1])
    statuses = {name: int(value) for value, name in re.findall(r"(\d+) (\w+)", rows["status"][2])}
    assert statuses == {"done": evaluate("HW_ORC_STATUS_DONE"), "error": evaluate("HW_ORC_STATUS_ERROR"),
                        "aborted": evaluate("HW_ORC_STATUS_ABORTED")}


def test_error_codes_match():
    listed = {}
    for row in ERRORS:
        name = row[1].strip("`")
        if name == "INF_*":
            low, high = (doc_number(part) for part in row[0].split(" to "))
            assert (evaluate("HW_ORC_ERR_INF_FIRST"), evaluate("HW_ORC_ERR_INF_LAST")) == (low, high)
            continue
        listed[name] = doc_number(row[0])
        assert evaluate(f"HW_ORC_ERR_{name}") == listed[name], f"HW_ORC_ERR_{name} against {row[0]}"
        assert desc.Err[name] == listed[name]
    in_header = {name[11:] for name in MACROS if name.startswith("HW_ORC_ERR_")} - {"INF_FIRST", "INF_LAST"}
    assert in_header == set(listed), f"error names only in one of the two: {in_header ^ set(listed)}"
