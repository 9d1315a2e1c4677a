import random

import pytest

from skmodel import geometry, rulegen
from skmodel.builder import build_route_table, build_tree
from skmodel.fields import RESET_ACTION, Action, Key, Result, RouteSelect, Rule, ipv4_prefix
from skmodel.refmodel import ModelError, RefModel
from skmodel.walker import walk

FAIL = Action(verdict=0, flow_mark=0xDEAD)
PERMIT = Action(verdict=1)
DROP = Action(verdict=0)
MAPPED = 0xFFFF << 32


def model(**changes):
    settings = dict(profiles=4, trees=2, leaf_size=8, rules=2048, spill=16)
    settings.update(changes)
    return RefModel(**settings)


def ipv4_route(address, length, rule_id):
    value, mapped = ipv4_prefix(address, length)
    return Rule(dst_value=value, dst_len=mapped, priority=128 - mapped, rule_id=rule_id)


def ipv6_route(value, length, rule_id):
    return Rule(dst_value=value, dst_len=length, priority=128 - length, rule_id=rule_id)


def ipv4_key(address, profile=0, **others):
    return Key(dst_addr=address, ipv4=1, profile=profile, **others)


def routing(reference, profile, cycle, ipv4_table=None, ipv6_table=None, hop=0):
    reference.stage_route_select(profile, ipv4_table, ipv6_table)
    reference.stage_default_next_hop(profile, hop)
    return reference.commit(profile, cycle)


def test_reset_state():
    reference = model()
    result = reference.classify(Key(tag=9), 0)
    assert result == Result(tag=9, action=RESET_ACTION)
    assert reference.expected_tuser(Key(tag=9), 0) == 0
    assert reference.route_table(Key(), 0) is None


def test_bad_key_takes_the_fail_next_hop():
    reference = model()
    reference.set_fail_next_hop(0x1234, 40)
    reference.set_fail_action(FAIL, 40)
    assert reference.classify(Key(profile=4), 39).next_hop == 0
    result = reference.classify(Key(profile=4, tag=3), 40)
    assert result == Result(tag=3, err_bad_key=1, action=FAIL, next_hop=0x1234)
    assert reference.expected_tuser(Key(profile=63), 41) == 0x1234
    with pytest.raises(ModelError):
        reference.set_fail_next_hop(1, 39)
    with pytest.raises(ModelError):
        reference.set_fail_next_hop(0x10000, 50)


def test_route_versions_change_at_the_commit_point():
    reference = model()
    routing(reference, 0, 10, ipv4_table=1, hop=0x99)
    reference.route_commit(1, 100, [(ipv4_route(0x0A000000, 8, 5), 0x11)])
    reference.route_commit(1, 200, [(ipv4_route(0x0A000000, 8, 6), 0x22)])
    key = ipv4_key(0x0A010203)
    assert reference.classify(key, 98).next_hop == 0x99
    assert not reference.classify(key, 99).route_hit
    assert reference.classify(key, 100) == Result(next_hop=0x11, route_id=5, route_hit=1)
    assert reference.classify(key, 199).route_id == 5
    assert reference.expected_tuser(key, 200) == 0x22 | 6 << 16 | 1 << 31
    assert reference.route_version(1, 150).cycle == 100
    with pytest.raises(ModelError):
        reference.route_commit(1, 150, [])
    with pytest.raises(ModelError):
        reference.route_commit(4, 300, [])


def test_select_and_default_next_hop_are_staged_until_commit():
    reference = model()
    reference.route_commit(0, 0, [(ipv4_route(0xC0000200, 24, 7), 0x70)])
    reference.stage_route_select(2, ipv4_table=0)
    reference.stage_default_next_hop(2, 0x55)
    key = ipv4_key(0xC0000201, profile=2)
    other = ipv4_key(0xC6336401, profile=2)
    assert reference.classify(key, 50) == Result()
    reference.commit(2, 52)
    for cycle, hit in ((50, 0), (51, 0), (52, 1), (53, 1)):
        assert reference.classify(key, cycle).route_hit == hit
    assert reference.classify(other, 51).next_hop == 0
    assert reference.classify(other, 52).next_hop == 0x55
    assert reference.classify(key.replace(profile=1), 60).route_hit == 0

    # a second commit takes the values staged by then
    reference.stage_default_next_hop(2, 0x66)
    assert reference.classify(other, 60).next_hop == 0x55
    reference.commit(2, 61, route_select=RouteSelect(), default_next_hop=0x67)
    assert reference.classify(other, 61).next_hop == 0x67
    assert reference.classify(key, 61).route_hit == 0
    assert reference.classify(key, 60).route_hit == 1


def test_families_keep_to_their_own_table():
    # an IPv6 table with ::/0 and short prefixes beside an IPv4 table without a default route
    reference = model()
    reference.route_commit(0, 0, [(ipv4_route(0x0A000000, 8, 1), 4)])
    reference.route_commit(1, 0, [(ipv6_route(0, 0, 2), 7), (ipv6_route(0x2001 << 112, 16, 3), 8)])
    routing(reference, 0, 0, ipv4_table=0, ipv6_table=1, hop=0x3333)
    assert reference.classify(ipv4_key(0xC0000201), 1) == Result(next_hop=0x3333)
    assert reference.classify(ipv4_key(0x0A010203), 1) == Result(next_hop=4, route_id=1, route_hit=1)
    mapped = Key(dst_addr=MAPPED | 0x0A010203)
    assert reference.classify(mapped, 1) == Result(next_hop=7, route_id=2, route_hit=1)
    assert reference.classify(Key(dst_addr=0x2001 << 112 | 5), 1).next_hop == 8

    # one family enabled: the other misses to the default next hop
    routing(reference, 1, 5, ipv6_table=1, hop=0x4444)
    assert reference.classify(ipv4_key(0x0A010203, profile=1), 5) == Result(next_hop=0x4444)
    assert reference.classify(mapped.replace(profile=1), 5).next_hop == 7
    assert reference.route_table(ipv4_key(0, profile=1), 5) is None
    assert reference.route_table(mapped.replace(profile=1), 5) == 1


def test_one_table_serves_every_selecting_profile():
    reference = model()
    for profile in range(3):
        routing(reference, profile, 0, ipv4_table=3, hop=profile)
    reference.route_commit(3, 20, [(ipv4_route(0x0A000000, 8, 1), 0x100)])
    reference.route_commit(3, 30, [(ipv4_route(0x0A000000, 8, 2), 0x200)])
    for profile in range(3):
        key = ipv4_key(0x0A000001, profile=profile)
        assert reference.classify(key, 19) == Result(next_hop=profile)
        assert reference.classify(key, 20).next_hop == 0x100
        assert reference.classify(key, 30).route_id == 2
    assert reference.classify(ipv4_key(0x0A000001, profile=3), 30).route_hit == 0


def test_route_winner_by_priority_then_route_id():
    reference = model()
    port_route = ipv4_route(0x0A000000, 8, 9).replace(priority=10, dst_port_lo=80, dst_port_hi=80)
    entries = [
        (ipv4_route(0x0A000000, 8, 9), 1),
        (ipv4_route(0x0A000000, 8, 3).replace(priority=20), 2),
        (ipv4_route(0x0A000000, 16, 4).replace(priority=20), 3),
        (port_route, 4),
    ]
    reference.route_commit(0, 0, entries)
    routing(reference, 0, 0, ipv4_table=0)
    key = ipv4_key(0x0A000001, dst_port=81)
    assert reference.classify(key, 1).route_id == 3
    assert reference.classify(key.replace(dst_port=80), 1).next_hop == 4
    assert reference.classify(key.replace(dst_addr=0x0A010001), 1).route_id == 3
    with pytest.raises(ModelError):
        reference.route_commit(0, 2, [(ipv4_route(0, 0, 1), 1), (ipv4_route(0, 0, 1), 2)])


def test_routes_never_change_tdata():
    reference = model()
    acl = [(Rule(priority=4, rule_id=40), PERMIT)]
    reference.commit(0, 0, trees={0: acl})
    reference.route_commit(0, 0, [(ipv4_route(0, 0, 1), 0xABCD)])
    key = ipv4_key(0x01020304, tag=0x77)
    before = reference.expected(key, 5)
    routing(reference, 0, 10, ipv4_table=0)
    assert reference.expected(key, 10) == before
    assert reference.classify(key, 10) == Result(
        tag=0x77, rule_id=40, hit=1, action=PERMIT, next_hop=0xABCD, route_id=1, route_hit=1
    )


def test_route_conflict_is_refused():
    reference = model()
    reference.commit(0, 0, trees={1: [(Rule(rule_id=1), DROP)]})
    reference.stage_route_select(0, ipv4_table=0)
    with pytest.raises(ModelError):
        reference.commit(0, 5)
    reference.commit(0, 5, trees={1: []})
    assert reference.version(0, 5).route_select.routes
    with pytest.raises(ModelError):
        reference.commit(0, 6, trees={1: [(Rule(rule_id=2), DROP)]})
    with pytest.raises(ModelError):
        reference.stage_route_select(0, ipv6_table=4)

    # one tree: a routing profile keeps the spill bank only
    single = model(trees=1)
    single.stage_route_select(1, ipv6_table=2)
    single.commit(1, 0, spill=[(Rule(priority=3, rule_id=8), PERMIT)])
    single.route_commit(2, 0, [(ipv6_route(0, 0, 5), 9)])
    assert single.classify(Key(profile=1), 1) == Result(
        rule_id=8, hit=1, spill_hit=1, action=PERMIT, next_hop=9, route_id=5, route_hit=1
    )


def test_invalid_table_gives_a_miss():
    reference = model()
    routing(reference, 0, 0, ipv4_table=0, hop=0x42)
    reference.route_commit(0, 10, [(ipv4_route(0, 0, 1), 1)])
    reference.route_commit(0, 20, [])
    assert reference.classify(ipv4_key(5), 15).route_hit == 1
    assert reference.classify(ipv4_key(5), 20) == Result(next_hop=0x42)


def route_setup(trees=2):
    geometry_ = geometry.Geometry(profiles=4, trees=trees, leaf_size=8, rules=2048, spill=16)
    last = trees - 1
    entries = rulegen.route_set(5, "ipv4", 300, id_space=2048)
    image = build_route_table(entries, geometry_, geometry.even_bounds(geometry_, last, 0, 4), 0)
    acl = rulegen.generate("acl-small-4", id_space=2048, catch_all=False)
    trees_ = {}
    if trees > 1:
        trees_[0] = build_tree(acl, 8, geometry_, geometry.even_bounds(geometry_, 0, 0, 4), 0, 0)
    last_tree = build_tree(acl, 8, geometry_, geometry.even_bounds(geometry_, last, 1, 4), 1, last)
    reference = model(trees=trees)
    reference.set_fail_action(FAIL, 0)
    reference.set_fail_next_hop(0xFA11, 0)
    reference.route_commit(2, 0, image)
    routing(reference, 0, 0, ipv4_table=2, hop=0x1111)
    reference.commit(0, 0, trees=trees_)
    reference.commit(1, 0, trees={last: last_tree})
    return reference, entries, image, last_tree


def test_uncorrectable_error_on_the_route_walk():
    reference, entries, image, _ = route_setup()
    keys = rulegen.route_keys(entries, 200, "walk", profile=0, family="ipv4")
    hits = [key for key in keys if reference.classify(key, 1).route_hit]
    assert len(hits) > 100
    key = hits[0]
    reads = reference.path(key, 1, pipelines={1})[0]
    assert reads == walk(image, key).reads
    memory_id, row = reads[-1]
    reference.mark_uncorrectable(memory_id, row, 10)
    assert reference.classify(key, 9).route_hit
    result = reference.classify(key, 10)
    assert result == Result(tag=key.tag, err_uncorrectable=1, action=FAIL, next_hop=0xFA11)
    assert reference.expected_tuser(key, 10) == 0xFA11
    for other in hits[1:]:
        marked = (memory_id, row) in walk(image, other).reads
        assert bool(reference.classify(other, 10).err_uncorrectable) == marked

    # an IPv6 key of the same profile has no table, so it walks nothing there
    ipv6 = Key(dst_addr=MAPPED | (key.dst_addr & 0xFFFFFFFF), tag=1)
    assert reference.classify(ipv6, 10) == reference.classify(ipv6, 9)
    assert not reference.classify(ipv6, 10).err_uncorrectable
    reference.clear_uncorrectable(memory_id, row, 20)
    assert reference.classify(key, 20).route_hit


def test_routing_profile_skips_its_last_pipeline_tree():
    reference, entries, image, last_tree = route_setup()
    rng = random.Random(6)
    acl_keys = [
        rulegen.key_for_rule(rule, rng, profile=1, ipv4=bool(index % 2))
        for index, (rule, _) in enumerate(rng.choices(last_tree.rules, k=200))
    ]
    marked = walk(last_tree, acl_keys[0]).reads[0]
    reference.mark_uncorrectable(*marked, 5)
    hit = [key for key in acl_keys if marked in walk(last_tree, key).reads]
    assert hit and all(reference.classify(key, 6).err_uncorrectable for key in hit)
    for key in hit:
        routed = key.replace(profile=0)
        if marked not in walk(image, routed).reads:
            assert not reference.classify(routed, 6).err_uncorrectable
    for key in hit:
        routed = key.replace(profile=0)
        walks = reference.walks(routed, 6)
        if key.ipv4:
            assert walks[1].reads == walk(image, routed).reads
        else:
            assert 1 not in walks
    assert {key.ipv4 for key in hit} == {0, 1}


def test_single_pipeline_route_walk():
    reference, entries, image, _ = route_setup(trees=1)
    assert image.pipeline == 0
    keys = rulegen.route_keys(entries, 100, "single", profile=0, family="ipv4")
    key = next(key for key in keys if reference.classify(key, 1).route_hit)
    memory_id, row = walk(image, key).reads[0]
    reference.mark_uncorrectable(memory_id, row, 3)
    assert reference.classify(key, 3).err_uncorrectable


def test_route_images_and_rule_images_are_kept_apart():
    reference, entries, image, last_tree = route_setup()
    with pytest.raises(ModelError):
        reference.route_commit(0, 5, last_tree)
    with pytest.raises(ModelError):
        reference.commit(2, 5, trees={0: image})
    invalid = build_route_table(entries[:10], image.geometry, image.bounds, 0)
    invalid.descriptor = invalid.descriptor.__class__(valid=0, region=0)
    reference.route_commit(2, 6, invalid)
    keys = rulegen.route_keys(entries, 50, "invalid", profile=0, family="ipv4")
    assert not any(reference.classify(key, 6).route_hit for key in keys)


def test_model_agrees_with_walks_of_route_images():
    rng = random.Random(4)
    reference, entries, image, _ = route_setup()
    keys = rulegen.route_keys(entries, 600, "agree", profile=0, family="ipv4")
    for key in keys:
        cycle = rng.randrange(1, 50)
        result = reference.classify(key, cycle)
        walked = walk(image, key)
        assert (result.route_hit, result.route_id, result.next_hop) == (
            (1, walked.rule.rule_id, walked.action_index) if walked.hit else (0, 0, 0x1111)
        )
