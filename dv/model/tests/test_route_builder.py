from collections import Counter

import pytest

from skmodel import geometry, rulegen
from skmodel.builder import BuildError, build_route_table, normalize_routes
from skmodel.fields import LEVEL_CUT1, LEVEL_LEAF, TARGET_ACTION, TARGET_LEAF, LeafSlot, Rule
from skmodel.refmodel import linear_winner
from skmodel.walker import walk

CONFIGS = {
    "t2-2k": dict(trees=2, leaf_size=8, rules=2048),
    "t1-1k": dict(trees=1, leaf_size=8, rules=1024),
    "t4-1k-l4": dict(trees=4, leaf_size=4, rules=1024),
    "t4-4k": dict(trees=4, leaf_size=8, rules=4096),
}
# (family, prefixes, default route, host routes, configuration, nesting depth); each table
# takes half of the last pipeline, as a hitless update needs
CASES = [
    ("ipv4", 600, True, True, "t2-2k", 6),
    ("ipv6", 600, False, True, "t2-2k", 6),
    ("ipv4", 400, False, True, "t1-1k", 6),
    ("ipv6", 300, True, False, "t1-1k", 6),
    ("ipv4", 120, True, True, "t4-1k-l4", 4),
    ("ipv6", 120, False, True, "t4-1k-l4", 4),
    ("ipv4", 600, True, True, "t4-4k", 6),
    ("ipv6", 600, True, True, "t4-4k", 6),
]


def built(family, count, default, hosts, config, depth):
    geometry_ = geometry.Geometry(profiles=4, spill=16, **CONFIGS[config])
    last = geometry_.trees - 1
    bounds = geometry.even_bounds(geometry_, last, 1, 2)
    pairs = rulegen.route_set(21, family, count, default_route=default, host_routes=hosts,
                              id_space=geometry_.rules, depth=depth)
    return geometry_, bounds, pairs, build_route_table(pairs, geometry_, bounds, region=5)


def ranked(pairs):
    return sorted(pairs, key=lambda pair: pair[0].rank)


@pytest.mark.parametrize("family, count, default, hosts, config, depth", CASES)
def test_route_walks_agree_with_linear_search(family, count, default, hosts, config, depth):
    geometry_, bounds, pairs, image = built(family, count, default, hosts, config, depth)
    assert image.routes and not image.unplaced and not image.actions
    assert ranked(image.rules) == ranked(pairs)
    assert image.pipeline == geometry_.trees - 1
    assert image.descriptor.valid and image.descriptor.region == 5
    hops = dict((rule.rank, hop) for rule, hop in pairs)
    keys = rulegen.route_keys(pairs, 1200, f"walk/{config}", family=family)
    depths = Counter()
    for key in keys:
        walked = walk(image, key)
        winner = linear_winner(pairs, key)
        if winner is None:
            assert not walked.hit
            continue
        assert walked.hit and walked.rule.rank == winner.rank
        assert walked.action_index == hops[winner.rank]
        nodes = [level for level in walked.levels if level != LEVEL_LEAF]
        depths["splits" if any(level > LEVEL_CUT1 for level in nodes) else "cuts" if nodes else "leaf"] += 1
    assert depths["cuts"] + depths["splits"] > 0


@pytest.mark.parametrize("family, count, default, hosts, config, depth", CASES[:2])
def test_route_image_rows(family, count, default, hosts, config, depth):
    geometry_, bounds, pairs, image = built(family, count, default, hosts, config, depth)
    hops = {rule.rule_id: hop for rule, hop in pairs}
    slots_seen = 0
    for (target, row), data in image.memory.items():
        assert target != TARGET_ACTION
        if target == TARGET_LEAF:
            assert bounds.contains(target, row // geometry_.leaf_size)
            slot = LeafSlot.from_int(data)
            assert slot.valid and slot.action_index == hops[slot.rule.rule_id]
            slots_seen += 1
        else:
            assert bounds.contains(target, row)
    assert slots_seen == image.stats["slots"] >= count
    for address, data in image.writes():
        assert address >> 34 & 3 == geometry_.trees - 1 and address >> 27 & 0x7F == 5


def test_route_walks_reach_cuts_only_and_splits():
    geometry_, bounds, pairs, image = built(*CASES[0])
    kinds = Counter()
    for key in rulegen.route_keys(pairs, 2000, "levels", family="ipv4"):
        walked = walk(image, key)
        if walked.hit:
            nodes = [level for level in walked.levels if level != LEVEL_LEAF]
            kinds["splits" if any(level > LEVEL_CUT1 for level in nodes) else "cuts"] += bool(nodes)
    assert kinds["cuts"] >= 20 and kinds["splits"] >= 20, kinds


def test_route_table_that_does_not_fit():
    geometry_ = geometry.Geometry(profiles=4, trees=2, leaf_size=8, rules=2048, spill=16)
    small = geometry.Bounds({target: (0, 3) for target in geometry.TREE_TARGETS})
    pairs = rulegen.route_set(22, "ipv4", 300, id_space=2048)
    with pytest.raises(BuildError):
        build_route_table(pairs, geometry_, small, 0)
    image = build_route_table(pairs, geometry_, small, 0, allow_unplaced=True)
    assert image.unplaced and len(image.rules) + len(image.unplaced) == 300
    assert image.stats["slots"] <= 4 * geometry_.leaf_size


def test_route_entries_are_checked():
    with pytest.raises(ValueError):
        normalize_routes([(Rule(), 0x10000)])
    with pytest.raises(TypeError):
        normalize_routes([(Rule(), True)])
    with pytest.raises(TypeError):
        normalize_routes([(Rule(), "7")])
    assert normalize_routes([(Rule(rule_id=3), 7)]) == [(Rule(rule_id=3), 7)]
