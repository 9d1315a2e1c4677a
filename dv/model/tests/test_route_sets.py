import ast
import random
from pathlib import Path

import pytest

from skmodel import lpm, rulegen
from skmodel.fields import IPV4_MAPPED, Key, Rule, RouteSelect, prefix_mask
from skmodel.lpm import IPV4, IPV6, LongestPrefix
from skmodel.refmodel import RefModel

SETS = [
    ("ipv4", 400, True, True),
    ("ipv4", 1000, False, True),
    ("ipv4", 300, True, False),
    ("ipv6", 400, True, True),
    ("ipv6", 700, False, True),
    ("ipv6", 2000, False, False),
]


def own_prefix(rule, family):
    if family == "ipv4":
        return rule.dst_value & 0xFFFFFFFF, rule.dst_len - 96
    return rule.dst_value, rule.dst_len


def nested_in(prefix, prefixes, width):
    """True when a shorter prefix other than the default route holds ``prefix``."""
    value, length = prefix
    for outer in range(1, length):
        mask = ((1 << outer) - 1) << (width - outer)
        if (value & mask, outer) in prefixes:
            return True
    return False


@pytest.mark.parametrize("family, count, default, hosts", SETS)
def test_route_set_follows_the_convention(family, count, default, hosts):
    pairs = rulegen.route_set(11, family, count, default_route=default, host_routes=hosts, id_space=4096,
                              first_id=100)
    assert len(pairs) == count
    assert pairs == rulegen.route_set(11, family, count, default, hosts, 4096, first_id=100)
    assert sorted(rule.rule_id for rule, _ in pairs) == list(range(100, 100 + count))
    width = 32 if family == "ipv4" else 128
    prefixes = set()
    for rule, hop in pairs:
        assert 0 <= hop <= 0xFFFF
        assert rule.priority == 128 - rule.dst_len
        assert rule == Rule(dst_value=rule.dst_value, dst_len=rule.dst_len, priority=rule.priority,
                            rule_id=rule.rule_id)
        assert rule.dst_value & ~prefix_mask(rule.dst_len) == 0
        if family == "ipv4":
            assert rule.dst_len >= 96 and rule.dst_value >> 32 == IPV4_MAPPED >> 32
        prefixes.add(own_prefix(rule, family))
    assert len(prefixes) == count
    assert ((0, 0) in prefixes) == default
    assert any(length == width for _, length in prefixes) == hosts

    # nested prefixes below the default route, and host routes inside other prefixes
    nested = sum(1 for prefix in prefixes if nested_in(prefix, prefixes, width))
    assert nested >= count // 5
    if hosts:
        inside = [prefix for prefix in prefixes if prefix[1] == width and nested_in(prefix, prefixes, width)]
        assert len(inside) >= count // 50
    if family == "ipv6":
        assert sum(1 for value, length in prefixes if length >= 96 and value >> 32 == 0xFFFF) >= 2


def test_route_set_arguments():
    with pytest.raises(ValueError):
        rulegen.route_set(1, "ipx", 100)
    with pytest.raises(ValueError):
        rulegen.route_set(1, "ipv4", 100, id_space=1024, first_id=1000)
    assert rulegen.route_set(1, "ipv4", 100) != rulegen.route_set(2, "ipv4", 100)
    hops = {hop for _, hop in rulegen.route_set(3, "ipv6", 1500)}
    assert {0, 0xFFFF} <= hops and len(hops) > 100


@pytest.mark.parametrize("family", ["ipv4", "ipv6"])
def test_route_keys_reach_boundaries_and_misses(family):
    pairs = rulegen.route_set(12, family, 300, default_route=False, id_space=2048)
    keys = rulegen.route_keys(pairs, 2000, "keys", profile=3, family=family)
    assert len(keys) == 2000
    assert all(key.profile == 3 and key.ipv4 == (family == "ipv4") for key in keys)
    assert keys == rulegen.route_keys(pairs, 2000, "keys", profile=3, family=family)
    search = LongestPrefix(lpm.from_routes(pairs, family))
    width = 32 if family == "ipv4" else 128
    edges = {"first": 0, "last": 0, "below": 0, "above": 0}
    for rule, _ in pairs:
        value, length = own_prefix(rule, family)
        last = value | ((1 << (width - length)) - 1)
        edges["first"] += value in addresses(keys)
        edges["last"] += last in addresses(keys)
        edges["below"] += value - 1 in addresses(keys)
        edges["above"] += last + 1 in addresses(keys)
    assert min(edges.values()) >= 30, edges
    found = [search.lookup(*lpm.key_address(key)) for key in keys]
    assert sum(hop is None for hop in found) >= 200
    assert sum(hop is not None for hop in found) >= 1000
    if family == "ipv4":
        assert all(key.dst_addr >> 32 for key in keys[:50])
    else:
        assert sum(1 for key in keys if key.dst_addr >> 32 == 0xFFFF) >= 50


_address_cache = {}


def addresses(keys):
    found = _address_cache.get(id(keys))
    if found is None:
        found = _address_cache[id(keys)] = {lpm.key_address(key)[1] for key in keys}
    return found


def test_longest_prefix_by_hand():
    search = LongestPrefix([
        (0x0A000000, 8, IPV4, 1),
        (0x0A010000, 16, IPV4, 2),
        (0x0A010203, 32, IPV4, 3),
        (0, 0, IPV6, 7),
        (0x2001 << 112, 16, IPV6, 8),
    ])
    assert len(search) == 5
    assert search.lookup(IPV4, 0x0A010203) == 3
    assert search.lookup(IPV4, 0x0A010204) == 2
    assert search.lookup(IPV4, 0x0AFF0000) == 1
    assert search.lookup(IPV4, 0x0B000000) is None
    assert search.lookup(IPV6, 0xFFFF0A010203) == 7
    assert search.lookup(IPV6, 0x2001 << 112 | 1) == 8
    with pytest.raises(ValueError):
        LongestPrefix([(0x0A000001, 8, IPV4, 1)])
    with pytest.raises(ValueError):
        LongestPrefix([(0x0A000000, 8, IPV4, 1), (0x0A000000, 8, IPV4, 2)])
    with pytest.raises(ValueError):
        LongestPrefix([(0, 33, IPV4, 1)])
    with pytest.raises(ValueError):
        search.lookup(IPV4, 1 << 32)


def test_longest_prefix_forms():
    pairs = [(rulegen.route_rule("ipv4", 0xC0A80000, 16, 1), 5)]
    assert lpm.from_routes(pairs, IPV4) == [(0xC0A80000, 16, IPV4, 5)]
    assert lpm.from_routes(pairs, IPV6) == [(IPV4_MAPPED | 0xC0A80000, 112, IPV6, 5)]
    with pytest.raises(ValueError):
        lpm.from_routes([(rulegen.route_rule("ipv6", 0, 0, 1), 5)], IPV4)
    assert lpm.key_address(Key(dst_addr=7 << 32 | 9, ipv4=1)) == (IPV4, 9)
    assert lpm.key_address(Key(dst_addr=7 << 32 | 9)) == (IPV6, 7 << 32 | 9)


def test_longest_prefix_search_stands_apart():
    tree = ast.parse(Path(lpm.__file__).read_text())
    imports = [node for node in ast.walk(tree) if isinstance(node, (ast.Import, ast.ImportFrom))]
    assert not imports


@pytest.mark.parametrize("family, count, default, hosts", SETS)
def test_longest_prefix_agrees_with_the_model(family, count, default, hosts):
    pairs = rulegen.route_set(13, family, count, default_route=default, host_routes=hosts, id_space=4096)
    reference = RefModel(profiles=2, trees=1, leaf_size=8, rules=4096, spill=16)
    reference.route_commit(0, 0, pairs)
    select = RouteSelect.tables(0, None) if family == "ipv4" else RouteSelect.tables(None, 0)
    reference.commit(1, 0, route_select=select, default_next_hop=0xD00D)
    search = LongestPrefix(lpm.from_routes(pairs, family))
    keys = rulegen.route_keys(pairs, 1500, "agree", profile=1, family=family)
    hits = 0
    for key in keys:
        result = reference.classify(key, 1)
        hop = search.lookup(*lpm.key_address(key))
        if hop is None:
            assert (result.route_hit, result.next_hop) == (0, 0xD00D)
        else:
            hits += 1
            assert (result.route_hit, result.next_hop) == (1, hop)
    assert hits >= (1500 if default else 600)


def test_family_separation_against_longest_prefix():
    ipv4 = rulegen.route_set(14, "ipv4", 200, default_route=False)
    ipv6 = rulegen.route_set(14, "ipv6", 200, default_route=True, first_id=500)
    reference = RefModel(profiles=2, trees=2, leaf_size=8, rules=2048, spill=16)
    reference.route_commit(0, 0, ipv4)
    reference.route_commit(1, 0, ipv6)
    reference.commit(0, 0, route_select=RouteSelect.tables(0, 1), default_next_hop=0xBEEF)
    search = LongestPrefix(lpm.from_routes(ipv4, IPV4) + lpm.from_routes(ipv6, IPV6))
    rng = random.Random(5)
    keys = rulegen.route_keys(ipv4, 500, "v4", family="ipv4") + rulegen.route_keys(ipv6, 500, "v6", family="ipv6")
    keys += [Key(dst_addr=IPV4_MAPPED | key.dst_addr & 0xFFFFFFFF) for key in keys[:500]]
    misses = 0
    for key in keys:
        result = reference.classify(key.replace(tag=rng.getrandbits(16)), 1)
        hop = search.lookup(*lpm.key_address(key))
        misses += hop is None
        assert result.next_hop == (0xBEEF if hop is None else hop)
        assert result.route_hit == (hop is not None)
    assert misses >= 100
