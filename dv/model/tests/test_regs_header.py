# =============================================================================
# test_regs_header.py : register header against the specification and model
# =============================================================================

import re
from pathlib import Path

import pytest

from model import block as blk

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "hdo_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)")


# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
def header_defines():
    defines = {}
    for line in HEADER.read_text().splitlines():
        found = re.match(r"#define\s+(HDO_[A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", line)
        if found:
            defines[found.group(1)] = int(found.group(2), 0)
    return defines


def spec_registers():
    """Rows of the register map: name, offset, access, reset and content."""
    lines = SPEC.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.strip() == "7.1 Map")
    rows = []
    for line in lines[start:]:
        if line.startswith("7.2"):
            break
        found = re.match(r"(0x[0-9A-F]{3})\s+([A-Z0-9_]+)\s+(\S+)\s+(\S+)\s+(.*)$", line)
        if found:
            offset, name, access, reset, content = found.groups()
            rows.append({"name": name, "offset": int(offset, 16), "access": access,
                         "reset": int(reset, 0), "content": content})
        elif rows and line.startswith(" " * 20) and line.strip() and not line.startswith("="):
            rows[-1]["content"] += " " + line.strip()
    return rows


def spec_fields(content):
    fields = {}
    for high, low, name in FIELD.findall(content):
        high = int(high)
        low = high if low == "" else int(low)
        fields[name] = ((1 << (high + 1)) - 1) ^ ((1 << low) - 1)
    return fields


def model_offset(name):
    slot = re.fullmatch(r"SLOT([01])_(CTRL|GEOM|BASE)", name)
    if slot:
        return getattr(blk, f"SLOT_{slot.group(2)}")[int(slot.group(1))]
    data = re.fullmatch(r"MEM_DATA([0-3])", name)
    if data:
        return blk.MEM_DATA[int(data.group(1))]
    return getattr(blk, name)


def header_prefix(name):
    """Field prefix in the header, shared by both slots and both IRQ registers."""
    name = re.sub(r"^SLOT[01]_", "SLOT_", name)
    if name in ("IRQ_STATUS", "IRQ_ENABLE"):
        return "HDO_IRQ"
    return f"HDO_{name}"


REGISTERS = spec_registers()


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_map_is_read():
    assert len(REGISTERS) == 26
    assert {row["name"] for row in REGISTERS} >= {"ID", "ECC_LOG", "IRQ_ENABLE", "MEM_DATA3"}


@pytest.mark.parametrize("row", REGISTERS, ids=lambda row: row["name"])
def test_offsets_agree(row):
    defines = header_defines()
    assert defines[f"HDO_{row['name']}_OFFSET"] == row["offset"]
    assert model_offset(row["name"]) == row["offset"]
    assert row["offset"] in blk.MAPPED


def test_header_has_no_other_offsets():
    names = {f"HDO_{row['name']}_OFFSET" for row in REGISTERS}
    assert {name for name in header_defines() if name.endswith("_OFFSET")} == names


@pytest.mark.parametrize("row", REGISTERS, ids=lambda row: row["name"])
def test_reset_values_agree(row):
    defines = header_defines()
    model = blk.Block()
    value, error = model.read(row["offset"])
    assert not error
    if row["access"] != "WO":
        assert value == row["reset"]
    if f"HDO_{row['name']}_RESET" in defines:
        assert defines[f"HDO_{row['name']}_RESET"] == row["reset"]


@pytest.mark.parametrize("row", [row for row in REGISTERS if spec_fields(row["content"])],
                         ids=lambda row: row["name"])
def test_fields_agree(row):
    defines = header_defines()
    prefix = header_prefix(row["name"])
    for field, mask in spec_fields(row["content"]).items():
        assert defines[f"{prefix}_{field}_MASK"] == mask, field
        assert defines[f"{prefix}_{field}_SHIFT"] == (mask & -mask).bit_length() - 1, field


def test_interrupt_bits_agree():
    defines = header_defines()
    status = next(row for row in REGISTERS if row["name"] == "IRQ_STATUS")
    bits = spec_fields(status["content"])
    for name, mask in bits.items():
        assert getattr(blk, f"IRQ_{name}") == mask
        assert defines[f"HDO_IRQ_{name}_MASK"] == mask
    assert blk.IRQ_MASK == sum(bits.values())


def test_memory_selects_agree():
    defines = header_defines()
    assert defines["HDO_MEMORY_SLOT0"] == 0
    assert defines["HDO_MEMORY_SLOT1"] == 1
    assert defines["HDO_MEMORY_PATTERN"] == 2
    assert (blk.CMD_WRITE, blk.CMD_READ) == (defines["HDO_MEM_CMD_WRITE_MASK"],
                                             defines["HDO_MEM_CMD_READ_MASK"])
