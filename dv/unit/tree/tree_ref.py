"""Reference for the tree levels: row layouts and the lookup rules of a cut,
a split and a leaf, written from the specification, and a few generators of
keys and rules for the tests.

Keys, rules, pointers and rows are plain dicts of field values. Layouts list
(name, lsb, width) from the lowest bit up.
"""

ADDR_BITS = 128
ADDR_MAX = (1 << ADDR_BITS) - 1
PORT_MAX = 0xFFFF
KEY_BITS = 384
INDEX_BITS = 8
IPV4_MAPPED = 0xFFFF << 32
PREFIX_LENGTHS = (0, 1, 2, 64, 96, 97, 104, 120, 127, 128, 129, 200, 255)

LEVEL_NONE = 0
LEVEL_CUT0 = 1
LEVEL_CUT1 = 2
LEVEL_SPLIT0 = 3
LEVEL_LEAF = 9
SPLIT_LEVELS = 6

FIELD_SRC_ADDR = 0
FIELD_DST_ADDR = 1
FIELD_SRC_PORT = 2
FIELD_DST_PORT = 3
FIELD_PROTOCOL = 4

KEY = (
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

POINTER = (("level", 0, 4), ("address", 4, 16), ("count", 20, 4))

CUT_PARAM = (("src_shift", 0, 7), ("src_bits", 7, 4), ("dst_shift", 11, 7), ("dst_bits", 18, 4))

CUT_WORD = (("pointer", 0, 24), ("param", 24, 22))

SPLIT_NODE = (
    ("field", 0, 3),
    ("t0", 3, 128),
    ("t1", 131, 128),
    ("t2", 259, 128),
    ("child0", 387, 24),
    ("child1", 411, 24),
    ("child2", 435, 24),
    ("child3", 459, 24),
)

RULE = (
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
    ("prio", 452, 16),
    ("rule_id", 468, 15),
)

LEAF_SLOT = (("rule", 0, 483), ("action_index", 483, 16), ("valid", 499, 1))

DESCRIPTOR = (("valid", 0, 1), ("region", 1, 7), ("param", 8, 22), ("pointer", 30, 24))

TREE_RESULT = (
    ("action_index", 0, 16),
    ("rule_id", 16, 15),
    ("prio", 31, 16),
    ("uncorrectable", 47, 1),
    ("hit", 48, 1),
)

CUT_DATA_W = 46
SPLIT_DATA_W = 483
LEAF_DATA_W = 500

# key field, rule value and rule mask of the fields matched under a mask
MASKED_FIELDS = (
    ("protocol", "proto_value", "proto_mask"),
    ("vlan", "vlan_value", "vlan_mask"),
    ("dscp", "dscp_value", "dscp_mask"),
    ("tcp_flags", "flags_value", "flags_mask"),
    ("ingress_port", "ingress_value", "ingress_mask"),
)


def width(layout):
    return max(lsb + bits for _, lsb, bits in layout)


def pack(layout, values):
    word = 0
    for name, lsb, bits in layout:
        value = int(values.get(name, 0))
        if value < 0 or value >> bits:
            raise ValueError(f"{name} = {value:#x} does not fit in {bits} bits")
        word |= value << lsb
    return word


def unpack(layout, word):
    return {name: (word >> lsb) & ((1 << bits) - 1) for name, lsb, bits in layout}


def code_width(data_w):
    """Stored bits of one extended Hamming codeword."""
    check = 1
    while (1 << check) < data_w + check + 1:
        check += 1
    return data_w + check + 1


# rows in the memories' own layouts


def pointer(level, address=0, count=0):
    return {"level": level, "address": address, "count": count}


def cut_word(next_pointer, param=None):
    return pack(
        CUT_WORD,
        {"pointer": pack(POINTER, next_pointer), "param": pack(CUT_PARAM, param or {})},
    )


def split_node(field, thresholds, children):
    values = {"field": field}
    for index, threshold in enumerate(thresholds):
        values[f"t{index}"] = threshold
    for index, child in enumerate(children):
        values[f"child{index}"] = pack(POINTER, child)
    return pack(SPLIT_NODE, values)


def leaf_slot(rule, action_index, valid=1):
    return pack(LEAF_SLOT, {"rule": pack(RULE, rule), "action_index": action_index, "valid": valid})


def wildcard_rule(prio, rule_id):
    return {
        "src_port_hi": PORT_MAX,
        "dst_port_hi": PORT_MAX,
        "length_hi": 0xFFFF,
        "prio": prio,
        "rule_id": rule_id,
    }


# lookup rules


def prefix_mask(length):
    length = min(length, ADDR_BITS)
    return ADDR_MAX ^ ((1 << (ADDR_BITS - length)) - 1)


def rule_matches(rule, key):
    for addr, value, length in (
        ("src_addr", "src_value", "src_len"),
        ("dst_addr", "dst_value", "dst_len"),
    ):
        mask = prefix_mask(rule[length])
        if key[addr] & mask != rule[value] & mask:
            return False
    for field, low, high in (
        ("src_port", "src_port_lo", "src_port_hi"),
        ("dst_port", "dst_port_lo", "dst_port_hi"),
        ("frame_length", "length_lo", "length_hi"),
    ):
        if not rule[low] <= key[field] <= rule[high]:
            return False
    for field, value, mask in MASKED_FIELDS:
        if key[field] & rule[mask] != rule[value] & rule[mask]:
            return False
    return True


def cut_index(param, key):
    def bits_of(address, shift, count):
        count = min(count, INDEX_BITS)
        return (address >> shift) & ((1 << count) - 1)

    src = bits_of(key["src_addr"], param["src_shift"], param["src_bits"])
    dst = bits_of(key["dst_addr"], param["dst_shift"], param["dst_bits"])
    dst_bits = min(param["dst_bits"], INDEX_BITS)
    return ((src << dst_bits) | dst) & ((1 << INDEX_BITS) - 1)


def split_value(field, key):
    return {
        FIELD_SRC_ADDR: key["src_addr"],
        FIELD_DST_ADDR: key["dst_addr"],
        FIELD_SRC_PORT: key["src_port"],
        FIELD_DST_PORT: key["dst_port"],
        FIELD_PROTOCOL: key["protocol"],
    }.get(field, 0)


def split_child(node, key):
    value = split_value(node["field"], key)
    for index in range(3):
        if value <= node[f"t{index}"]:
            return index
    return 3


def leaf_slots(leaf_pointer, leaf_size, depth):
    """Slot numbers that a leaf pointer covers, in slot order."""
    count = min(leaf_pointer["count"], leaf_size)
    space = leaf_size * depth
    return [(leaf_pointer["address"] + offset) % space for offset in range(count)]


def best_of(candidates):
    """(prio, rule_id, action_index) of the winner of matching slots, or None."""
    if not candidates:
        return None
    return min(candidates, key=lambda found: (found[0], found[1]))


def miss():
    return {"hit": 0, "uncorrectable": 0, "prio": 0, "rule_id": 0, "action_index": 0}


def failed():
    return {"hit": 0, "uncorrectable": 1, "prio": 0, "rule_id": 0, "action_index": 0}


def hit(found):
    prio, rule_id, action_index = found
    return {"hit": 1, "uncorrectable": 0, "prio": prio, "rule_id": rule_id, "action_index": action_index}


def random_key(rng, **fields):
    key = {name: rng.getrandbits(bits) for name, _, bits in KEY}
    key["reserved"] = 0
    key.update(fields)
    return key


def rule_near(rng, key, prio=None, rule_id=None):
    """A rule built around a key, so that roughly half of them match it."""
    rule = wildcard_rule(
        rng.getrandbits(16) if prio is None else prio,
        rng.getrandbits(15) if rule_id is None else rule_id,
    )
    for addr, value, length in (
        ("src_addr", "src_value", "src_len"),
        ("dst_addr", "dst_value", "dst_len"),
    ):
        rule[length] = rng.choice(PREFIX_LENGTHS)
        rule[value] = key[addr] ^ rng.getrandbits(ADDR_BITS)
        keep = prefix_mask(rule[length])
        rule[value] = (key[addr] & keep) | (rule[value] & ~keep & ADDR_MAX)
        if rng.random() < 0.1 and 0 < rule[length]:
            bit = ADDR_BITS - 1 - rng.randrange(min(rule[length], ADDR_BITS))
            rule[value] ^= 1 << bit
    for field, low, high, top in (
        ("src_port", "src_port_lo", "src_port_hi", PORT_MAX),
        ("dst_port", "dst_port_lo", "dst_port_hi", PORT_MAX),
        ("frame_length", "length_lo", "length_hi", 0xFFFF),
    ):
        choice = rng.randrange(5)
        if choice == 1:
            rule[low] = rule[high] = key[field]
        elif choice == 2:
            rule[low] = rng.randint(0, key[field])
            rule[high] = rng.randint(key[field], top)
        elif choice == 3:
            rule[low] = rng.randint(0, top)
            rule[high] = rng.randint(0, top)
    for field, value, mask in MASKED_FIELDS:
        size = {"protocol": 8, "vlan": 12, "dscp": 6, "tcp_flags": 8, "ingress_port": 8}[field]
        if rng.random() < 0.4:
            rule[mask] = rng.getrandbits(size)
            rule[value] = key[field] if rng.random() < 0.8 else rng.getrandbits(size)
    return rule


def ipv4_key(rng, **fields):
    key = random_key(rng, ipv4=1, **fields)
    key["src_addr"] = IPV4_MAPPED | rng.getrandbits(32)
    key["dst_addr"] = IPV4_MAPPED | rng.getrandbits(32)
    return key
