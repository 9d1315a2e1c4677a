from collections import Counter

from skmodel import regs, rulegen
from skmodel.builder import build_tree
from skmodel.fields import (
    IPV4_MAPPED,
    LEVEL_CUT0,
    LEVEL_LEAF,
    TARGET_SPLIT0,
    SplitNode,
    level_target,
    split_level,
)
from skmodel.geometry import memory_id
from skmodel.rulegen import FIELD_MAX, FIELD_NAMES
from skmodel.walker import walk

from update_helpers import write_rows

FULL_DEPTH = tuple(range(LEVEL_CUT0, LEVEL_LEAF + 1))
NODE_LEVELS = FULL_DEPTH[:-1]
DEEP_SPLITS = (split_level(4), split_level(5))


def deep_tree(seed, ipv6, geometry, bounds, pipeline, region, ids):
    """A deep rule set and its tree, checked to hold a node on every cut and split level."""
    pairs = rulegen.deep_set(seed, ipv6, geometry.leaf_size, ids)
    image = build_tree(
        pairs, geometry.leaf_size, geometry, bounds, region=region, pipeline=pipeline, deep=True
    )
    assert not image.unplaced, f"{len(image.unplaced)} rules of {seed} did not fit the tree"
    levels = tuple(sorted(image.stats["nodes_by_level"]))
    assert levels == NODE_LEVELS, f"tree {seed} has nodes on levels {levels} only"
    return pairs, image


def full_depth(walked):
    return tuple(sorted(set(walked.levels))) == FULL_DEPTH


def depth_census(image, keys):
    """Keys by the deepest level they walk in the image, and the full-depth keys by family."""
    deepest = Counter()
    families = Counter()
    for key in keys:
        walked = walk(image, key, strict=False)
        deepest[walked.deepest] += 1
        if full_depth(walked):
            families["ipv4" if key.ipv4 else "ipv6"] += 1
    return deepest, families


def set_field(key, code, value):
    """The key with one split field set to ``value``, in the IPv4 form when the
    key has it and the value is an IPv4-mapped address."""
    name = FIELD_NAMES[code]
    if name.endswith("_addr"):
        if key.ipv4 and value >> 32 == IPV4_MAPPED >> 32:
            kept = getattr(key, name) & ~0xFFFFFFFF
            return key.replace(**{name: kept | value & 0xFFFFFFFF})
        if key.ipv4:
            key = key.replace(ipv4=0, reserved=0, src_addr=key.src_mapped, dst_addr=key.dst_mapped)
    return key.replace(**{name: value})


def split_nodes(image):
    """(level, row, SplitNode) of every split node of the image."""
    nodes = []
    for (target, row), data in sorted(image.memory.items()):
        if TARGET_SPLIT0 <= target < TARGET_SPLIT0 + 6:
            nodes.append((split_level(target - TARGET_SPLIT0), row, SplitNode.from_int(data)))
    return nodes


def threshold_keys(image, keys, levels=None):
    """Keys whose split field equals t or t + 1 for every threshold t of every
    split node, built from keys that walk through the node. The walk decides
    whether each such key still reaches the node, and only those are kept.

    Returns the keys and a Counter of (level, side) reached, side 0 for v == t
    and 1 for v == t + 1.
    """
    walks = [(key, walk(image, key, strict=False)) for key in keys]
    found = []
    sides = Counter()
    for level, row, node in split_nodes(image):
        if levels is not None and level not in levels:
            continue
        place = (memory_id(image.pipeline, level_target(level)), row)
        bases = [key for key, walked in walks if place in walked.reads]
        if not bases:
            continue
        for threshold in sorted(set(node.thresholds)):
            for side in (0, 1):
                value = threshold + side
                if value > FIELD_MAX[node.field]:
                    continue
                for base in bases[:2]:
                    key = set_field(base, node.field, value)
                    if place in walk(image, key, strict=False).reads:
                        found.append(key)
                        sides[(level, side)] += 1
    return found, sides


def reading_keys(image, keys, place):
    """Keys whose walk of the image reads (memory ID, row)."""
    return [key for key in keys if place in walk(image, key, strict=False).reads]


def hottest_row(image, keys, memory):
    """The row of one memory that most of the keys read, and the keys that read it."""
    reads = Counter()
    for key in keys:
        for place in set(walk(image, key, strict=False).reads):
            if place[0] == memory:
                reads[place] += 1
    assert reads, f"no key reads memory {memory:#x}"
    place = max(reads, key=lambda item: (reads[item], -item[1]))
    return place[1]


async def write_injected(control, image, target_row, inject_word, positions):
    """Writes an image with one row behind an injection armed on its memory."""
    others = [item for item in image.memory if item != target_row]
    await write_rows(control.env, image, others)
    await control.write(regs.INJECT_POS, positions[0] | positions[-1] << 16)
    await control.write(regs.INJECT, inject_word)
    await write_rows(control.env, image, [target_row])
    armed = await control.read(regs.INJECT)
    assert not armed >> 31, f"injection {inject_word:#x} still armed after its row"
    control.env.scoreboard.reference.image_written(image)
