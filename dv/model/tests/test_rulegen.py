import random

import pytest

from skmodel import rulegen
from skmodel.fields import PORT_MAX, Rule, is_ipv4_mapped, prefix_mask


def test_names():
    assert rulegen.parse_name("fw-small-1") == ("fw", 300)
    assert rulegen.parse_name("mix-large-7") == ("mix", 2000)
    assert rulegen.parse_name("acl6-750-2") == ("acl6", 750)
    for bad in ("fw-small", "xx-small-1", "fw-299-1", "fw-2001-1", "fw-small-a"):
        with pytest.raises(ValueError):
            rulegen.parse_name(bad)


def test_deterministic():
    assert rulegen.generate("ipc-small-1") == rulegen.generate("ipc-small-1")
    assert rulegen.generate("ipc-small-1") != rulegen.generate("ipc-small-2")
    assert rulegen.hit_keys(rulegen.generate("fw-small-1"), 50, "k") == rulegen.hit_keys(
        rulegen.generate("fw-small-1"), 50, "k"
    )


def overlapping(rules):
    prefixes = {(rule.src_value & prefix_mask(rule.src_len), rule.src_len) for rule in rules if rule.src_len}
    prefixes |= {(rule.dst_value & prefix_mask(rule.dst_len), rule.dst_len) for rule in rules if rule.dst_len}
    for value, length in prefixes:
        for other_value, other_length in prefixes:
            if other_length > length and other_value & prefix_mask(length) == value:
                return True
    return False


@pytest.mark.parametrize("name", rulegen.rule_set_names())
def test_rule_set_contents(name):
    pairs = rulegen.generate(name)
    rules = [rule for rule, _ in pairs]
    family, size = rulegen.parse_name(name)
    assert len(rules) == size
    ids = [rule.rule_id for rule in rules]
    assert len(set(ids)) == len(ids) and max(ids) < rulegen.default_id_space(size)
    priorities = [rule.priority for rule in rules]
    assert len(set(priorities)) < len(priorities)
    assert sum(rule == Rule(priority=rule.priority, rule_id=rule.rule_id) for rule in rules) == 2
    ports = [(rule.dst_port_lo, rule.dst_port_hi) for rule in rules] + [
        (rule.src_port_lo, rule.src_port_hi) for rule in rules
    ]
    assert any(low == 0 and high < PORT_MAX for low, high in ports)
    assert any(low > 0 and high == PORT_MAX for low, high in ports)
    assert any(low == high for low, high in ports)
    assert any(rule.proto_mask not in (0, 0xFF) for rule in rules)
    assert overlapping(rules)
    mapped = [is_ipv4_mapped(rule.src_value, rule.src_len) or is_ipv4_mapped(rule.dst_value, rule.dst_len)
              for rule in rules]
    if family.endswith("6"):
        assert not any(mapped)
    elif family == "mix":
        assert 0.3 * size < sum(mapped) < 0.8 * size
    else:
        assert sum(mapped) > 0.9 * size
    for rule in rules:
        assert rule.to_int() >= 0
        assert rule.length_lo <= rule.length_hi


def test_without_catch_all():
    rules = [rule for rule, _ in rulegen.generate("fw-small-1", catch_all=False)]
    assert not any(rule == Rule(priority=rule.priority, rule_id=rule.rule_id) for rule in rules)


def test_id_space():
    pairs = rulegen.generate("acl-small-1", id_space=32768)
    assert max(rule.rule_id for rule, _ in pairs) >= 1024
    with pytest.raises(ValueError):
        rulegen.generate("acl-small-1", id_space=256)


def test_keys_for_rules():
    rng = random.Random(1)
    pairs = rulegen.generate("mix-small-1")
    for rule, _ in pairs:
        for edge in (None, "low", "high"):
            key = rulegen.key_for_rule(rule, rng, profile=3, edge=edge)
            assert rule.matches(key) and key.profile == 3
    ipv4 = [key for key in rulegen.hit_keys(pairs, 500, "form") if key.ipv4]
    assert ipv4 and any(key.src_addr >> 32 for key in ipv4) and any(key.reserved for key in ipv4)


def test_miss_keys():
    pairs = rulegen.generate("acl-small-2", catch_all=False)
    keys = rulegen.miss_keys(pairs, 300, "miss")
    assert len(keys) == 300
    for key in keys:
        assert not any(rule.matches(key) for rule, _ in pairs)
    assert rulegen.miss_keys(rulegen.generate("acl-small-2"), 10, "miss") == []


def test_boundary_and_port_keys():
    pairs = rulegen.generate("fw-small-1")
    keys = rulegen.boundary_keys(pairs, 500, "edge")
    assert any(key.src_port == 0 and key.dst_port in (0, PORT_MAX) for key in keys)
    assert any(key.dst_port == PORT_MAX for key in keys)
    randoms = rulegen.random_keys(500, "edge")
    assert any(key.src_port == 0 for key in randoms) and any(key.dst_port == PORT_MAX for key in randoms)


def test_dump():
    text = rulegen.dump(rulegen.generate("fw-small-1")[:3])
    assert len(text.splitlines()) == 3 and "action" in text
