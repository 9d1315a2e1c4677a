"""Field layouts of the key, result, action, rule and memory rows.

Every layout is a tuple of (name, lsb, width) taken from the interface
specification. ``pack`` and ``unpack`` are the only bit-level code, so a layout
error shows up in one place.
"""

from __future__ import annotations

from dataclasses import dataclass, field, replace

ADDR_BITS = 128
ADDR_MAX = (1 << ADDR_BITS) - 1
PORT_MAX = 0xFFFF
IPV4_MAPPED = 0xFFFF << 32
IPV4_MAPPED_LEN = 96

KEY_BITS = 384
RESULT_BITS = 64
SIDEBAND_BITS = 64
NEXT_HOP_MAX = 0xFFFF
ACTION_BITS = 29
POINTER_BITS = 24
CUT_PARAMS_BITS = 22
CUT_WORD_BITS = 46
SPLIT_NODE_BITS = 483
RULE_BITS = 483
LEAF_SLOT_BITS = 500
SPILL_ENTRY_BITS = 512
DESCRIPTOR_BITS = 54
BEAT_BITS = 128
SPILL_STAGE_WORDS = 16

# pointer level codes
LEVEL_NONE = 0
LEVEL_CUT0 = 1
LEVEL_CUT1 = 2
LEVEL_SPLIT0 = 3
LEVEL_LEAF = 9
SPLIT_LEVELS = 6


def split_level(index):
    """Pointer level code of split level ``index`` (0 to 5)."""
    return LEVEL_SPLIT0 + index


# image targets, also the memory numbers of REGION_SELECT
TARGET_CUT0 = 0
TARGET_CUT1 = 1
TARGET_SPLIT0 = 2
TARGET_LEAF = 8
TARGET_ACTION = 9

# beats of one row of each target
TARGET_BEATS = {TARGET_CUT0: 1, TARGET_CUT1: 1, TARGET_LEAF: 4, TARGET_ACTION: 1}
TARGET_BEATS.update({TARGET_SPLIT0 + level: 4 for level in range(SPLIT_LEVELS)})


def level_target(level):
    """Image target of the memory that holds pointer level ``level``."""
    if level in (LEVEL_CUT0, LEVEL_CUT1):
        return level - LEVEL_CUT0 + TARGET_CUT0
    if LEVEL_SPLIT0 <= level < LEVEL_SPLIT0 + SPLIT_LEVELS:
        return level - LEVEL_SPLIT0 + TARGET_SPLIT0
    if level == LEVEL_LEAF:
        return TARGET_LEAF
    raise ValueError(f"level {level} has no memory")


# split node field codes
FIELD_SRC_ADDR = 0
FIELD_DST_ADDR = 1
FIELD_SRC_PORT = 2
FIELD_DST_PORT = 3
FIELD_PROTOCOL = 4
SPLIT_FIELDS = (FIELD_SRC_ADDR, FIELD_DST_ADDR, FIELD_SRC_PORT, FIELD_DST_PORT, FIELD_PROTOCOL)

# verdicts
VERDICT_DROP = 0
VERDICT_PERMIT = 1
VERDICT_QUEUE = 2
VERDICT_SOFTWARE = 3

RESET_ACTION_WORD = 0x00000003

KEY_LAYOUT = (
    ("src_addr", 0, 128),
    ("dst_addr", 128, 128),
    ("src_port", 256, 16),
    ("dst_port", 272, 16),
    ("protocol", 288, 8),
    ("vlan", 296, 12),
    ("dscp", 308, 6),
    ("tcp_flags", 314, 8),
    ("ingress_port", 322, 8),
    ("frame_length", 330, 16),
    ("profile", 346, 6),
    ("tag", 352, 16),
    ("ipv4", 368, 1),
    ("reserved", 369, 15),
)

RESULT_LAYOUT = (
    ("tag", 0, 16),
    ("rule_id", 16, 15),
    ("hit", 31, 1),
    ("spill_hit", 32, 1),
    ("err_uncorrectable", 33, 1),
    ("err_bad_key", 34, 1),
    ("action", 35, 29),
)

SIDEBAND_LAYOUT = (
    ("next_hop", 0, 16),
    ("route_id", 16, 15),
    ("route_hit", 31, 1),
    ("metered", 32, 1),
    ("color", 33, 2),
    ("reserved", 35, 29),
)

ROUTE_SELECT_LAYOUT = (
    ("ipv4_table", 0, 4),
    ("ipv4_enable", 7, 1),
    ("ipv6_table", 8, 4),
    ("ipv6_enable", 15, 1),
)

ACTION_LAYOUT = (
    ("verdict", 0, 2),
    ("queue", 2, 6),
    ("mirror", 8, 1),
    ("rate_class", 9, 4),
    ("flow_mark", 13, 16),
)

POINTER_LAYOUT = (
    ("level", 0, 4),
    ("address", 4, 16),
    ("count", 20, 4),
)

CUT_PARAMS_LAYOUT = (
    ("src_shift", 0, 7),
    ("src_bits", 7, 4),
    ("dst_shift", 11, 7),
    ("dst_bits", 18, 4),
)

CUT_WORD_LAYOUT = (
    ("pointer", 0, 24),
    ("params", 24, 22),
)

SPLIT_NODE_LAYOUT = (
    ("field", 0, 3),
    ("t0", 3, 128),
    ("t1", 131, 128),
    ("t2", 259, 128),
    ("child0", 387, 24),
    ("child1", 411, 24),
    ("child2", 435, 24),
    ("child3", 459, 24),
)

RULE_LAYOUT = (
    ("src_value", 0, 128),
    ("src_len", 128, 8),
    ("dst_value", 136, 128),
    ("dst_len", 264, 8),
    ("src_port_lo", 272, 16),
    ("src_port_hi", 288, 16),
    ("dst_port_lo", 304, 16),
    ("dst_port_hi", 320, 16),
    ("length_lo", 336, 16),
    ("length_hi", 352, 16),
    ("proto_value", 368, 8),
    ("proto_mask", 376, 8),
    ("vlan_value", 384, 12),
    ("vlan_mask", 396, 12),
    ("dscp_value", 408, 6),
    ("dscp_mask", 414, 6),
    ("flags_value", 420, 8),
    ("flags_mask", 428, 8),
    ("ingress_value", 436, 8),
    ("ingress_mask", 444, 8),
    ("priority", 452, 16),
    ("rule_id", 468, 15),
)

LEAF_SLOT_LAYOUT = (
    ("rule", 0, 483),
    ("action_index", 483, 16),
    ("valid", 499, 1),
)

SPILL_ENTRY_LAYOUT = (
    ("rule", 0, 483),
    ("action", 483, 29),
)

DESCRIPTOR_LAYOUT = (
    ("valid", 0, 1),
    ("region", 1, 7),
    ("params", 8, 22),
    ("pointer", 30, 24),
)

ACTION_WORD_STRIDE = 32
ACTION_WORDS_PER_ROW = 4


def layout_width(layout):
    return max(lsb + width for _, lsb, width in layout)


def pack(layout, values):
    """Packs a mapping of field values. A value that does not fit raises."""
    word = 0
    for name, lsb, width in layout:
        value = int(values[name])
        if value < 0 or value >> width:
            raise ValueError(f"{name} = {value:#x} does not fit in {width} bits")
        word |= value << lsb
    return word


def unpack(layout, word):
    """Returns a dict of the fields of ``word``. Bits outside the layout are ignored."""
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in layout}


def mask_bits(count):
    return (1 << count) - 1


def prefix_mask(length):
    """128-bit mask of the top ``length`` bits. A length above 128 reads as 128."""
    length = min(length, ADDR_BITS)
    return ADDR_MAX ^ ((1 << (ADDR_BITS - length)) - 1)


def map_ipv4(address):
    """The IPv4-mapped IPv6 form of the low 32 bits of ``address``."""
    return IPV4_MAPPED | (address & 0xFFFFFFFF)


def ipv4_prefix(address, length):
    """(value, length) of an IPv4 prefix in the mapped 128-bit space."""
    if not 0 <= length <= 32:
        raise ValueError(f"IPv4 prefix length {length}")
    value = map_ipv4(address) & prefix_mask(IPV4_MAPPED_LEN + length)
    return value, IPV4_MAPPED_LEN + length


def is_ipv4_mapped(value, length):
    return length >= IPV4_MAPPED_LEN and value >> 32 == 0xFFFF


class _Packed:
    """Mix-in for dataclasses with a LAYOUT."""

    LAYOUT = ()

    def to_int(self):
        return pack(self.LAYOUT, {name: getattr(self, name) for name, _, _ in self.LAYOUT})

    @classmethod
    def from_int(cls, word):
        return cls(**unpack(cls.LAYOUT, word))


@dataclass(frozen=True)
class Action(_Packed):
    """The 29-bit action word."""

    LAYOUT = ACTION_LAYOUT

    verdict: int = VERDICT_SOFTWARE
    queue: int = 0
    mirror: int = 0
    rate_class: int = 0
    flow_mark: int = 0


RESET_ACTION = Action.from_int(RESET_ACTION_WORD)


@dataclass(frozen=True)
class Key(_Packed):
    """One key as sent on the key port.

    Addresses are kept as sent. ``src_mapped`` and ``dst_mapped`` give the
    128-bit values that matching uses. ``reserved`` lets a test put junk into
    the ignored bits 383:369.
    """

    LAYOUT = KEY_LAYOUT

    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    protocol: int = 0
    vlan: int = 0
    dscp: int = 0
    tcp_flags: int = 0
    ingress_port: int = 0
    frame_length: int = 0
    profile: int = 0
    tag: int = 0
    ipv4: int = 0
    reserved: int = 0

    @property
    def src_mapped(self):
        return map_ipv4(self.src_addr) if self.ipv4 else self.src_addr

    @property
    def dst_mapped(self):
        return map_ipv4(self.dst_addr) if self.ipv4 else self.dst_addr

    def field_value(self, code):
        """Value ``v`` that a split node with field ``code`` compares."""
        if code == FIELD_SRC_ADDR:
            return self.src_mapped
        if code == FIELD_DST_ADDR:
            return self.dst_mapped
        if code == FIELD_SRC_PORT:
            return self.src_port
        if code == FIELD_DST_PORT:
            return self.dst_port
        if code == FIELD_PROTOCOL:
            return self.protocol
        return 0

    def replace(self, **changes):
        return replace(self, **changes)


def pack_key(key):
    return key.to_int()


def unpack_key(word):
    return Key.from_int(word)


@dataclass(frozen=True)
class Rule(_Packed):
    """The 483 rule-field bits shared by leaf slots and spill entries.

    The defaults match every key. Addresses are in the mapped 128-bit space,
    so an IPv4 /n prefix has length 96 + n (see ``ipv4_prefix``).
    """

    LAYOUT = RULE_LAYOUT

    src_value: int = 0
    src_len: int = 0
    dst_value: int = 0
    dst_len: int = 0
    src_port_lo: int = 0
    src_port_hi: int = PORT_MAX
    dst_port_lo: int = 0
    dst_port_hi: int = PORT_MAX
    length_lo: int = 0
    length_hi: int = 0xFFFF
    proto_value: int = 0
    proto_mask: int = 0
    vlan_value: int = 0
    vlan_mask: int = 0
    dscp_value: int = 0
    dscp_mask: int = 0
    flags_value: int = 0
    flags_mask: int = 0
    ingress_value: int = 0
    ingress_mask: int = 0
    priority: int = 0
    rule_id: int = 0

    @property
    def rank(self):
        """Sort key of the winner order: lower wins."""
        return (self.priority, self.rule_id)

    def matches(self, key):
        """The match conditions of the Classification section, one by one."""
        src_mask = prefix_mask(self.src_len)
        dst_mask = prefix_mask(self.dst_len)
        if key.src_mapped & src_mask != self.src_value & src_mask:
            return False
        if key.dst_mapped & dst_mask != self.dst_value & dst_mask:
            return False
        if not self.src_port_lo <= key.src_port <= self.src_port_hi:
            return False
        if not self.dst_port_lo <= key.dst_port <= self.dst_port_hi:
            return False
        if not self.length_lo <= key.frame_length <= self.length_hi:
            return False
        masked = (
            (key.protocol, self.proto_value, self.proto_mask),
            (key.vlan, self.vlan_value, self.vlan_mask),
            (key.dscp, self.dscp_value, self.dscp_mask),
            (key.tcp_flags, self.flags_value, self.flags_mask),
            (key.ingress_port, self.ingress_value, self.ingress_mask),
        )
        return all(value & mask == expected & mask for value, expected, mask in masked)

    def field_range(self, code):
        """Inclusive range of split-field values that can match this rule.

        For the protocol the range covers every value that agrees with the
        masked bits, so it can be wider than the matching set.
        """
        if code == FIELD_SRC_ADDR:
            return prefix_range(self.src_value, self.src_len)
        if code == FIELD_DST_ADDR:
            return prefix_range(self.dst_value, self.dst_len)
        if code == FIELD_SRC_PORT:
            return self.src_port_lo, self.src_port_hi
        if code == FIELD_DST_PORT:
            return self.dst_port_lo, self.dst_port_hi
        if code == FIELD_PROTOCOL:
            low = self.proto_value & self.proto_mask
            return low, low | (~self.proto_mask & 0xFF)
        raise ValueError(f"field code {code}")

    def replace(self, **changes):
        return replace(self, **changes)


def prefix_range(value, length):
    mask = prefix_mask(length)
    low = value & mask
    return low, low | (ADDR_MAX ^ mask)


def pack_rule(rule):
    return rule.to_int()


def unpack_rule(word):
    return Rule.from_int(word & mask_bits(RULE_BITS))


@dataclass(frozen=True)
class Result(_Packed):
    """One result beat: the 64-bit TDATA and the route and meter fields of its TUSER."""

    LAYOUT = RESULT_LAYOUT

    tag: int = 0
    rule_id: int = 0
    hit: int = 0
    spill_hit: int = 0
    err_uncorrectable: int = 0
    err_bad_key: int = 0
    action: Action = field(default_factory=Action)
    next_hop: int = 0
    route_id: int = 0
    route_hit: int = 0
    metered: int = 0
    color: int = 0

    def to_int(self):
        values = {name: getattr(self, name) for name, _, _ in RESULT_LAYOUT}
        values["action"] = self.action.to_int()
        return pack(RESULT_LAYOUT, values)

    def tuser(self):
        values = {name: getattr(self, name) for name, _, _ in SIDEBAND_LAYOUT if name != "reserved"}
        values["reserved"] = 0
        return pack(SIDEBAND_LAYOUT, values)

    @classmethod
    def from_int(cls, word, tuser=0):
        values = unpack(RESULT_LAYOUT, word)
        values["action"] = Action.from_int(values["action"])
        sideband = unpack(SIDEBAND_LAYOUT, tuser)
        del sideband["reserved"]
        return cls(**values, **sideband)

    def to_dict(self):
        """Flat dict with the action fields under their own names, then the route fields."""
        values = {name: getattr(self, name) for name, _, _ in RESULT_LAYOUT if name != "action"}
        values.update({name: getattr(self.action, name) for name, _, _ in ACTION_LAYOUT})
        values.update({name: getattr(self, name) for name, _, _ in SIDEBAND_LAYOUT if name != "reserved"})
        return values

    def replace(self, **changes):
        return replace(self, **changes)


def pack_result(result):
    return result.to_int()


def sideband_reserved(tuser):
    """Bits 63:35 of a TUSER word, which must read as zero."""
    return unpack(SIDEBAND_LAYOUT, tuser)["reserved"]


def unpack_result(word):
    return Result.from_int(word)


@dataclass(frozen=True)
class Pointer(_Packed):
    LAYOUT = POINTER_LAYOUT

    level: int = LEVEL_NONE
    address: int = 0
    count: int = 0


NO_POINTER = Pointer()


@dataclass(frozen=True)
class CutParams(_Packed):
    LAYOUT = CUT_PARAMS_LAYOUT

    src_shift: int = 0
    src_bits: int = 0
    dst_shift: int = 0
    dst_bits: int = 0

    @property
    def index_bits(self):
        return min(self.src_bits, 8) + min(self.dst_bits, 8)


@dataclass(frozen=True)
class CutWord:
    pointer: Pointer = NO_POINTER
    params: CutParams = field(default_factory=CutParams)

    def to_int(self):
        return pack(CUT_WORD_LAYOUT, {"pointer": self.pointer.to_int(), "params": self.params.to_int()})

    @classmethod
    def from_int(cls, word):
        values = unpack(CUT_WORD_LAYOUT, word)
        return cls(Pointer.from_int(values["pointer"]), CutParams.from_int(values["params"]))


@dataclass(frozen=True)
class SplitNode:
    field: int = FIELD_SRC_ADDR
    thresholds: tuple = (0, 0, 0)
    children: tuple = (NO_POINTER, NO_POINTER, NO_POINTER, NO_POINTER)

    def to_int(self):
        values = {"field": self.field}
        for index in range(3):
            values[f"t{index}"] = self.thresholds[index]
        for index in range(4):
            values[f"child{index}"] = self.children[index].to_int()
        return pack(SPLIT_NODE_LAYOUT, values)

    @classmethod
    def from_int(cls, word):
        values = unpack(SPLIT_NODE_LAYOUT, word)
        return cls(
            values["field"],
            tuple(values[f"t{index}"] for index in range(3)),
            tuple(Pointer.from_int(values[f"child{index}"]) for index in range(4)),
        )


@dataclass(frozen=True)
class LeafSlot:
    rule: Rule = field(default_factory=Rule)
    action_index: int = 0
    valid: int = 1

    def to_int(self):
        return pack(
            LEAF_SLOT_LAYOUT,
            {"rule": self.rule.to_int(), "action_index": self.action_index, "valid": self.valid},
        )

    @classmethod
    def from_int(cls, word):
        values = unpack(LEAF_SLOT_LAYOUT, word)
        return cls(Rule.from_int(values["rule"]), values["action_index"], values["valid"])


@dataclass(frozen=True)
class SpillEntry:
    rule: Rule = field(default_factory=Rule)
    action: Action = field(default_factory=Action)

    def to_int(self):
        return pack(SPILL_ENTRY_LAYOUT, {"rule": self.rule.to_int(), "action": self.action.to_int()})

    @classmethod
    def from_int(cls, word):
        values = unpack(SPILL_ENTRY_LAYOUT, word)
        return cls(Rule.from_int(values["rule"]), Action.from_int(values["action"]))

    def stage_words(self):
        """The sixteen SPILL_STAGE register values, SPILL_STAGE0 first."""
        return spill_stage_words(self.to_int())


def spill_stage_words(entry_word):
    return [(entry_word >> (32 * index)) & 0xFFFFFFFF for index in range(SPILL_STAGE_WORDS)]


def spill_from_stage_words(words):
    if len(words) != SPILL_STAGE_WORDS:
        raise ValueError(f"{len(words)} staging words")
    entry = 0
    for index, word in enumerate(words):
        entry |= (word & 0xFFFFFFFF) << (32 * index)
    return entry


@dataclass(frozen=True)
class Descriptor:
    """Root descriptor of one tree."""

    valid: int = 0
    region: int = 0
    params: CutParams = field(default_factory=CutParams)
    pointer: Pointer = NO_POINTER

    def to_int(self):
        return pack(
            DESCRIPTOR_LAYOUT,
            {
                "valid": self.valid,
                "region": self.region,
                "params": self.params.to_int(),
                "pointer": self.pointer.to_int(),
            },
        )

    @classmethod
    def from_int(cls, word):
        values = unpack(DESCRIPTOR_LAYOUT, word)
        return cls(
            values["valid"],
            values["region"],
            CutParams.from_int(values["params"]),
            Pointer.from_int(values["pointer"]),
        )

    def data_words(self):
        """(DESC_DATA0, DESC_DATA1) register values."""
        word = self.to_int()
        return word & 0xFFFFFFFF, word >> 32


@dataclass(frozen=True)
class RouteSelect(_Packed):
    """A profile's route select: one table per family, each with an enable bit."""

    LAYOUT = ROUTE_SELECT_LAYOUT

    ipv4_table: int = 0
    ipv4_enable: int = 0
    ipv6_table: int = 0
    ipv6_enable: int = 0

    @classmethod
    def tables(cls, ipv4_table=None, ipv6_table=None):
        """Select from table numbers, None leaving that family's enable clear."""
        return cls(
            ipv4_table=ipv4_table or 0,
            ipv4_enable=int(ipv4_table is not None),
            ipv6_table=ipv6_table or 0,
            ipv6_enable=int(ipv6_table is not None),
        )

    @property
    def routes(self):
        return bool(self.ipv4_enable or self.ipv6_enable)

    def table(self, ipv4):
        """Table that a key of this family walks, or None."""
        if ipv4:
            return self.ipv4_table if self.ipv4_enable else None
        return self.ipv6_table if self.ipv6_enable else None


NO_ROUTES = RouteSelect()


def pack_action_row(words):
    """Packs up to four 29-bit action words (ints or Actions) into one beat."""
    if len(words) > ACTION_WORDS_PER_ROW:
        raise ValueError(f"{len(words)} action words in one row")
    row = 0
    for index, word in enumerate(words):
        value = word.to_int() if isinstance(word, Action) else int(word)
        if value >> ACTION_BITS:
            raise ValueError(f"action word {value:#x} is wider than {ACTION_BITS} bits")
        row |= value << (ACTION_WORD_STRIDE * index)
    return row


def unpack_action_row(row):
    return [
        Action.from_int((row >> (ACTION_WORD_STRIDE * index)) & mask_bits(ACTION_BITS))
        for index in range(ACTION_WORDS_PER_ROW)
    ]


def row_beats(data, beats):
    """Splits a row into 128-bit beats, beat 0 holding bits 127:0."""
    return [(data >> (BEAT_BITS * index)) & mask_bits(BEAT_BITS) for index in range(beats)]


def row_bytes(data, beats):
    """Little-endian bytes of a row as they travel on the image port."""
    return data.to_bytes(beats * BEAT_BITS // 8, "little")


def pack_leaf_slot(slot):
    return slot.to_int()


def unpack_leaf_slot(word):
    return LeafSlot.from_int(word)


def pack_spill_entry(entry):
    return entry.to_int()


def unpack_spill_entry(word):
    return SpillEntry.from_int(word)


def pack_descriptor(descriptor):
    return descriptor.to_int()


def unpack_descriptor(word):
    return Descriptor.from_int(word)


def pack_pointer(pointer):
    return pointer.to_int()


def unpack_pointer(word):
    return Pointer.from_int(word)


def pack_cut_params(params):
    return params.to_int()


def unpack_cut_params(word):
    return CutParams.from_int(word)


def pack_cut_word(word):
    return word.to_int()


def unpack_cut_word(word):
    return CutWord.from_int(word)


def pack_split_node(node):
    return node.to_int()


def unpack_split_node(word):
    return SplitNode.from_int(word)
