import random
import time
from collections import Counter

import pytest

from skmodel import builder, geometry, rulegen
from skmodel.builder import BURST_BYTES, build_profile, build_tree, linear_search
from skmodel.fields import (
    LEVEL_LEAF,
    TARGET_ACTION,
    TARGET_BEATS,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
    CutWord,
    SplitNode,
)
from skmodel.walker import walk

KEYS_PER_TREE = 1000

CONFIGS = {
    "t4-l8": dict(trees=4, leaf_size=8, rules=4096),
    "t4-l4": dict(trees=4, leaf_size=4, rules=8192),
    "t3-l8": dict(trees=3, leaf_size=8, rules=2048),
    "t2-l8": dict(trees=2, leaf_size=8, rules=4096),
    "t1-l4": dict(trees=1, leaf_size=4, rules=4096),
}
CASES = [(name, "t4-l8") for name in rulegen.rule_set_names()]
CASES += [("fw-small-2", "t4-l4"), ("mix-medium-2", "t4-l4"), ("ipc6-small-2", "t3-l8"),
          ("acl-medium-2", "t2-l8"), ("fw-small-3", "t2-l8"), ("acl6-small-2", "t1-l4"),
          ("acl-medium-3", "t1-l4")]

_built = {}


def profile_for(name, config):
    if (name, config) not in _built:
        geometry_ = geometry.Geometry(profiles=4, spill=64, **CONFIGS[config])
        pairs = rulegen.generate(name)
        regions = [pipeline + 3 for pipeline in range(geometry_.trees)]
        bounds = [geometry.even_bounds(geometry_, pipeline, 1, 2) for pipeline in range(geometry_.trees)]
        _built[(name, config)] = (geometry_, pairs, build_profile(pairs, geometry_, bounds, regions))
    return _built[(name, config)]


def mismatches(image, keys):
    found = []
    for key in keys:
        walked = walk(image, key)
        expected = linear_search(image.rules, key)
        got = (walked.rule.rank, image.actions[walked.action_index]) if walked.hit else None
        want = (expected[0].rank, expected[1]) if expected else None
        if got != want:
            found.append((key, got, want))
    return found


@pytest.mark.parametrize("name, config", CASES)
def test_walk_equals_linear_search(name, config):
    geometry_, pairs, profile = profile_for(name, config)
    for image in profile.trees:
        if not image.rules:
            continue
        seed = f"{name}/{config}/{image.pipeline}"
        keys = rulegen.key_mix(image.rules, [image], KEYS_PER_TREE, seed)
        keys += rulegen.boundary_keys(image.rules, KEYS_PER_TREE // 2, seed)
        keys += rulegen.random_keys(KEYS_PER_TREE // 4, seed)
        bad = mismatches(image, keys)
        assert not bad, f"tree {image.pipeline}: {len(bad)} keys differ, first {bad[0]}"


@pytest.mark.parametrize("name, config", CASES[:4] + CASES[-3:])
def test_every_threshold(name, config):
    geometry_, pairs, profile = profile_for(name, config)
    for image in profile.trees:
        keys = []
        for index, (code, threshold) in enumerate(image.thresholds):
            rule = image.rules[index % len(image.rules)][0]
            base = rulegen.key_for_rule(rule, random.Random(index))
            field = rulegen.FIELD_NAMES[code]
            for value in (threshold, threshold + 1):
                if value <= rulegen.FIELD_MAX[code]:
                    keys.append(base.replace(**{field: value, "ipv4": 0}))
        assert not mismatches(image, keys)


@pytest.mark.parametrize("name, config", CASES)
def test_image_stays_in_bounds(name, config):
    geometry_, pairs, profile = profile_for(name, config)
    placed = Counter()
    for image in profile.trees:
        bounds = image.bounds
        assert image.descriptor.valid and image.descriptor.region == image.pipeline + 3
        for (target, row), data in image.memory.items():
            leaf_row = row // geometry_.leaf_size if target == TARGET_LEAF else row
            assert bounds.contains(target, leaf_row), (target, row)
            pointers = []
            if target in (TARGET_CUT0, TARGET_CUT1):
                pointers = [CutWord.from_int(data).pointer]
            elif TARGET_SPLIT0 <= target < TARGET_LEAF:
                pointers = list(SplitNode.from_int(data).children)
            for pointer in pointers:
                if pointer.level == LEVEL_LEAF:
                    assert 1 <= pointer.count <= geometry_.leaf_size
        rows_in_image = {row for target, row in image.memory if target == TARGET_ACTION}
        for index in image.actions:
            assert index // 4 in rows_in_image
        placed.update(rule.rank for rule, _ in image.rules)
    placed.update(rule.rank for rule, _ in profile.spill)
    assert placed == Counter(rule.rank for rule, _ in pairs)
    if config == "t4-l8":
        assert len(profile.spill) <= geometry_.spill


@pytest.mark.parametrize("name, config", CASES[:3])
def test_writes_are_legal_bursts(name, config):
    geometry_, pairs, profile = profile_for(name, config)
    for image in profile.trees:
        rebuilt = {}
        for address, data in image.writes():
            target = address >> 36
            assert (address >> 34) & 3 == image.pipeline
            assert (address >> 27) & 0x7F == image.region
            offset = address & ((1 << 27) - 1)
            row_bytes = 16 * TARGET_BEATS[target]
            assert offset % row_bytes == 0 and len(data) % row_bytes == 0
            assert 0 < len(data) <= BURST_BYTES
            assert offset // BURST_BYTES == (offset + len(data) - 1) // BURST_BYTES
            for index in range(len(data) // row_bytes):
                chunk = data[index * row_bytes:(index + 1) * row_bytes]
                rebuilt[(target, offset // row_bytes + index)] = int.from_bytes(chunk, "little")
        assert rebuilt == image.memory


def test_a_broken_image_is_caught():
    geometry_, pairs, profile = profile_for("acl-small-1", "t4-l8")
    image = max(profile.trees, key=lambda tree: len(tree.rules))
    keys = rulegen.hit_keys(image.rules, 2000, "broken")
    assert not mismatches(image, keys)
    broken = 0
    for (target, row), data in list(image.memory.items()):
        if target != TARGET_LEAF:
            continue
        image.memory[(target, row)] = data ^ (1 << 499)
        broken = mismatches(image, keys)
        image.memory[(target, row)] = data
        if broken:
            break
    assert broken


def test_overflow_goes_to_the_spill_list():
    geometry_ = geometry.Geometry(profiles=4, trees=4, leaf_size=4, rules=1024)
    pairs = rulegen.generate("acl-small-4")
    bounds = geometry.Bounds({TARGET_LEAF: (0, 7), TARGET_ACTION: (0, 127), TARGET_SPLIT0: (0, 3)})
    image = build_tree(pairs[:200], 4, geometry_, bounds)
    assert image.unplaced and len(image.rules) <= 32
    assert len(image.rules) + len(image.unplaced) == 200
    keys = rulegen.hit_keys(pairs[:200], 2000, "overflow")
    assert not mismatches(image, keys)


def test_small_and_empty_trees():
    geometry_ = geometry.Geometry(profiles=4, trees=2, leaf_size=8, rules=1024)
    bounds = geometry.even_bounds(geometry_, 1, 0, 4)
    pairs = rulegen.generate("fw-small-5")[:5]
    image = build_tree(pairs, 8, geometry_, bounds, pipeline=1)
    assert image.descriptor.pointer.level == LEVEL_LEAF and image.descriptor.pointer.count == 5
    assert not mismatches(image, rulegen.hit_keys(pairs, 200, "tiny"))
    empty = build_tree([], 8, geometry_, bounds)
    assert empty.descriptor.valid and empty.descriptor.pointer.level == 0 and not empty.memory


def test_bad_arguments():
    geometry_ = geometry.Geometry(profiles=4, trees=2, leaf_size=8, rules=1024)
    with pytest.raises(ValueError):
        build_tree([], 4, geometry_, geometry.even_bounds(geometry_, 0, 0, 2))
    with pytest.raises(builder.BuildError):
        build_tree([], 8, geometry_, geometry.Bounds({TARGET_CUT0: (0, geometry_.depth(TARGET_CUT0))}))
    pairs = rulegen.generate("acl-small-1")
    with pytest.raises(builder.BuildError):
        build_tree(pairs, 8, geometry_, geometry.Bounds({TARGET_LEAF: (0, 0), TARGET_ACTION: (0, 0)}))


def test_partition_classes():
    pairs = rulegen.generate("fw-medium-1")
    for trees in (1, 2, 3, 4):
        groups = builder.partition(pairs, trees)
        assert len(groups) == trees
        ranks = sorted(rule.rank for group in groups for rule, _ in group)
        assert ranks == sorted(rule.rank for rule, _ in pairs)
    groups = builder.partition(pairs, 4, balance=False)
    for rule, _ in groups[1]:
        assert builder.is_small(rule.src_value, rule.src_len)
        assert not builder.is_small(rule.dst_value, rule.dst_len)
    for rule, _ in groups[3]:
        assert not builder.is_small(rule.src_value, rule.src_len)
        assert not builder.is_small(rule.dst_value, rule.dst_len)


def test_build_speed():
    geometry_ = geometry.Geometry(profiles=4, trees=4, leaf_size=8, rules=8192)
    pairs = rulegen.generate("mix-large-1")
    bounds = [geometry.even_bounds(geometry_, pipeline, 0, 2) for pipeline in range(4)]
    start = time.process_time()
    profile = build_profile(pairs, geometry_, bounds, [0, 0, 0, 0])
    assert time.process_time() - start < 10
    assert len(profile.spill) <= geometry_.spill


@pytest.mark.parametrize("leaf_size", (8, 4))
@pytest.mark.parametrize("ipv6", (False, True))
def test_deep_trees_use_every_level(leaf_size, ipv6):
    geometry_ = geometry.Geometry(profiles=4, trees=4, leaf_size=leaf_size, rules=2048)
    for pipeline in range(4):
        bounds = geometry.even_bounds(geometry_, pipeline, 1, 4)
        size = rulegen.deep_set_size(leaf_size)
        pairs = rulegen.deep_set(f"deep/{pipeline}/{ipv6}", ipv6, leaf_size, range(100, 100 + size))
        image = build_tree(pairs, leaf_size, geometry_, bounds, region=1, pipeline=pipeline, deep=True)
        assert not image.unplaced
        assert sorted(image.stats["nodes_by_level"]) == list(range(1, LEVEL_LEAF))
        for (target, row) in image.memory:
            leaf_row = row // leaf_size if target == TARGET_LEAF else row
            assert bounds.contains(target, leaf_row), (target, row)
        keys = rulegen.hit_keys(pairs, 600, f"deep/{pipeline}")
        keys += rulegen.boundary_keys(pairs, 300, f"deep/{pipeline}")
        keys += rulegen.random_keys(100, f"deep/{pipeline}")
        assert not mismatches(image, keys)
        deepest = {walk(image, key).deepest for key in keys}
        assert set(range(1, LEVEL_LEAF)) <= deepest
        assert any(sorted(set(walk(image, key).levels)) == list(range(1, LEVEL_LEAF + 1)) for key in keys)


def test_deep_option_leaves_other_trees_alone():
    geometry_, pairs, profile = profile_for("acl-small-1", "t4-l8")
    image = profile.trees[0]
    group = [pair for pair in image.rules]
    deep = build_tree(group, 8, geometry_, image.bounds, region=image.region, deep=True)
    keys = rulegen.key_mix(group, [deep], KEYS_PER_TREE, "deep-option")
    assert not mismatches(deep, keys)
