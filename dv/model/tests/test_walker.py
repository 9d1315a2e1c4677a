import pytest

from skmodel.fields import (
    FIELD_DST_PORT,
    FIELD_PROTOCOL,
    FIELD_SRC_ADDR,
    LEVEL_CUT0,
    LEVEL_CUT1,
    LEVEL_LEAF,
    LEVEL_NONE,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
    CutParams,
    CutWord,
    Descriptor,
    Key,
    LeafSlot,
    Pointer,
    Rule,
    SplitNode,
    split_level,
)
from skmodel.geometry import Geometry
from skmodel.walker import MissingRow, cut_index, walk_rows

# RULES 1024 and four trees give S = 256: cut 0 has 256 rows, cut 1 512,
# split levels 32 and the leaf 512 slots
GEOMETRY = Geometry(profiles=4, trees=4, leaf_size=8, rules=1024)
ANY = Rule()


def leaf_pointer(first, count):
    return Pointer(LEVEL_LEAF, first, count)


def descriptor(pointer, params=CutParams()):
    return Descriptor(1, 0, params, pointer)


def slot(rule, index=0, valid=1):
    return LeafSlot(rule, index, valid).to_int()


def test_geometry_depths():
    assert GEOMETRY.share == 256
    assert [GEOMETRY.depth(target) for target in (0, 1, 2, 8, 9)] == [256, 512, 32, 64, 512]
    assert GEOMETRY.leaf_slots == 512
    assert Geometry(trees=3, rules=1024).share == 256
    assert Geometry(trees=1, leaf_size=4, rules=2048).depth(8) == 1024


def test_leaf_from_root_and_slot_wrap():
    rules = {offset: Rule(priority=10 - offset, rule_id=offset) for offset in range(4)}
    memory = {(TARGET_LEAF, (510 + offset) % 512): slot(rule, offset) for offset, rule in rules.items()}
    result = walk_rows(memory, descriptor(leaf_pointer(510, 4)), Key(), GEOMETRY, pipeline=1)
    assert result.slot == 1 and result.rule.rule_id == 3
    # slots 510, 511, 0, 1 live in columns 6, 7, 0, 1 of rows 63, 63, 0, 0
    assert result.reads == [(16 + 14, 63), (16 + 15, 63), (16 + 8, 0), (16 + 9, 0)]


def test_leaf_count_reads_as_leaf_size():
    memory = {(TARGET_LEAF, index): slot(Rule(priority=100, rule_id=index)) for index in range(8)}
    memory[(TARGET_LEAF, 8)] = slot(Rule(priority=1, rule_id=99))
    result = walk_rows(memory, descriptor(leaf_pointer(0, 15)), Key(), GEOMETRY)
    assert len(result.reads) == 8
    assert result.rule.rule_id == 0


def test_leaf_ignores_invalid_slots_and_slot_order():
    memory = {
        (TARGET_LEAF, 0): slot(Rule(priority=9, rule_id=1)),
        (TARGET_LEAF, 1): slot(Rule(priority=2, rule_id=7), valid=0),
        (TARGET_LEAF, 2): slot(Rule(priority=5, rule_id=9)),
        (TARGET_LEAF, 3): slot(Rule(priority=5, rule_id=4)),
    }
    result = walk_rows(memory, descriptor(leaf_pointer(0, 4)), Key(), GEOMETRY)
    assert result.rule.rule_id == 4


def test_invalid_descriptor_reads_nothing():
    memory = {(TARGET_LEAF, 0): slot(ANY)}
    result = walk_rows(memory, Descriptor(0, 0, CutParams(), leaf_pointer(0, 1)), Key(), GEOMETRY)
    assert not result.hit and result.reads == []


def test_bad_pointers_miss():
    memory = {(TARGET_LEAF, 0): slot(ANY)}
    for level in (LEVEL_NONE, 10, 15):
        assert not walk_rows(memory, descriptor(Pointer(level, 0, 1)), Key(), GEOMETRY).hit
    # a cut 0 word that points back to cut 0 names a passed level
    memory[(TARGET_CUT0, 0)] = CutWord(Pointer(LEVEL_CUT0, 0)).to_int()
    result = walk_rows(memory, descriptor(Pointer(LEVEL_CUT0, 0)), Key(), GEOMETRY)
    assert not result.hit and len(result.reads) == 1
    # split 1 pointing to split 0
    node = SplitNode(FIELD_DST_PORT, (0, 0, 0), (Pointer(split_level(0), 0),) * 4)
    memory[(TARGET_SPLIT0 + 1, 3)] = node.to_int()
    assert not walk_rows(memory, descriptor(Pointer(split_level(1), 3)), Key(), GEOMETRY).hit


def test_levels_can_be_skipped():
    memory = {(TARGET_LEAF, 5): slot(Rule(rule_id=5))}
    node = SplitNode(FIELD_DST_PORT, (10, 20, 30), (leaf_pointer(5, 1),) * 4)
    memory[(TARGET_SPLIT0 + 4, 7)] = node.to_int()
    result = walk_rows(memory, descriptor(Pointer(split_level(4), 7)), Key(), GEOMETRY, pipeline=3)
    assert result.rule.rule_id == 5
    assert result.reads[0] == (48 + 6, 7)


def test_split_threshold_edges():
    children = tuple(leaf_pointer(child, 1) for child in range(4))
    memory = {(TARGET_LEAF, child): slot(Rule(rule_id=child)) for child in range(4)}
    memory[(TARGET_SPLIT0, 0)] = SplitNode(FIELD_DST_PORT, (0, 80, 65534), children).to_int()
    root = descriptor(Pointer(split_level(0), 0))
    expected = {0: 0, 1: 1, 80: 1, 81: 2, 65534: 2, 65535: 3}
    for port, child in expected.items():
        assert walk_rows(memory, root, Key(dst_port=port), GEOMETRY).rule.rule_id == child, port


def test_split_on_mapped_address_and_unused_field_codes():
    children = tuple(leaf_pointer(child, 1) for child in range(4))
    memory = {(TARGET_LEAF, child): slot(Rule(rule_id=child)) for child in range(4)}
    mapped = 0xFFFF_0A000000
    thresholds = (mapped - 1, mapped, mapped + 1)
    memory[(TARGET_SPLIT0, 2)] = SplitNode(FIELD_SRC_ADDR, thresholds, children).to_int()
    root = descriptor(Pointer(split_level(0), 2 + 32))
    key = Key(src_addr=0x0A000000 | 0xABCD << 40, ipv4=1)
    assert walk_rows(memory, root, key, GEOMETRY).rule.rule_id == 1
    assert walk_rows(memory, root, key.replace(ipv4=0), GEOMETRY).rule.rule_id == 3
    assert walk_rows(memory, root, Key(src_addr=0x0A000000), GEOMETRY).rule.rule_id == 0
    for code in (5, 6, 7):
        memory[(TARGET_SPLIT0, 2)] = SplitNode(code, (0, 1, 2), children).to_int()
        assert walk_rows(memory, root, Key(protocol=200, src_port=9), GEOMETRY).rule.rule_id == 0
    memory[(TARGET_SPLIT0, 2)] = SplitNode(FIELD_PROTOCOL, (5, 6, 16), children).to_int()
    assert walk_rows(memory, root, Key(protocol=17), GEOMETRY).rule.rule_id == 3


def test_cut_index():
    key = Key(src_addr=0b1011 << 20, dst_addr=0b01 << 126)
    assert cut_index(CutParams(20, 4, 126, 2), key) == 0b101101
    # bit counts above 8 read as 8 and the index keeps its low 8 bits
    wide = Key(src_addr=0xFFFF, dst_addr=0x3FF)
    assert cut_index(CutParams(0, 12, 0, 2), wide) == 0xFF
    assert cut_index(CutParams(0, 4, 0, 15), wide) == 0xFF
    assert cut_index(CutParams(0, 3, 0, 6), Key(src_addr=0b101, dst_addr=0)) == 0b01000000
    # address bits above 127 read as zero
    assert cut_index(CutParams(124, 8, 0, 0), Key(src_addr=0xF << 124)) == 0xF


def test_cut_levels_and_row_wrap():
    memory = {(TARGET_LEAF, 9): slot(Rule(rule_id=9))}
    params0 = CutParams(0, 2, 0, 0)
    params1 = CutParams(0, 0, 0, 3)
    # cut 0 at row 254: index 3 wraps to row 1
    memory[(TARGET_CUT0, 1)] = CutWord(Pointer(LEVEL_CUT1, 510), params1).to_int()
    # cut 1 at row 510: index 5 wraps to row 3
    memory[(TARGET_CUT1, 3)] = CutWord(leaf_pointer(9, 1)).to_int()
    key = Key(src_addr=3, dst_addr=5)
    result = walk_rows(memory, descriptor(Pointer(LEVEL_CUT0, 254), params0), key, GEOMETRY, pipeline=2)
    assert result.rule.rule_id == 9
    assert result.reads == [(32, 1), (33, 3), (32 + 8 + 1, 1)]


def test_root_can_name_cut1():
    memory = {(TARGET_CUT1, 6): CutWord(leaf_pointer(0, 1)).to_int(), (TARGET_LEAF, 0): slot(ANY)}
    root = descriptor(Pointer(LEVEL_CUT1, 5), CutParams(0, 0, 0, 1))
    result = walk_rows(memory, root, Key(dst_addr=0), GEOMETRY, strict=False)
    assert not result.hit and result.reads == [(1, 5)]
    result = walk_rows(memory, root, Key(dst_addr=1), GEOMETRY)
    assert result.hit and result.reads == [(1, 6), (8, 0)]


def test_action_location():
    memory = {(TARGET_LEAF, 0): slot(ANY, index=4 * 37 + 2)}
    result = walk_rows(memory, descriptor(leaf_pointer(0, 1)), Key(), GEOMETRY)
    assert result.action_read(GEOMETRY) == (0x40, 37, 2)


def test_missing_rows():
    with pytest.raises(MissingRow):
        walk_rows({}, descriptor(leaf_pointer(0, 1)), Key(), GEOMETRY)
    assert not walk_rows({}, descriptor(leaf_pointer(0, 1)), Key(), GEOMETRY, strict=False).hit


def test_levels_and_deepest():
    memory = {(TARGET_LEAF, 3): slot(ANY)}
    walked = walk_rows(memory, descriptor(leaf_pointer(3, 1)), Key(), GEOMETRY)
    assert walked.levels == [LEVEL_LEAF] and walked.deepest == LEVEL_LEAF
    node = SplitNode(FIELD_DST_PORT, (0, 0, 0), (leaf_pointer(3, 1),) * 4)
    memory[(TARGET_SPLIT0 + 5, 2)] = node.to_int()
    walked = walk_rows(memory, descriptor(Pointer(split_level(5), 2, 0)), Key(), GEOMETRY)
    assert walked.levels == [split_level(5), LEVEL_LEAF] and walked.deepest == split_level(5)
    assert walk_rows(memory, Descriptor(), Key(), GEOMETRY).deepest is None
