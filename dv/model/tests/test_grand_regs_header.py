# =============================================================================
# test_grand_regs_header.py : ORBGRAND register header against spec and model
# =============================================================================

import re
from pathlib import Path

import pytest

from model import registers
from model.grand import block as blk
from test_regs_header import spec_fields

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "hdo_grand_regs.h"
SPEC = ROOT / "doc" / "grand_interface.rst"

REGISTER_COUNT = 21
STATUS_ROWS = 12
ACCESS_TYPES = {"RO", "WO", "RW", "RO/W1C", "RO/WC", "W1C"}

# Cause names of the specification and their header and model suffixes
CAUSE_NAMES = {
    "Aborted": "ABORTED",
    "Frame length": "LENGTH",
    "Configuration": "CONFIG",
    "Code memory": "CODE_MEM",
}

# Model masks of register fields, by register and field
MODEL_MASKS = {
    ("CONFIG", "SAT_LIMIT"): blk.CONFIG_MASK,
    ("MEM_CMD", "WRITE"): blk.CMD_WRITE,
    ("MEM_CMD", "READ"): blk.CMD_READ,
    ("ECC_LOG", "UNCORRECTABLE"): blk.ECC_LOG_UNCORRECTABLE,
    ("ECC_LOG", "VALID"): blk.ECC_LOG_VALID,
}
MODEL_REGISTER_MASKS = {
    "CONFIG": blk.CONFIG_MASK,
    "SLOT0_GEOM": blk.GEOM_MASK,
    "SLOT1_GEOM": blk.GEOM_MASK,
    "MEM_ADDR": blk.MEM_ADDR_MASK,
    "IRQ_STATUS": blk.IRQ_MASK,
    "IRQ_ENABLE": blk.IRQ_MASK,
}

RULER = re.compile(r"=+(?: +=+)+$")
HEADING = re.compile(r"\d+(?:\.\d+)? \S")


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
def read_header():
    """Constant defines, slot offset macros and every define line not understood."""
    defines = {}
    macros = {}
    unparsed = []
    for line in HEADER.read_text().splitlines():
        if not line.startswith("#define"):
            continue
        constant = re.match(r"#define\s+(HDG_[A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+|\d+)(?:u|ull)\s*$", line)
        macro = re.match(
            r"#define\s+(HDG_[A-Z0-9_]+)\(slot\)\s+"
            r"\((0x[0-9A-Fa-f]+)u \+ (0x[0-9A-Fa-f]+)u \* \(slot\)\)\s*$",
            line,
        )
        if constant and constant.group(1) not in defines:
            defines[constant.group(1)] = int(constant.group(2), 0)
        elif macro and macro.group(1) not in macros:
            base, stride = int(macro.group(2), 16), int(macro.group(3), 16)
            macros[macro.group(1)] = lambda slot, base=base, stride=stride: base + stride * slot
        elif line.split()[1:] != ["HDO_GRAND_REGS_H"]:
            unparsed.append(line)
    return defines, macros, unparsed


DEFINES, MACROS, UNPARSED = read_header()


def header_prefix(name):
    """Field prefix in the header, shared by both slots and both IRQ registers."""
    name = re.sub(r"^SLOT[01]_", "SLOT_", name)
    if name in ("IRQ_STATUS", "IRQ_ENABLE"):
        return "HDG_IRQ"
    return f"HDG_{name}"


# -----------------------------------------------------------------------------
# Specification
# -----------------------------------------------------------------------------
SPEC_LINES = SPEC.read_text().splitlines()


def spec_section(title):
    """Lines of one numbered section, up to the next underlined heading."""
    if title not in SPEC_LINES:
        raise ValueError(f"no section {title!r} in {SPEC.name}")
    start = SPEC_LINES.index(title) + 2
    body = []
    for index in range(start, len(SPEC_LINES)):
        line = SPEC_LINES[index]
        following = SPEC_LINES[index + 1] if index + 1 < len(SPEC_LINES) else ""
        if HEADING.match(line) and re.fullmatch(r"[=-]{3,}", following):
            break
        body.append(line)
    return body


def spec_table(title, index=0):
    """Body rows of one simple table of a section, continuation lines joined."""
    lines = spec_section(title)
    rulers = [number for number, line in enumerate(lines) if RULER.match(line)]
    if len(rulers) < 3 * (index + 1):
        raise ValueError(f"no table {index} in section {title!r}")
    top, middle, bottom = rulers[3 * index : 3 * index + 3]
    starts = [column.start() for column in re.finditer(r"=+", lines[top])]
    ends = [column.end() for column in re.finditer(r"=+", lines[top])]
    rows = []
    for line in lines[middle + 1 : bottom]:
        if not line.strip():
            continue
        gaps = "".join(line[end:start] for end, start in zip(ends, starts[1:]))
        if gaps.strip():
            raise ValueError(f"cell runs over its column in {title!r}: {line!r}")
        cells = [line[start:end].strip() for start, end in zip(starts, starts[1:] + [None])]
        if not cells[0] and rows:
            rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
        else:
            rows.append(cells)
    return rows


def spec_registers():
    rows = []
    for offset, name, access, reset, content in spec_table("7.1 Map"):
        rows.append({"name": name, "offset": int(offset, 16), "access": access,
                     "reset": int(reset, 0), "content": content})
    return rows


REGISTERS = spec_registers()
BY_NAME = {row["name"]: row for row in REGISTERS}


def register_fields(row):
    """Fields of a register, following "as X" to the register it refers to."""
    same = re.search(r"\bas ([A-Z][A-Z0-9_]+)$", row["content"])
    if same:
        return spec_fields(BY_NAME[same.group(1)]["content"])
    return spec_fields(row["content"])


def bit_mask(bits):
    high, _, low = bits.partition(":")
    high, low = int(high), int(low or high)
    return ((1 << (high + 1)) - 1) ^ ((1 << low) - 1)


def status_fields():
    """Status word rows as (name, mask), reserved bits named by a dash."""
    return [(field, bit_mask(bits)) for bits, field, _ in spec_table("4.2 Status word")]


def status_meaning(name):
    return next(meaning for _, field, meaning in spec_table("4.2 Status word") if field == name)


def shift_of(mask):
    return (mask & -mask).bit_length() - 1


def model_offset(name):
    slot = re.fullmatch(r"SLOT([01])_(CTRL|GEOM)", name)
    if slot:
        return getattr(blk, f"SLOT_{slot.group(2)}")[int(slot.group(1))]
    return getattr(blk, name)


def whole_mask(row):
    fields = register_fields(row)
    return sum(fields.values()) if fields else registers.MASK32


# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------
def test_header_is_read():
    assert not UNPARSED
    assert len([name for name in DEFINES if name.endswith("_OFFSET")]) == REGISTER_COUNT
    assert set(MACROS) == {"HDG_SLOT_CTRL_OFFSET", "HDG_SLOT_GEOM_OFFSET"}


def test_tables_are_read():
    assert len(REGISTERS) == REGISTER_COUNT
    assert {"ID", "SLOT1_GEOM", "ECC_LOG", "IRQ_ENABLE"} <= set(BY_NAME)
    assert len(status_fields()) == STATUS_ROWS
    assert len(spec_table("9.1 Error causes")) == len(CAUSE_NAMES)
    assert len(spec_table("8 Interrupt")) == 5
    assert len(spec_table("3.2 Job word")) == 4
    assert {row["access"] for row in REGISTERS} <= ACCESS_TYPES
    assert sum(len(register_fields(row)) for row in REGISTERS) == 33


# -----------------------------------------------------------------------------
# Offsets and reset values
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("row", REGISTERS, ids=lambda row: row["name"])
def test_offsets_agree(row):
    assert DEFINES[f"HDG_{row['name']}_OFFSET"] == row["offset"]
    assert model_offset(row["name"]) == row["offset"]
    slot = re.fullmatch(r"SLOT([01])_(CTRL|GEOM)", row["name"])
    if slot:
        assert MACROS[f"HDG_SLOT_{slot.group(2)}_OFFSET"](int(slot.group(1))) == row["offset"]
    else:
        assert getattr(blk.REGISTER_MAP, row["name"].lower(), row["offset"]) == row["offset"]


def test_header_has_no_other_offsets():
    names = {f"HDG_{row['name']}_OFFSET" for row in REGISTERS}
    assert {name for name in DEFINES if name.endswith("_OFFSET")} == names


def test_model_maps_exactly_these_offsets():
    offsets = {row["offset"] for row in REGISTERS}
    assert set(blk.MAPPED) == offsets
    assert set(blk.REGISTER_MAP.mapped) == offsets

    width = next(int(row[2]) for row in spec_table("2 Ports") if row[0] == "paddr")
    model = blk.Block()
    unmapped = [addr for addr in range(0, 1 << width, 4) if addr not in offsets]
    assert len(unmapped) == (1 << width) // 4 - REGISTER_COUNT
    for addr in unmapped:
        assert model.read(addr) == (0, True), hex(addr)
        assert model.write(addr, registers.MASK32), hex(addr)


@pytest.mark.parametrize("row", REGISTERS, ids=lambda row: row["name"])
def test_reset_values_agree(row):
    assert blk.Block().read(row["offset"]) == (row["reset"], False)
    if f"HDG_{row['name']}_RESET" in DEFINES:
        assert DEFINES[f"HDG_{row['name']}_RESET"] == row["reset"]
    else:
        assert row["reset"] == 0


def test_header_resets_name_registers():
    names = {f"HDG_{row['name']}_RESET" for row in REGISTERS}
    assert {name for name in DEFINES if name.endswith("_RESET")} <= names
    assert blk.REGISTER_MAP.config_reset == blk.CONFIG_RESET == BY_NAME["CONFIG"]["reset"]


def test_id_value():
    row = BY_NAME["ID"]
    release = re.search(r"release \((\d+)\.(\d+)\)", row["content"])
    assert '[31:8] "HDG" in ASCII' in row["content"] and release
    major, minor = int(release.group(1)), int(release.group(2))
    assert row["reset"] == (int.from_bytes(b"HDG", "big") << 8) | (major << 4) | minor
    assert blk.ID_VALUE == blk.REGISTER_MAP.id_value == row["reset"]


# -----------------------------------------------------------------------------
# Register fields
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("row", [row for row in REGISTERS if register_fields(row)],
                         ids=lambda row: row["name"])
def test_fields_agree(row):
    prefix = header_prefix(row["name"])
    for field, mask in register_fields(row).items():
        assert DEFINES[f"{prefix}_{field}_MASK"] == mask, field
        assert DEFINES[f"{prefix}_{field}_SHIFT"] == shift_of(mask), field
        if (row["name"], field) in MODEL_MASKS:
            assert MODEL_MASKS[row["name"], field] == mask, field


def test_header_has_no_other_fields():
    expected = set()
    for row in REGISTERS:
        for field in register_fields(row):
            expected |= {f"{header_prefix(row['name'])}_{field}_{kind}" for kind in ("MASK", "SHIFT")}
    for field, _ in status_fields():
        if field != "—":
            expected |= {f"HDG_RESULT_{field}_{kind}" for kind in ("MASK", "SHIFT")}
    assert {name for name in DEFINES if name.endswith(("_MASK", "_SHIFT"))} == expected


@pytest.mark.parametrize("name", sorted(MODEL_REGISTER_MASKS))
def test_model_register_masks(name):
    assert MODEL_REGISTER_MASKS[name] == whole_mask(BY_NAME[name])


def test_model_field_decoders():
    geom = register_fields(BY_NAME["SLOT0_GEOM"])
    assert blk.Slot(geom=geom["N"]).n == geom["N"] >> shift_of(geom["N"])
    assert blk.Slot(geom=geom["R"]).r == geom["R"] >> shift_of(geom["R"])
    assert blk.Slot(geom=geom["R"]).n == blk.Slot(geom=geom["N"]).r == 0
    assert blk.geom_word(1, 0) == 1 << shift_of(geom["N"])
    assert blk.geom_word(0, 1) == 1 << shift_of(geom["R"])

    address = register_fields(BY_NAME["MEM_ADDR"])
    model = blk.Block()
    model.mem_addr = address["COLUMN"]
    assert (model.mem_slot, model.mem_position) == (0, 0xFF)
    model.mem_addr = address["SLOT"]
    assert (model.mem_slot, model.mem_position) == (1, 0)

    model.config = register_fields(BY_NAME["CONFIG"])["SAT_LIMIT"]
    assert model.sat_limit == 0x1FF


def test_model_logs_ecc_fields():
    fields = register_fields(BY_NAME["ECC_LOG"])
    model = blk.Block()
    model.log_row([blk.EccEvent(slot=1, position=255, syndrome=0x7F, uncorrectable=True)])
    assert model.ecc_log == sum(fields.values())
    model.ecc_log = 0
    model.log_row([blk.EccEvent(slot=0, position=0, syndrome=0, uncorrectable=False)])
    assert model.ecc_log == fields["VALID"]


def test_interrupt_sources_agree():
    bits = register_fields(BY_NAME["IRQ_STATUS"])
    assert [row[0] for row in spec_table("8 Interrupt")] == list(bits)
    for name, mask in bits.items():
        assert getattr(blk, f"IRQ_{name}") == mask, name
        assert DEFINES[f"HDG_IRQ_{name}_MASK"] == mask, name
    assert blk.IRQ_MASK == sum(bits.values())


def test_field_ranges_fit():
    geom = register_fields(BY_NAME["SLOT0_GEOM"])
    text = " ".join(spec_section("3.4 Frame errors"))
    valid = re.search(r"valid when (\d+) ≤ n ≤ (\d+), 1 ≤ r ≤ (\d+)", text)
    assert valid
    assert (blk.NMIN, blk.NMAX, blk.RMAX) == tuple(int(value) for value in valid.groups())
    assert geom["N"] >> shift_of(geom["N"]) >= blk.NMAX
    assert geom["R"] >> shift_of(geom["R"]) >= blk.RMAX

    column = register_fields(BY_NAME["MEM_ADDR"])["COLUMN"]
    assert column >> shift_of(column) == blk.NMAX - 1
    assert register_fields(BY_NAME["ECC_LOG"])["COLUMN"] >> 8 == blk.NMAX - 1
    sat_limit = register_fields(BY_NAME["CONFIG"])["SAT_LIMIT"]
    assert sat_limit >> shift_of(sat_limit) >= blk.NMAX


# -----------------------------------------------------------------------------
# Access types in the model
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("row", [row for row in REGISTERS if row["access"] == "RW"],
                         ids=lambda row: row["name"])
def test_read_write_registers(row):
    model = blk.Block()
    assert not model.write(row["offset"], registers.MASK32)
    assert model.read(row["offset"]) == (whole_mask(row), False)
    assert not model.write(row["offset"], 0)
    assert model.read(row["offset"]) == (0, False)


@pytest.mark.parametrize("row", [row for row in REGISTERS if row["access"] == "RO"],
                         ids=lambda row: row["name"])
def test_read_only_registers(row):
    model = blk.Block()
    assert not model.write(row["offset"], registers.MASK32)
    assert model.read(row["offset"]) == (row["reset"], False)


@pytest.mark.parametrize("row", [row for row in REGISTERS if row["access"] == "WO"],
                         ids=lambda row: row["name"])
def test_write_only_registers(row):
    model = blk.Block()
    model.write(row["offset"], 1)
    assert model.read(row["offset"]) == (0, False)


@pytest.mark.parametrize("row", [row for row in REGISTERS if row["access"] == "RO/WC"],
                         ids=lambda row: row["name"])
def test_write_clears_counters(row):
    model = blk.Block()
    attribute = blk.REGISTER_MAP.counters()[row["offset"]]
    setattr(model, attribute, 0x1234)
    assert not model.write(row["offset"], registers.MASK32, strb=0)
    assert model.read(row["offset"]) == (0x1234, False)
    assert not model.write(row["offset"], 0, strb=0x8)
    assert model.read(row["offset"]) == (0, False)


def test_counter_limits():
    text = " ".join(spec_section("7.1 Map"))
    saturating = re.search(r"ECC_UNCORRECTABLE are 16 bits wide and saturate at (0x[0-9A-F]+)", text)
    wrapping = re.search(r"BEATS_DISCARDED are 32 bits wide and wrap from (0x[0-9A-F]+) to 0", text)
    assert saturating and wrapping
    assert registers.COUNTER16_MAX == int(saturating.group(1), 16)
    assert registers.MASK32 == int(wrapping.group(1), 16)

    model = blk.Block()
    model.ecc_corrected = model.ecc_uncorrectable = registers.COUNTER16_MAX
    model.count_ecc_event(False)
    model.count_ecc_event(True)
    assert model.read(blk.ECC_CORRECTED)[0] == model.read(blk.ECC_UNCORRECTABLE)[0] == 0xFFFF
    model.results_count = model.errors = registers.MASK32
    model.count_result(blk.error_result(blk.JobWord(0, 0, 0), blk.CAUSE_LENGTH))
    assert model.read(blk.RESULTS)[0] == model.read(blk.ERRORS)[0] == 0


def test_write_one_to_clear():
    assert {row["name"] for row in REGISTERS if "W1C" in row["access"]} == {"ECC_LOG", "IRQ_STATUS"}

    model = blk.Block()
    model.irq_status = blk.IRQ_MASK
    for bit in register_fields(BY_NAME["IRQ_STATUS"]).values():
        model.write(blk.IRQ_STATUS, bit)
        assert model.read(blk.IRQ_STATUS)[0] == model.irq_status
        assert not model.irq_status & bit
    assert model.irq_status == 0

    fields = register_fields(BY_NAME["ECC_LOG"])
    model.ecc_log = sum(fields.values())
    assert not model.write(blk.ECC_LOG, registers.MASK32 ^ fields["VALID"])
    assert model.read(blk.ECC_LOG)[0] == sum(fields.values())
    assert not model.write(blk.ECC_LOG, fields["VALID"])
    assert model.read(blk.ECC_LOG)[0] == sum(fields.values()) ^ fields["VALID"]


def test_header_names_write_one_to_clear():
    comments = re.findall(r"/\* ([A-Z][A-Z0-9_]*) \([^)]*write 1 to clear\)", HEADER.read_text())
    assert set(comments) == {row["name"] for row in REGISTERS if "W1C" in row["access"]}


# -----------------------------------------------------------------------------
# Result status word and codes
# -----------------------------------------------------------------------------
def test_status_word_covers_64_bits():
    masks = [mask for _, mask in status_fields()]
    assert sum(masks) == (1 << 64) - 1
    assert all(not first & second for index, first in enumerate(masks) for second in masks[index + 1 :])


@pytest.mark.parametrize("field, mask", [item for item in status_fields() if item[0] != "—"],
                         ids=[field for field, _ in status_fields() if field != "—"])
def test_status_fields_agree(field, mask):
    assert DEFINES[f"HDG_RESULT_{field}_MASK"] == mask
    assert DEFINES[f"HDG_RESULT_{field}_SHIFT"] == shift_of(mask)
    values = {"tag": 0, "slot": 0, "outcome": 0, field.lower(): mask >> shift_of(mask)}
    assert blk.Result(**values).status() == mask


def test_status_ranges_fit():
    fields = dict(status_fields())
    saturated = re.fullmatch(r"Saturated symbols in the frame, 0 to (\d+)", status_meaning("SATURATED"))
    assert saturated and int(saturated.group(1)) == blk.NMAX
    assert fields["SATURATED"] >> shift_of(fields["SATURATED"]) >= blk.NMAX
    assert fields["LW"] >> shift_of(fields["LW"]) >= blk.LIM_MAX

    # largest Hamming weight within LIM_MAX: ranks 1 to 15 sum to 120
    assert fields["HW"] >> shift_of(fields["HW"]) >= 15


def test_outcome_codes_agree():
    listed = re.findall(r"(\d+) (\w+)", status_meaning("OUTCOME"))
    codes = {name.upper(): int(code) for code, name in listed}
    assert len(codes) == 4
    outcome = dict(status_fields())["OUTCOME"]
    for name, code in codes.items():
        assert DEFINES[f"HDG_OUTCOME_{name}"] == code, name
        assert getattr(blk, f"OUTCOME_{name}") == code, name
        assert code <= outcome >> shift_of(outcome)
    defined = {name for name in DEFINES if name.startswith("HDG_OUTCOME_")}
    assert defined == {f"HDG_OUTCOME_{name}" for name in codes}


def test_cause_codes_agree():
    codes = {"NONE": 0}
    assert "0 when none" in status_meaning("CAUSE")
    for code, cause, _ in spec_table("9.1 Error causes"):
        codes[CAUSE_NAMES[cause]] = int(code)
    assert len(set(codes.values())) == len(CAUSE_NAMES) + 1
    cause_field = dict(status_fields())["CAUSE"]
    for name, code in codes.items():
        assert DEFINES[f"HDG_CAUSE_{name}"] == code, name
        assert getattr(blk, f"CAUSE_{name}") == code, name
        assert code <= cause_field >> shift_of(cause_field)
    defined = {name for name in DEFINES if name.startswith("HDG_CAUSE_")}
    assert defined == {f"HDG_CAUSE_{name}" for name in codes}


def test_job_word_agrees():
    fields = {name: bit_mask(bits) for bits, name, _ in spec_table("3.2 Job word")}
    assert list(fields) == ["SOF", "SLOT", "LIM", "TAG"]
    width = next(int(row[2]) for row in spec_table("2 Ports") if row[0] == "s_axis_tuser")
    assert sum(fields.values()) == (1 << width) - 1

    assert blk.JobWord(slot=0, lim=0, tag=0).tuser() == fields["SOF"]
    assert blk.JobWord(slot=1, lim=0, tag=0).tuser() == fields["SOF"] | fields["SLOT"]
    assert blk.JobWord(slot=0, lim=blk.LIM_MAX, tag=0).tuser() == fields["SOF"] | fields["LIM"]
    assert blk.JobWord(slot=0, lim=0, tag=0xFF).tuser() == fields["SOF"] | fields["TAG"]
    assert blk.JobWord.from_tuser((1 << width) - 1) == blk.JobWord(slot=1, lim=blk.LIM_MAX, tag=0xFF)
    meaning = next(row[2] for row in spec_table("3.2 Job word") if row[1] == "LIM")
    limit = re.fullmatch(r"Logistic-weight limit, 0 to (\d+)", meaning)
    assert limit and int(limit.group(1)) == blk.LIM_MAX == fields["LIM"] >> shift_of(fields["LIM"])
