import re
from pathlib import Path

import pytest

from skmodel import regs

SPEC = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"


def spec_registers():
    """{name: offset} from the register table of the Control registers section."""
    text = SPEC.read_text()
    start = text.index("\nControl registers\n")
    end = text.index("\n.. list-table:: Counters", start)
    table = text[start:end]
    row = re.compile(r"\* - (0x[0-9A-Fa-f]+)(?: \+ \d+[a-z])?(?: to 0x[0-9A-Fa-f]+)?\s*\n\s*- ``(\w+)")
    found = {}
    for offset, name in row.findall(table):
        name = re.sub(r"\d+$", "", name) if name.startswith("SPILL_STAGE") else name
        found[name] = int(offset, 16)
    return found


def test_header_offsets_match_spec():
    table = spec_registers()
    assert len(table) >= 30, "register table of the specification not found"
    for name, offset in table.items():
        if name == "SPILL_STAGE":
            assert regs.SPILL_STAGE(0) == offset
            assert regs.SPILL_STAGE(15) == offset + 60
        elif name in ("DEFAULT_ACTION", "COUNTER", "ROUTE_SELECT", "DEFAULT_NEXT_HOP"):
            assert getattr(regs, name)(0) == offset
            assert getattr(regs, name)(3) == offset + 12
        else:
            assert regs.offset(name) == offset, name


def test_field_macros():
    assert regs.COMMIT_WORD(5, 0b1010, 1) == 5 | 0b1010 << 8 | 1 << 16
    assert regs.DESC_WRITE_WORD(63, 3) == 63 | 3 << 8
    assert regs.REGION_SELECT_WORD(127, 2, 9) == 127 | 2 << 8 | 9 << 12
    assert regs.REGION_BOUNDS_WORD(0x1234, 0xABCD) == 0x1234 | 0xABCD << 16
    assert regs.SPILL_LOAD_WORD(63, 17) == 63 | 17 << 8
    assert regs.IMG_ADDR(9, 3, 127, 0x40) == 9 << 36 | 3 << 34 | 127 << 27 | 0x40
    assert regs.MEM_ID(3, 15) == 0x3F
    assert regs.MEM_ID_ACTION == 0x40
    assert regs.ID_VALUE == 0x534B0100
    codes = [regs.COMMIT_OK, regs.COMMIT_NOT_ARMED, regs.COMMIT_REGION_BUSY, regs.COMMIT_ROWS_PENDING,
             regs.COMMIT_BAD_PROFILE, regs.COMMIT_BAD_MASK]
    assert codes == [0, 1, 2, 3, 4, 5]


def test_route_macros():
    assert regs.COMMIT_ROUTE_CONFLICT == 6
    assert regs.COMMIT_BAD_TABLE == 7
    assert regs.COMMIT_ROUTE_WORD(15) == 1 << 31 | 15 << 24
    assert regs.DESC_WRITE_ROUTE_WORD(9) == 1 << 31 | 9 << 24
    assert regs.ROUTE_SELECT_WORD(3, 1, 12, 1) == 3 | 1 << 7 | 12 << 8 | 1 << 15
    assert regs.ROUTE_SELECT_WORD(3, 0, 12, 0) == 3 | 12 << 8
    assert regs.CONFIG1_ROUTE_TABLES(16 << 25 | 2048) == 16
    assert (regs.COUNT_ROUTE_HITS, regs.COUNT_ROUTE_MISSES) == (11, 12)


def test_missing_name_fails_loudly():
    with pytest.raises(AttributeError, match="SK_ACL_NO_SUCH_REGISTER"):
        regs.NO_SUCH_REGISTER
    with pytest.raises(KeyError):
        regs.offset("NO_SUCH_REGISTER")


def test_incomplete_header_is_refused(tmp_path):
    header = tmp_path / "partial.h"
    header.write_text("#define SK_ACL_ID 0x0000u\n")
    with pytest.raises(regs.HeaderError, match="SK_ACL_COMMIT"):
        regs.load(header)
    with pytest.raises(regs.HeaderError, match="not found"):
        regs.load(tmp_path / "absent.h")


def test_unreadable_macro_is_refused(tmp_path):
    header = tmp_path / "odd.h"
    header.write_text('#define SK_ACL_NAME "text"\n')
    with pytest.raises(regs.HeaderError):
        regs.parse(header)


def test_meter_offsets_match_spec():
    text = SPEC.read_text()
    start = text.index("\nMeter registers\n")
    end = text.index("\nTiming\n", start)
    row = re.compile(r"\* - (0x[0-9A-Fa-f]+)(?: \+ 32k)?\s*\n\s*- ``(\w+)(\[k\])?``")
    found = row.findall(text[start:end])
    assert len(found) == 14, f"meter register table of the specification not found ({len(found)} rows)"
    for offset, name, indexed in found:
        if indexed:
            for profile in (1, 15):
                assert getattr(regs, name)(profile) == int(offset, 16) + 32 * profile, name
        else:
            assert regs.offset(name) == int(offset, 16), name


def test_meter_words():
    assert regs.METER_CMD_WORD(0x7FFF, 2) == 0x7FFF | 2 << 16
    assert [regs.MEM_ID_METER(bank) for bank in range(4)] == [0x48, 0x49, 0x4A, 0x4B]
    assert (regs.COUNT_GREEN, regs.COUNT_YELLOW, regs.COUNT_RED) == (13, 14, 15)
