"""Rule-set and key generators.

A rule set is named ``family-size-number`` (for example ``fw-small-1``). The
families are ``fw``, ``acl`` and ``ipc`` (IPv4 firewall, router ACL and
ipchains styles), ``fw6``, ``acl6`` and ``ipc6`` (their IPv6 forms) and
``mix`` (both). The size is ``small`` (300 rules), ``medium`` (1,000),
``large`` (2,000) or a number from 300 to 2,000. The whole name seeds the
generator, so one name always gives the same rules. Forwarding tables of one
address family come from ``route_set`` and their keys from ``route_keys``.
"""

from __future__ import annotations

import random

from .fields import (
    ADDR_MAX,
    FIELD_DST_ADDR,
    FIELD_DST_PORT,
    FIELD_PROTOCOL,
    FIELD_SRC_ADDR,
    FIELD_SRC_PORT,
    IPV4_MAPPED,
    IPV4_MAPPED_LEN,
    PORT_MAX,
    VERDICT_DROP,
    VERDICT_PERMIT,
    VERDICT_QUEUE,
    VERDICT_SOFTWARE,
    Action,
    Key,
    Rule,
    ipv4_prefix,
    is_ipv4_mapped,
    prefix_mask,
)

FAMILIES = ("fw", "acl", "ipc", "fw6", "acl6", "ipc6", "mix")
SIZES = {"small": 300, "medium": 1000, "large": 2000}
MIN_RULES = 300
MAX_RULES = 2000

TCP = 6
UDP = 17
ICMP = 1
ICMPV6 = 58
GRE = 47
ESP = 50

SERVICES = (20, 21, 22, 23, 25, 53, 80, 110, 123, 143, 161, 389, 443, 445, 514, 636, 993, 995,
            1433, 1521, 3306, 3389, 5060, 5432, 8080, 8443)
PORT_RANGES = ((0, 1023), (1024, PORT_MAX), (0, PORT_MAX), (49152, PORT_MAX), (6000, 6063),
               (0, 0), (PORT_MAX, PORT_MAX), (0, 1), (PORT_MAX - 1, PORT_MAX), (8000, 8999))
PROTOCOL_MASKS = ((TCP, 0xFF), (UDP, 0xFF), (ICMP, 0xFF), (0, 0), (TCP, 0xFE), (0x10, 0xF0),
                  (GRE, 0xFF), (ESP, 0xFF))

IPV6_BASE = 0x20010DB8 << 96


def parse_name(name):
    """(family, rule count) of a rule-set name."""
    parts = name.split("-")
    if len(parts) != 3 or parts[0] not in FAMILIES:
        raise ValueError(f"rule-set name {name!r} is not family-size-number")
    size = SIZES.get(parts[1])
    if size is None:
        size = int(parts[1])
    if not MIN_RULES <= size <= MAX_RULES:
        raise ValueError(f"rule-set size {size} is outside {MIN_RULES} to {MAX_RULES}")
    int(parts[2])
    return parts[0], size


def default_id_space(count):
    space = 1024
    while space < count:
        space *= 2
    return space


class _Policy:
    def __init__(self, rng, ipv6):
        self.rng = rng
        self.ipv6 = ipv6
        self.sites = [self.site() for _ in range(rng.randint(6, 14))]
        self.servers = [self.host(self.rng.choice(self.sites)) for _ in range(rng.randint(30, 80))]
        self.subnets = [self.subnet(self.rng.choice(self.sites)) for _ in range(rng.randint(30, 90))]
        self.external = [self.external_prefix() for _ in range(rng.randint(20, 60))]

    # address pools, each a (value, length) in the mapped space

    def site(self):
        if self.ipv6:
            return IPV6_BASE | self.rng.getrandbits(16) << 80, 48
        return ipv4_prefix(10 << 24 | self.rng.getrandbits(8) << 16, 16)

    def subnet(self, site):
        value, length = site
        if self.ipv6:
            extra = self.rng.choice((8, 16))
        else:
            extra = self.rng.choice((4, 8, 8, 12))
        bits = self.rng.getrandbits(extra) << (128 - length - extra)
        return (value | bits) & prefix_mask(length + extra), length + extra

    def host(self, site):
        value, length = site
        return value | self.rng.getrandbits(128 - length), 128

    def external_prefix(self):
        if self.ipv6:
            length = self.rng.choice((24, 32, 40, 48, 64, 128))
            value = (0x2 << 124 | self.rng.getrandbits(124)) & prefix_mask(length)
            return value, length
        length = self.rng.choice((8, 12, 16, 20, 24, 28, 32))
        return ipv4_prefix(self.rng.getrandbits(32), length)

    def any_address(self):
        return 0, 0

    def nested(self, prefix):
        """A prefix inside ``prefix`` or containing it, for overlaps."""
        value, length = prefix
        if self.rng.random() < 0.5 and length < 128:
            extra = self.rng.randint(1, min(16, 128 - length))
            bits = self.rng.getrandbits(extra) << (128 - length - extra)
            return (value | bits) & prefix_mask(length + extra), length + extra
        floor = 96 + 8 if is_ipv4_mapped(value, length) else 16
        shorter = self.rng.randint(max(floor, length - 12), max(floor, length))
        return value & prefix_mask(shorter), shorter

    def pick(self, *pools):
        pool = self.rng.choice(pools)
        return self.rng.choice(pool)

    # other fields

    def service_ports(self):
        roll = self.rng.random()
        if roll < 0.55:
            port = self.rng.choice(SERVICES)
            return port, port
        if roll < 0.8:
            return self.rng.choice(PORT_RANGES)
        low = self.rng.randint(0, PORT_MAX)
        high = self.rng.randint(low, min(PORT_MAX, low + self.rng.choice((0, 15, 255, 4095))))
        return low, high

    def client_ports(self):
        roll = self.rng.random()
        if roll < 0.6:
            return 0, PORT_MAX
        if roll < 0.85:
            return 1024, PORT_MAX
        return self.rng.choice(PORT_RANGES)

    def protocol(self, choices=None):
        if choices is None:
            choices = PROTOCOL_MASKS
        value, mask = self.rng.choice(choices)
        if self.ipv6 and value == ICMP and mask == 0xFF:
            value = ICMPV6
        return value, mask

    def action(self):
        roll = self.rng.random()
        if roll < 0.45:
            verdict, queue = VERDICT_PERMIT, 0
        elif roll < 0.8:
            verdict, queue = VERDICT_DROP, 0
        elif roll < 0.95:
            verdict, queue = VERDICT_QUEUE, self.rng.randrange(64)
        else:
            verdict, queue = VERDICT_SOFTWARE, 0
        return Action(
            verdict=verdict,
            queue=queue,
            mirror=int(self.rng.random() < 0.1),
            rate_class=self.rng.randrange(16),
            flow_mark=self.rng.getrandbits(16),
        )


def _fields(src, dst, **others):
    values = {"src_value": src[0], "src_len": src[1], "dst_value": dst[0], "dst_len": dst[1]}
    values.update(others)
    return values


def _firewall_rule(policy):
    rng = policy.rng
    roll = rng.random()
    if roll < 0.35:
        # inbound to a server
        protocol = policy.protocol(((TCP, 0xFF), (UDP, 0xFF)))
        src_port = policy.client_ports()
        dst_port = policy.service_ports()
        return _fields(
            policy.pick(policy.external, [policy.any_address()]),
            rng.choice(policy.servers),
            src_port_lo=src_port[0], src_port_hi=src_port[1],
            dst_port_lo=dst_port[0], dst_port_hi=dst_port[1],
            proto_value=protocol[0], proto_mask=protocol[1],
        )
    if roll < 0.6:
        # outbound from a subnet
        protocol = policy.protocol()
        dst_port = policy.service_ports()
        return _fields(
            rng.choice(policy.subnets),
            policy.pick(policy.external, [policy.any_address()]),
            dst_port_lo=dst_port[0], dst_port_hi=dst_port[1],
            proto_value=protocol[0], proto_mask=protocol[1],
        )
    if roll < 0.72:
        # block list
        return _fields(rng.choice(policy.external), policy.any_address())
    if roll < 0.82:
        # established sessions: ACK without SYN
        return _fields(
            policy.any_address(),
            policy.nested(rng.choice(policy.subnets)),
            proto_value=TCP, proto_mask=0xFF, flags_value=0x10, flags_mask=0x12,
        )
    if roll < 0.92:
        # host to host
        protocol = policy.protocol()
        return _fields(
            rng.choice(policy.servers),
            rng.choice(policy.servers),
            proto_value=protocol[0], proto_mask=protocol[1],
        )
    # overlapping prefixes of a subnet
    base = rng.choice(policy.subnets)
    return _fields(policy.nested(base), policy.nested(rng.choice(policy.sites)))


def _acl_rule(policy):
    rng = policy.rng
    src = policy.pick(policy.subnets, policy.external, policy.sites)
    dst = policy.pick(policy.subnets, policy.external, policy.servers)
    if rng.random() < 0.2:
        src = policy.nested(src)
    protocol = policy.protocol()
    values = _fields(src, dst, proto_value=protocol[0], proto_mask=protocol[1])
    operator = rng.random()
    if operator < 0.3:
        port = rng.choice(SERVICES)
        values.update(dst_port_lo=port, dst_port_hi=port)
    elif operator < 0.45:
        limit = rng.randint(0, PORT_MAX)
        values.update(dst_port_lo=0, dst_port_hi=limit)
    elif operator < 0.6:
        limit = rng.randint(0, PORT_MAX)
        values.update(dst_port_lo=limit, dst_port_hi=PORT_MAX)
    elif operator < 0.75:
        low, high = rng.choice(PORT_RANGES)
        values.update(src_port_lo=low, src_port_hi=high)
    if rng.random() < 0.15:
        values.update(dscp_value=rng.randrange(64), dscp_mask=rng.choice((0x3F, 0x38)))
    if rng.random() < 0.15:
        values.update(vlan_value=rng.randrange(1, 4095), vlan_mask=0xFFF)
    if rng.random() < 0.1:
        low = rng.choice((0, 64, 128, 1500))
        values.update(length_lo=low, length_hi=max(low, rng.choice((127, 1518, 9216, PORT_MAX))))
    return values


def _ipchains_rule(policy):
    rng = policy.rng
    interface = rng.randrange(16)
    values = {}
    if rng.random() < 0.5:
        values.update(ingress_value=interface, ingress_mask=rng.choice((0xFF, 0xF0, 0x0F)))
    if rng.random() < 0.5:
        src, dst = policy.pick(policy.subnets, policy.external), policy.any_address()
    else:
        src, dst = policy.any_address(), policy.pick(policy.subnets, policy.servers)
    if rng.random() < 0.2:
        src, dst = (policy.nested(src), dst) if src[1] else (src, policy.nested(dst))
    protocol = policy.protocol()
    values.update(_fields(src, dst, proto_value=protocol[0], proto_mask=protocol[1]))
    if rng.random() < 0.6:
        low, high = policy.service_ports()
        values.update(dst_port_lo=low, dst_port_hi=high)
    if rng.random() < 0.3:
        low, high = policy.client_ports()
        values.update(src_port_lo=low, src_port_hi=high)
    if rng.random() < 0.1:
        values.update(length_lo=0, length_hi=rng.choice((63, 127, 575)))
    if rng.random() < 0.1:
        values.update(flags_value=0x02, flags_mask=0x02)
    return values


_FAMILY_RULES = {"fw": _firewall_rule, "acl": _acl_rule, "ipc": _ipchains_rule}


def generate(name, id_space=None, first_priority=0, catch_all=True):
    """Deterministic list of (Rule, Action) pairs for a rule-set name.

    Rule IDs are distinct and drawn from ``range(id_space)`` (by default the
    smallest power of two from 1,024 that holds the set). Priorities follow
    the rule order, with runs of equal priorities. With ``catch_all`` the
    last two rules are fully wildcarded, share one priority and differ in
    rule ID and action, so no key misses. Without it the set has no fully
    wildcarded rule.
    """
    family, count = parse_name(name)
    rng = random.Random(name)
    id_space = id_space or default_id_space(count)
    if id_space < count:
        raise ValueError(f"{count} rules do not fit an ID space of {id_space}")
    ids = rng.sample(range(id_space), count)
    policies = {False: _Policy(rng, False), True: _Policy(rng, True)}
    style = family.rstrip("6")
    pairs = []
    priority = first_priority
    for position in range(count):
        if catch_all and position >= count - 2:
            values = {}
        else:
            ipv6 = family.endswith("6") or (family == "mix" and rng.random() < 0.4)
            make = _FAMILY_RULES[rng.choice(("fw", "acl", "ipc")) if style == "mix" else style]
            values = make(policies[ipv6])
        if rng.random() > 0.15:
            priority += rng.choice((1, 1, 1, 2, 5))
        rule = Rule(priority=min(priority, 0xFFFF), rule_id=ids[position], **values)
        pairs.append((rule, policies[False].action()))
    if catch_all:
        last = pairs[-1][0].replace(priority=pairs[-2][0].priority)
        pairs[-1] = (last, pairs[-1][1])
    return pairs


# a deep tree: cut 0 on the byte below the site prefix, cut 1 on the next
# byte, then a chain of rules under one host that only the split levels part
DEEP_SPOKES = (0x10, 0x50, 0x90)
DEEP_HUB = 0xD0
DEEP_HUB_SPOKES = (0x10, 0x50)
DEEP_CHAIN = 0x90
DEEP_SPOKE_RULES = 3
DEEP_CHAIN_EXTRA = 24


def deep_set(seed, ipv6, leaf_size, ids, first_priority=0):
    """(Rule, Action) pairs for one tree that walks every level when built with
    ``build_tree(..., deep=True)``.

    Destinations sit in one site: a few rules on each of three subnets that
    cut 0 parts, a few on each of two hosts or subnets below a fourth subnet
    that cut 1 parts, and ``leaf_size + 24`` rules under one destination with
    nested prefixes and narrow source prefixes, port ranges and protocols,
    which only the split levels can part. Sources are never small, so the cuts
    use destination bits only. ``ids`` gives the rule IDs, one a rule.
    """
    rng = random.Random(seed)
    policy = _Policy(rng, ipv6)
    if ipv6:
        site, site_len = IPV6_BASE | rng.getrandbits(16) << 80, 48
    else:
        site, site_len = ipv4_prefix(10 << 24 | rng.getrandbits(8) << 16, 16)

    def below(value, length, byte):
        return value | byte << (128 - length - 8), length + 8

    def source():
        if ipv6:
            length = rng.choice((16, 24, 32, 40))
            return (0x2 << 124 | rng.getrandbits(124)) & prefix_mask(length), length
        return ipv4_prefix(rng.getrandbits(32), rng.choice((0, 4, 8, 12)))

    def ports(width):
        low = rng.randrange(PORT_MAX - width)
        return low, low + rng.randrange(width)

    def rule(dst, **others):
        src = source()
        dst_ports = ports(64)
        protocol = rng.choice(((TCP, 0xFF), (UDP, 0xFF), (0x10, 0xF0), (0, 0)))
        values = _fields(
            src, dst, dst_port_lo=dst_ports[0], dst_port_hi=dst_ports[1],
            proto_value=protocol[0], proto_mask=protocol[1],
        )
        values.update(others)
        return values

    shapes = []
    for byte in DEEP_SPOKES:
        subnet = below(site, site_len, byte)
        shapes += [rule(subnet) for _ in range(DEEP_SPOKE_RULES)]
    hub = below(site, site_len, DEEP_HUB)
    for byte in DEEP_HUB_SPOKES:
        shapes += [rule(below(*hub, byte)) for _ in range(DEEP_SPOKE_RULES)]
    chain = below(*hub, DEEP_CHAIN)
    host = chain[0] | rng.getrandbits(128 - chain[1])
    for _ in range(leaf_size + DEEP_CHAIN_EXTRA):
        length = rng.randint(chain[1], 128)
        src_ports = ports(4096)
        shapes.append(
            rule((host & prefix_mask(length), length), src_port_lo=src_ports[0], src_port_hi=src_ports[1])
        )
    if len(ids) < len(shapes):
        raise ValueError(f"{len(shapes)} rules need as many IDs, {len(ids)} given")
    pairs = []
    priority = first_priority
    for values, rule_id in zip(shapes, ids):
        priority += rng.choice((1, 1, 2))
        pairs.append((Rule(priority=priority, rule_id=rule_id, **values), policy.action()))
    rng.shuffle(pairs)
    return pairs


def deep_set_size(leaf_size):
    return (len(DEEP_SPOKES) + len(DEEP_HUB_SPOKES)) * DEEP_SPOKE_RULES + leaf_size + DEEP_CHAIN_EXTRA


def rule_set_names():
    """The names the self-checks and the top-level tests sweep."""
    return [
        "fw-small-1", "acl-small-1", "ipc-small-1", "fw6-small-1", "acl6-small-1",
        "ipc6-small-1", "mix-small-1", "fw-medium-1", "mix-medium-1", "acl-large-1",
    ]


def dump(pairs):
    """Readable text of a rule set, one rule a line."""
    lines = []
    for rule, action in pairs:
        lines.append(
            f"{rule.priority:5d} {rule.rule_id:5d} "
            f"src {rule.src_value:032x}/{rule.src_len} dst {rule.dst_value:032x}/{rule.dst_len} "
            f"sport {rule.src_port_lo}-{rule.src_port_hi} dport {rule.dst_port_lo}-{rule.dst_port_hi} "
            f"len {rule.length_lo}-{rule.length_hi} proto {rule.proto_value:#04x}/{rule.proto_mask:#04x} "
            f"vlan {rule.vlan_value:#05x}/{rule.vlan_mask:#05x} "
            f"dscp {rule.dscp_value:#04x}/{rule.dscp_mask:#04x} "
            f"flags {rule.flags_value:#04x}/{rule.flags_mask:#04x} "
            f"in {rule.ingress_value:#04x}/{rule.ingress_mask:#04x} action {action.to_int():#010x}"
        )
    return "\n".join(lines) + "\n"


# keys


def _point(rng, value, length, edge):
    low = value & prefix_mask(length)
    high = low | (ADDR_MAX ^ prefix_mask(length))
    if edge == "low":
        return low
    if edge == "high":
        return high
    return low | (rng.getrandbits(128) & (ADDR_MAX ^ prefix_mask(length)))


def _v4_form(value, length):
    """The mapped IPv4 prefix inside (value, length), or None if it has none."""
    length = min(length, 128)
    if length >= 96:
        return (value, length) if is_ipv4_mapped(value, length) else None
    if IPV4_MAPPED & prefix_mask(length) == value & prefix_mask(length):
        return IPV4_MAPPED, 96
    return None


def _masked(rng, value, mask, width):
    return (value & mask) | (rng.getrandbits(width) & ~mask & ((1 << width) - 1))


def _in_range(rng, low, high, edge):
    if edge == "low":
        return low
    if edge == "high":
        return high
    return rng.randint(low, high) if low <= high else low


def key_for_rule(rule, rng, profile=0, edge=None, ipv4=None):
    """A key inside ``rule``; ``edge`` of "low" or "high" takes range ends.

    ``ipv4`` None picks the key form at random where both addresses allow the
    IPv4 form. IPv4 keys carry junk in address bits 127:32 and in the reserved
    bits, which the block must ignore.
    """
    src_v4 = _v4_form(rule.src_value, rule.src_len)
    dst_v4 = _v4_form(rule.dst_value, rule.dst_len)
    if ipv4 is None:
        ipv4 = src_v4 is not None and dst_v4 is not None and rng.random() < 0.7
    if ipv4 and (src_v4 is None or dst_v4 is None):
        raise ValueError(f"rule {rule.rule_id} has no IPv4 keys")
    if ipv4:
        src = _point(rng, *src_v4, edge) & 0xFFFFFFFF | rng.getrandbits(96) << 32
        dst = _point(rng, *dst_v4, edge) & 0xFFFFFFFF | rng.getrandbits(96) << 32
    else:
        src = _point(rng, rule.src_value, rule.src_len, edge)
        dst = _point(rng, rule.dst_value, rule.dst_len, edge)
    if rule.length_lo > rule.length_hi:
        raise ValueError(f"rule {rule.rule_id} has an empty length range")
    return Key(
        src_addr=src,
        dst_addr=dst,
        src_port=_in_range(rng, rule.src_port_lo, rule.src_port_hi, edge),
        dst_port=_in_range(rng, rule.dst_port_lo, rule.dst_port_hi, edge),
        protocol=_masked(rng, rule.proto_value, rule.proto_mask, 8),
        vlan=_masked(rng, rule.vlan_value, rule.vlan_mask, 12),
        dscp=_masked(rng, rule.dscp_value, rule.dscp_mask, 6),
        tcp_flags=_masked(rng, rule.flags_value, rule.flags_mask, 8),
        ingress_port=_masked(rng, rule.ingress_value, rule.ingress_mask, 8),
        frame_length=_in_range(rng, rule.length_lo, rule.length_hi, edge),
        profile=profile,
        tag=rng.getrandbits(16),
        ipv4=int(ipv4),
        reserved=rng.getrandbits(15) if ipv4 else 0,
    )


def _rules(pairs):
    return [item if isinstance(item, Rule) else item[0] for item in pairs]


def hit_keys(pairs, count, seed, profile=0):
    """Keys each inside a random rule, a third of them at a range end."""
    rng = random.Random(seed)
    rules = _rules(pairs)
    keys = []
    for _ in range(count):
        edge = rng.choice((None, None, None, None, "low", "high"))
        keys.append(key_for_rule(rng.choice(rules), rng, profile, edge))
    return keys


def random_keys(count, seed, profile=0):
    """Keys with random fields, a third of them IPv4 and a fifth at port 0 or 65535."""
    rng = random.Random(seed)
    keys = []
    for _ in range(count):
        ipv4 = rng.random() < 0.35
        keys.append(
            Key(
                src_addr=rng.getrandbits(128),
                dst_addr=rng.getrandbits(128),
                src_port=rng.choice((0, PORT_MAX)) if rng.random() < 0.2 else rng.getrandbits(16),
                dst_port=rng.choice((0, PORT_MAX)) if rng.random() < 0.2 else rng.getrandbits(16),
                protocol=rng.choice((TCP, UDP, ICMP, rng.getrandbits(8))),
                vlan=rng.getrandbits(12),
                dscp=rng.getrandbits(6),
                tcp_flags=rng.getrandbits(8),
                ingress_port=rng.getrandbits(8),
                frame_length=rng.getrandbits(16),
                profile=profile,
                tag=rng.getrandbits(16),
                ipv4=int(ipv4),
            )
        )
    return keys


def miss_keys(pairs, count, seed, profile=0, tries=20):
    """Keys that match no rule: a hit key pushed just outside its rule.

    Gives fewer than ``count`` keys when the set has a catch-all.
    """
    rng = random.Random(seed)
    rules = _rules(pairs)
    if any(Rule(priority=rule.priority, rule_id=rule.rule_id) == rule for rule in rules):
        return []
    keys = []
    attempts = 0
    while len(keys) < count and attempts < count * tries:
        attempts += 1
        rule = rng.choice(rules)
        key = key_for_rule(rule, rng, profile, ipv4=False)
        key = _outside(rule, key, rng)
        if key is not None and not any(other.matches(key) for other in rules):
            keys.append(key)
    return keys


def _outside(rule, key, rng):
    moves = []
    if rule.src_port_lo > 0:
        moves.append({"src_port": rule.src_port_lo - 1})
    if rule.src_port_hi < PORT_MAX:
        moves.append({"src_port": rule.src_port_hi + 1})
    if rule.dst_port_lo > 0:
        moves.append({"dst_port": rule.dst_port_lo - 1})
    if rule.dst_port_hi < PORT_MAX:
        moves.append({"dst_port": rule.dst_port_hi + 1})
    prefixes = (("src_addr", rule.src_value, rule.src_len), ("dst_addr", rule.dst_value, rule.dst_len))
    for name, value, length in prefixes:
        if 0 < length:
            low = value & prefix_mask(length)
            high = low | (ADDR_MAX ^ prefix_mask(length))
            if low > 0:
                moves.append({name: low - 1})
            if high < ADDR_MAX:
                moves.append({name: high + 1})
    if rule.proto_mask:
        moves.append({"protocol": (rule.proto_value ^ rule.proto_mask) & 0xFF})
    if not moves:
        return None
    return key.replace(**rng.choice(moves))


def boundary_keys(pairs, count, seed, profile=0):
    """Keys on prefix and range boundaries: first and last address of a
    prefix and one past each, port and length range ends and one past each,
    and ports 0 and 65535."""
    rng = random.Random(seed)
    rules = _rules(pairs)
    keys = []
    while len(keys) < count:
        rule = rng.choice(rules)
        key = key_for_rule(rule, rng, profile, ipv4=False)
        choice = rng.randrange(5)
        if choice == 0:
            name, value, length = rng.choice(
                (("src_addr", rule.src_value, rule.src_len), ("dst_addr", rule.dst_value, rule.dst_len))
            )
            low = value & prefix_mask(length)
            high = low | (ADDR_MAX ^ prefix_mask(length))
            point = rng.choice((low, high, low - 1, high + 1))
            key = key.replace(**{name: point & ADDR_MAX})
        elif choice == 1:
            name = rng.choice(("src_port", "dst_port"))
            low = getattr(rule, name + "_lo")
            high = getattr(rule, name + "_hi")
            key = key.replace(**{name: min(PORT_MAX, max(0, rng.choice((low, high, low - 1, high + 1))))})
        elif choice == 2:
            key = key.replace(src_port=rng.choice((0, PORT_MAX)), dst_port=rng.choice((0, PORT_MAX)))
        elif choice == 3:
            point = rng.choice((rule.length_lo, rule.length_hi, rule.length_lo - 1, rule.length_hi + 1))
            key = key.replace(frame_length=min(0xFFFF, max(0, point)))
        keys.append(key)
    return keys


FIELD_NAMES = {
    FIELD_SRC_ADDR: "src_addr",
    FIELD_DST_ADDR: "dst_addr",
    FIELD_SRC_PORT: "src_port",
    FIELD_DST_PORT: "dst_port",
    FIELD_PROTOCOL: "protocol",
}
FIELD_MAX = {
    FIELD_SRC_ADDR: ADDR_MAX,
    FIELD_DST_ADDR: ADDR_MAX,
    FIELD_SRC_PORT: PORT_MAX,
    FIELD_DST_PORT: PORT_MAX,
    FIELD_PROTOCOL: 0xFF,
}


def threshold_keys(images, pairs, count, seed, profile=0):
    """Keys whose split field sits exactly on a threshold of one of
    ``images`` or one above it, other fields inside a random rule."""
    rng = random.Random(seed)
    rules = _rules(pairs)
    thresholds = [item for image in images for item in image.thresholds]
    if not thresholds:
        return []
    keys = []
    while len(keys) < count:
        code, threshold = rng.choice(thresholds)
        value = threshold + rng.choice((0, 0, 1))
        if value > FIELD_MAX[code]:
            value = threshold
        key = key_for_rule(rng.choice(rules), rng, profile, ipv4=False)
        keys.append(key.replace(**{FIELD_NAMES[code]: value}))
    return keys


def key_mix(pairs, images, count, seed, profile=0):
    """Hits, boundaries, thresholds, misses and random keys in one shuffled list."""
    rng = random.Random(seed)
    share = max(1, count // 5)
    keys = hit_keys(pairs, 2 * share, f"{seed}/hit", profile)
    keys += boundary_keys(pairs, share, f"{seed}/boundary", profile)
    keys += threshold_keys(images, pairs, share, f"{seed}/threshold", profile)
    keys += miss_keys(pairs, share // 2, f"{seed}/miss", profile)
    keys += random_keys(count - len(keys), f"{seed}/random", profile) if count > len(keys) else []
    rng.shuffle(keys)
    return keys[:count]


# route sets

ROUTE_FAMILIES = ("ipv4", "ipv6")
IPV4_WIDTH = 32
IPV6_WIDTH = 128
IPV6_GLOBAL = 0b001 << 125
IPV6_MAPPED = IPV4_MAPPED
NEXT_HOP_POOL = 48


def route_priority(mapped_length):
    """Priority of a route of the mapped destination length: the longest prefix wins."""
    return 128 - mapped_length


def route_rule(family, prefix, length, rule_id):
    """A route entry for a prefix of the family's own form: every field but the
    destination a wildcard."""
    if family == "ipv4":
        value, mapped = ipv4_prefix(prefix, length)
    else:
        value, mapped = prefix & prefix_mask(length), length
    return Rule(dst_value=value, dst_len=mapped, priority=route_priority(mapped), rule_id=rule_id)


class _RouteTable:
    """Distinct prefixes of one family, grown in the shape of a forwarding table.

    ``cover`` counts, for each prefix, the prefixes that hold it, itself
    included. A prefix is added only while no address is then covered by
    more than ``depth`` prefixes.
    """

    def __init__(self, rng, family, depth):
        self.rng = rng
        self.family = family
        self.depth = depth
        self.width = IPV4_WIDTH if family == "ipv4" else IPV6_WIDTH
        self.prefixes = []
        self.cover = {}

    def mask(self, length):
        return ((1 << length) - 1) << (self.width - length)

    def holders(self, value, length):
        return [
            (value & self.mask(outer), outer)
            for outer in range(length)
            if (value & self.mask(outer), outer) in self.cover
        ]

    def add(self, value, length):
        value &= self.mask(length)
        if (value, length) in self.cover:
            return False
        shift = self.width - length
        inside = [
            prefix for prefix in self.prefixes if prefix[1] > length and prefix[0] >> shift == value >> shift
        ]
        cover = len(self.holders(value, length)) + 1
        if max([cover] + [self.cover[prefix] + 1 for prefix in inside]) > self.depth:
            return False
        for prefix in inside:
            self.cover[prefix] += 1
        self.cover[(value, length)] = cover
        self.prefixes.append((value, length))
        return True

    def below(self, parent, extra):
        value, length = parent
        extra = min(extra, self.width - length)
        return value | self.rng.getrandbits(extra) << (self.width - length - extra), length + extra

    def parents(self, longest):
        return [
            prefix
            for prefix in self.prefixes
            if 0 < prefix[1] <= longest and self.cover[prefix] < self.depth
        ]

    def address(self):
        if self.family == "ipv4":
            return self.rng.randrange(1, 224) << 24 | self.rng.getrandbits(24)
        return IPV6_GLOBAL | self.rng.getrandbits(125)

    def aggregate(self):
        if self.family == "ipv4":
            return self.address(), self.rng.choice((8, 10, 12, 13, 14, 16))
        return self.address(), self.rng.choice((16, 20, 24, 28, 32))

    def specific(self):
        if self.family == "ipv4":
            return self.address(), self.rng.choice((19, 20, 21, 22, 22, 23, 24, 24, 24, 24, 24))
        return self.address(), self.rng.choice((32, 36, 40, 44, 48, 48, 48, 48, 56, 64))

    def nested(self):
        if self.family == "ipv4":
            parents = self.parents(22)
            if not parents:
                return self.specific()
            parent = self.rng.choice(parents)
            extra = self.rng.randint(1, min(12, 24 - parent[1]))
        else:
            parents = self.parents(60)
            if not parents:
                return self.specific()
            parent = self.rng.choice(parents)
            extra = 4 * self.rng.randint(1, min(6, (64 - parent[1]) // 4))
        return self.below(parent, extra)

    def host(self):
        inside = self.parents(self.width - 8)
        if inside and self.rng.random() < 0.7:
            value, length = self.rng.choice(inside)
            return self.below((value, length), self.width - length)
        return self.address(), self.width


def route_set(
    seed,
    family,
    count,
    default_route=True,
    host_routes=True,
    id_space=2048,
    first_id=0,
    mapped=True,
    depth=6,
):
    """(Rule, next hop) pairs of a forwarding table of one family.

    The table holds ``count`` distinct prefixes: a default route when
    ``default_route`` is set, aggregates, more-specific prefixes nested in
    them up to two levels deep, stand-alone prefixes and, with
    ``host_routes``, host routes (about one in twenty), most of them inside
    another prefix. No address is covered by more than ``depth`` prefixes,
    the default route included, so a leaf can hold the chain of prefixes
    over one address. An IPv6 table with ``mapped`` also holds two nested
    prefixes inside ``::ffff:0:0/96``, which only IPv6 keys may reach. Every
    entry follows the longest-prefix convention: priority 128 - n for a
    mapped destination length n, and a wildcard in every other field.
    Route IDs are ``first_id`` to ``first_id + count - 1`` in random order,
    all below ``id_space``. Next hops come from a small pool of neighbours
    with some unique values, 0 and 0xFFFF among them.
    """
    if family not in ROUTE_FAMILIES:
        raise ValueError(f"route family {family!r}")
    if count < 8:
        raise ValueError(f"a route set of {count} prefixes is too small")
    if depth < 3:
        raise ValueError(f"a nesting depth of {depth} leaves no room for nested prefixes")
    if not 0 <= first_id or first_id + count > id_space:
        raise ValueError(f"route IDs {first_id} to {first_id + count - 1} pass the ID space {id_space}")
    rng = random.Random(f"route/{family}/{seed}/{count}/{int(default_route)}{int(host_routes)}/{depth}")
    table = _RouteTable(rng, family, depth)

    if default_route:
        table.add(0, 0)
    if family == "ipv6" and mapped:
        outer = (IPV6_MAPPED | rng.getrandbits(32), 104)
        table.add(*outer)
        table.add(*table.below((outer[0] & table.mask(104), 104), 16))
    hosts = count // 20 if host_routes else 0
    aggregates = len(table.prefixes) + max(2, count // 30)
    while len(table.prefixes) < aggregates:
        table.add(*table.aggregate())
    while len(table.prefixes) < count - hosts:
        table.add(*(table.nested() if rng.random() < 0.45 else table.specific()))
    while len(table.prefixes) < count:
        table.add(*table.host())

    pool = [0, 0xFFFF] + [rng.randrange(1, 0xFFFF) for _ in range(NEXT_HOP_POOL)]
    ids = list(range(first_id, first_id + count))
    rng.shuffle(ids)
    pairs = []
    for (value, length), rule_id in zip(table.prefixes, ids):
        hop = rng.choice(pool) if rng.random() < 0.7 else rng.randrange(0x10000)
        pairs.append((route_rule(family, value, length, rule_id), hop))
    rng.shuffle(pairs)
    return pairs


def _route_prefix(rule, family):
    """(value, length) of a route entry in its family's own form."""
    if family == "ipv4":
        return rule.dst_value & 0xFFFFFFFF, rule.dst_len - IPV4_MAPPED_LEN
    return rule.dst_value & prefix_mask(rule.dst_len), rule.dst_len



def _route_key(rng, family, address, profile):
    """A key to ``address`` with every field that a route entry ignores random."""
    ipv4 = family == "ipv4"
    if ipv4:
        dst = address & 0xFFFFFFFF | rng.getrandbits(96) << 32
        src = rng.getrandbits(128)
    else:
        dst = address
        src = IPV6_BASE | rng.getrandbits(96) if rng.random() < 0.5 else rng.getrandbits(128)
    return Key(
        src_addr=src,
        dst_addr=dst,
        src_port=rng.choice((0, PORT_MAX)) if rng.random() < 0.1 else rng.getrandbits(16),
        dst_port=rng.choice((0, PORT_MAX)) if rng.random() < 0.1 else rng.getrandbits(16),
        protocol=rng.choice((TCP, UDP, ICMP, ICMPV6, rng.getrandbits(8))),
        vlan=rng.getrandbits(12),
        dscp=rng.getrandbits(6),
        tcp_flags=rng.getrandbits(8),
        ingress_port=rng.getrandbits(8),
        frame_length=rng.randint(40, 1518),
        profile=profile,
        tag=rng.getrandbits(16),
        ipv4=int(ipv4),
        reserved=rng.getrandbits(15) if ipv4 else 0,
    )


def route_keys(entries, count, seed, profile=0, family="ipv4"):
    """Keys of one family for a route set: inside a random prefix, on the
    first or last address of a prefix or one outside either end, and random
    addresses, which miss a table without a default route. IPv6 keys also
    land inside ``::ffff:0:0/96``. IPv4 keys carry junk in address bits
    127:32 and in the reserved bits."""
    if family not in ROUTE_FAMILIES:
        raise ValueError(f"route family {family!r}")
    rng = random.Random(f"{seed}/route-keys/{family}")
    width = IPV4_WIDTH if family == "ipv4" else IPV6_WIDTH
    top = (1 << width) - 1
    prefixes = [_route_prefix(rule, family) for rule, _ in entries]
    if not prefixes:
        raise ValueError("no route to draw keys from")
    keys = []
    while len(keys) < count:
        value, length = rng.choice(prefixes)
        low = value & (top ^ ((1 << (width - length)) - 1))
        high = low | ((1 << (width - length)) - 1)
        roll = rng.random()
        if roll < 0.35:
            address = low | rng.getrandbits(width - length) if length < width else low
        elif roll < 0.7:
            address = rng.choice((low, high, low - 1, high + 1))
            if not 0 <= address <= top:
                continue
        elif roll < 0.9 or family == "ipv4":
            address = rng.getrandbits(width)
            if family == "ipv6" and rng.random() < 0.5:
                address = IPV6_GLOBAL | rng.getrandbits(125)
        else:
            address = IPV6_MAPPED | rng.getrandbits(32)
        keys.append(_route_key(rng, family, address, profile))
    return keys
