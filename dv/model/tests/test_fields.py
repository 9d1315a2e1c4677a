import random

import pytest

from skmodel import ecc, fields
from skmodel.fields import (
    Action,
    CutParams,
    CutWord,
    Descriptor,
    Key,
    LeafSlot,
    Pointer,
    Result,
    RouteSelect,
    Rule,
    SpillEntry,
    SplitNode,
)

# bit ranges as the specification's tables give them (msb, lsb)
SPEC_KEY = {
    "src_addr": (127, 0), "dst_addr": (255, 128), "src_port": (271, 256), "dst_port": (287, 272),
    "protocol": (295, 288), "vlan": (307, 296), "dscp": (313, 308), "tcp_flags": (321, 314),
    "ingress_port": (329, 322), "frame_length": (345, 330), "profile": (351, 346),
    "tag": (367, 352), "ipv4": (368, 368),
}
SPEC_RESULT = {
    "tag": (15, 0), "rule_id": (30, 16), "hit": (31, 31), "spill_hit": (32, 32),
    "err_uncorrectable": (33, 33), "err_bad_key": (34, 34), "action": (63, 35),
}
SPEC_ACTION = {
    "verdict": (1, 0), "queue": (7, 2), "mirror": (8, 8), "rate_class": (12, 9), "flow_mark": (28, 13),
}
SPEC_RULE = {
    "src_value": (127, 0), "src_len": (135, 128), "dst_value": (263, 136), "dst_len": (271, 264),
    "src_port_lo": (287, 272), "src_port_hi": (303, 288), "dst_port_lo": (319, 304),
    "dst_port_hi": (335, 320), "length_lo": (351, 336), "length_hi": (367, 352),
    "proto_value": (375, 368), "proto_mask": (383, 376), "vlan_value": (395, 384),
    "vlan_mask": (407, 396), "dscp_value": (413, 408), "dscp_mask": (419, 414),
    "flags_value": (427, 420), "flags_mask": (435, 428), "ingress_value": (443, 436),
    "ingress_mask": (451, 444), "priority": (467, 452), "rule_id": (482, 468),
}
SPEC_POINTER = {"level": (3, 0), "address": (19, 4), "count": (23, 20)}
SPEC_CUT_PARAMS = {"src_shift": (6, 0), "src_bits": (10, 7), "dst_shift": (17, 11), "dst_bits": (21, 18)}
SPEC_SPLIT = {
    "field": (2, 0), "t0": (130, 3), "t1": (258, 131), "t2": (386, 259), "child0": (410, 387),
    "child1": (434, 411), "child2": (458, 435), "child3": (482, 459),
}
SPEC_DESCRIPTOR = {"valid": (0, 0), "region": (7, 1), "params": (29, 8), "pointer": (53, 30)}
SPEC_SIDEBAND = {
    "next_hop": (15, 0), "route_id": (30, 16), "route_hit": (31, 31), "metered": (32, 32), "color": (34, 33),
}
SPEC_ROUTE_SELECT = {"ipv4_table": (3, 0), "ipv4_enable": (7, 7), "ipv6_table": (11, 8), "ipv6_enable": (15, 15)}


@pytest.mark.parametrize(
    "layout, spec",
    [
        (fields.KEY_LAYOUT, SPEC_KEY),
        (fields.RESULT_LAYOUT, SPEC_RESULT),
        (fields.ACTION_LAYOUT, SPEC_ACTION),
        (fields.RULE_LAYOUT, SPEC_RULE),
        (fields.POINTER_LAYOUT, SPEC_POINTER),
        (fields.CUT_PARAMS_LAYOUT, SPEC_CUT_PARAMS),
        (fields.SPLIT_NODE_LAYOUT, SPEC_SPLIT),
        (fields.DESCRIPTOR_LAYOUT, SPEC_DESCRIPTOR),
        (fields.SIDEBAND_LAYOUT, SPEC_SIDEBAND),
        (fields.ROUTE_SELECT_LAYOUT, SPEC_ROUTE_SELECT),
    ],
)
def test_layout_matches_spec(layout, spec):
    for name, (msb, lsb) in spec.items():
        values = {item[0]: 0 for item in layout}
        values[name] = (1 << (msb - lsb + 1)) - 1
        assert fields.pack(layout, values) == ((1 << (msb + 1)) - 1) ^ ((1 << lsb) - 1), name
    assert {item[0] for item in layout} - {"reserved"} == set(spec)


def test_widths():
    assert fields.layout_width(fields.KEY_LAYOUT) == 384
    assert fields.layout_width(fields.RESULT_LAYOUT) == 64
    assert fields.layout_width(fields.SIDEBAND_LAYOUT) == 64
    assert fields.layout_width(fields.RULE_LAYOUT) == 483
    assert fields.layout_width(fields.LEAF_SLOT_LAYOUT) == 500
    assert fields.layout_width(fields.SPILL_ENTRY_LAYOUT) == 512
    assert fields.layout_width(fields.CUT_WORD_LAYOUT) == 46
    assert fields.layout_width(fields.SPLIT_NODE_LAYOUT) == 483


def test_pack_rejects_overflow():
    with pytest.raises(ValueError):
        Action(verdict=4).to_int()
    with pytest.raises(ValueError):
        Rule(rule_id=1 << 15).to_int()


def random_rule(rng):
    return Rule(**{name: rng.getrandbits(width) for name, _, width in fields.RULE_LAYOUT})


def random_action(rng):
    return Action(**{name: rng.getrandbits(width) for name, _, width in fields.ACTION_LAYOUT})


def test_round_trips():
    rng = random.Random(7)
    for _ in range(200):
        key = Key(**{name: rng.getrandbits(width) for name, _, width in fields.KEY_LAYOUT})
        assert Key.from_int(key.to_int()) == key
        assert fields.unpack_key(fields.pack_key(key)) == key
        rule = random_rule(rng)
        action = random_action(rng)
        assert Rule.from_int(rule.to_int()) == rule
        result = Result(rng.getrandbits(16), rng.getrandbits(15), 1, 0, 1, 0, action)
        assert Result.from_int(result.to_int()) == result
        routed = result.replace(next_hop=rng.getrandbits(16), route_id=rng.getrandbits(15), route_hit=1)
        assert Result.from_int(routed.to_int(), routed.tuser()) == routed
        assert routed.to_int() == result.to_int()
        assert routed.tuser() >> 32 == 0
        pointer = Pointer(rng.getrandbits(4), rng.getrandbits(16), rng.getrandbits(4))
        params = CutParams(rng.getrandbits(7), rng.getrandbits(4), rng.getrandbits(7), rng.getrandbits(4))
        assert CutWord.from_int(CutWord(pointer, params).to_int()) == CutWord(pointer, params)
        node = SplitNode(
            rng.getrandbits(3),
            tuple(rng.getrandbits(128) for _ in range(3)),
            tuple(Pointer(rng.getrandbits(4), rng.getrandbits(16), rng.getrandbits(4)) for _ in range(4)),
        )
        assert SplitNode.from_int(node.to_int()) == node
        slot = LeafSlot(rule, rng.getrandbits(16), rng.getrandbits(1))
        assert LeafSlot.from_int(slot.to_int()) == slot
        entry = SpillEntry(rule, action)
        assert SpillEntry.from_int(entry.to_int()) == entry
        descriptor = Descriptor(1, rng.getrandbits(7), params, pointer)
        assert Descriptor.from_int(descriptor.to_int()) == descriptor
        pairs = [
            (fields.pack_leaf_slot, fields.unpack_leaf_slot, slot),
            (fields.pack_spill_entry, fields.unpack_spill_entry, entry),
            (fields.pack_descriptor, fields.unpack_descriptor, descriptor),
            (fields.pack_pointer, fields.unpack_pointer, pointer),
            (fields.pack_cut_params, fields.unpack_cut_params, params),
            (fields.pack_cut_word, fields.unpack_cut_word, CutWord(pointer, params)),
            (fields.pack_split_node, fields.unpack_split_node, node),
            (fields.pack_rule, fields.unpack_rule, rule),
            (fields.pack_result, fields.unpack_result, result),
        ]
        for pack, unpack, value in pairs:
            assert unpack(pack(value)) == value


ZERO_RULE = Rule(src_port_hi=0, dst_port_hi=0, length_hi=0)


def test_leaf_slot_positions():
    assert ZERO_RULE.to_int() == 0
    assert LeafSlot(ZERO_RULE, action_index=0xFFFF, valid=0).to_int() == 0xFFFF << 483
    assert LeafSlot(ZERO_RULE, 0, 1).to_int() == 1 << 499


def test_spill_stage_words():
    rule = Rule(src_port_hi=0, dst_port_hi=0, length_hi=0, rule_id=0x7FFF)
    action = Action(verdict=0, flow_mark=0xFFFF)
    words = SpillEntry(rule, action).stage_words()
    assert len(words) == 16
    # rule_id is bits 482:468, the action word bits 511:483
    assert words[14] == 0xFFF00000
    assert words[15] == 0x7 | (0xFFFF << 13) << 3
    assert fields.spill_from_stage_words(words) == SpillEntry(rule, action).to_int()


def test_descriptor_words():
    descriptor = Descriptor(1, 0x7F, CutParams(0x7F, 0xF, 0x7F, 0xF), Pointer(0xF, 0xFFFF, 0xF))
    low, high = descriptor.data_words()
    assert low == 0xFFFFFFFF
    assert high == (1 << 22) - 1


def test_action_row():
    words = [Action(verdict=1), Action(verdict=2, queue=5), Action(flow_mark=0xFFFF), Action(mirror=1)]
    row = fields.pack_action_row(words)
    assert (row >> 32) & 0x1FFFFFFF == 2 | 5 << 2
    assert (row >> 64) & 0x1FFFFFFF == 3 | 0xFFFF << 13
    assert fields.unpack_action_row(row) == words
    assert fields.RESET_ACTION.to_int() == 0x00000003


def test_beats_and_bytes():
    data = (1 << 500) - 1
    beats = fields.row_beats(data, 4)
    assert beats[3] == (1 << 116) - 1
    assert fields.row_bytes(0x0102, 1)[:2] == b"\x02\x01"


def test_ipv4_mapping():
    key = Key(src_addr=(0x1234 << 64) | 0xC0A80001, dst_addr=0x0A000001, ipv4=1)
    assert key.src_mapped == 0xFFFF_C0A80001
    assert key.dst_mapped == 0xFFFF_0A000001
    assert Key(src_addr=0xC0A80001).src_mapped == 0xC0A80001
    assert fields.ipv4_prefix(0x0A010203, 8) == (0xFFFF_0A000000, 104)


def test_rule_match_conditions():
    rule = Rule(
        src_value=0xFFFF_0A000000, src_len=104,
        dst_value=0xFFFF_C0A80100, dst_len=120,
        src_port_lo=0, src_port_hi=1023, dst_port_lo=443, dst_port_hi=443,
        length_lo=64, length_hi=1518,
        proto_value=6, proto_mask=0xFE, flags_value=0x10, flags_mask=0x12,
    )
    key = Key(src_addr=0x0A0B0C0D, dst_addr=0xC0A801FE, src_port=1023, dst_port=443,
              protocol=7, tcp_flags=0x11, frame_length=64, ipv4=1)
    assert rule.matches(key)
    assert not rule.matches(key.replace(src_port=1024))
    assert not rule.matches(key.replace(dst_port=444))
    assert not rule.matches(key.replace(frame_length=63))
    assert not rule.matches(key.replace(protocol=17))
    assert not rule.matches(key.replace(tcp_flags=0x12))
    assert not rule.matches(key.replace(dst_addr=0xC0A802FE))
    assert not rule.matches(key.replace(ipv4=0))
    # a length above 128 reads as 128
    host = Rule(src_value=0xFFFF_0A0B0C0D, src_len=200)
    assert host.matches(key)
    assert not host.matches(key.replace(src_addr=0x0A0B0C0E))


def test_stored_widths():
    assert (ecc.CUT_WORD_STORED, ecc.SPLIT_NODE_STORED, ecc.LEAF_SLOT_STORED, ecc.ACTION_WORD_STORED) == (
        53, 493, 510, 36,
    )


def test_injection_effect():
    assert ecc.injection_effect(0x02, [5]) == {0: ecc.CORRECTED}
    assert ecc.injection_effect(0x12, [5, 492]) == {0: ecc.UNCORRECTABLE}
    assert ecc.injection_effect(0x40, [0, 35]) == {0: ecc.UNCORRECTABLE}
    assert ecc.injection_effect(0x40, [35, 36]) == {0: ecc.CORRECTED, 1: ecc.CORRECTED}
    assert ecc.injection_effect(0x40, [143, 108]) == {3: ecc.UNCORRECTABLE}
    with pytest.raises(ValueError):
        ecc.injection_effect(0x00, [53])


def test_sideband_fields():
    result = Result(tag=5, next_hop=0xBEEF, route_id=0x7001, route_hit=1)
    assert result.tuser() == 0xBEEF | 0x7001 << 16 | 1 << 31
    assert result.to_int() == 5 | 3 << 35
    assert fields.sideband_reserved(1 << 40 | 0x7 << 32 | 0xFFFF) == 1 << 5
    values = result.to_dict()
    assert (values["next_hop"], values["route_id"], values["route_hit"]) == (0xBEEF, 0x7001, 1)
    assert values["verdict"] == 3
    assert (values["metered"], values["color"]) == (0, 0)


def test_meter_sideband_fields():
    red = Result(metered=1, color=2, next_hop=1)
    assert red.tuser() == 1 | 1 << 32 | 2 << 33
    decoded = Result.from_int(red.to_int(), 1 << 32 | 1 << 33)
    assert decoded == red.replace(next_hop=0, color=1)


def test_route_select_word():
    select = RouteSelect.tables(ipv4_table=2, ipv6_table=None)
    assert select.to_int() == 2 | 1 << 7
    assert (select.table(True), select.table(False), select.routes) == (2, None, True)
    select = RouteSelect.from_int(0xFFFF_FFFF)
    assert (select.table(True), select.table(False)) == (15, 15)
    assert select.to_int() == 0x8F8F
    assert not RouteSelect.from_int(0x7F7F).routes
    assert RouteSelect.tables(None, 0).to_int() == 1 << 15
