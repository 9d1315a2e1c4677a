"""Block parameters and the memory depths and IDs that follow from them."""

from __future__ import annotations

from dataclasses import dataclass

from .fields import (
    ACTION_WORDS_PER_ROW,
    SPLIT_LEVELS,
    TARGET_ACTION,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
)

MEMORY_ID_ACTION = 0x40
MEMORY_ID_LEAF0 = 8


def memory_id(pipeline, local):
    """ID of memory ``local`` of tree pipeline ``pipeline`` (0x40 is the action memory)."""
    return 16 * pipeline + local


@dataclass(frozen=True)
class Geometry:
    profiles: int = 16
    trees: int = 4
    leaf_size: int = 8
    rules: int = 32768
    spill: int = 64
    regions: int | None = None
    route_tables: int = 4
    lanes: int = 1

    def __post_init__(self):
        if not 1 <= self.profiles <= 64:
            raise ValueError(f"PROFILES {self.profiles}")
        if not 1 <= self.trees <= 4:
            raise ValueError(f"TREES {self.trees}")
        if self.leaf_size not in (4, 8):
            raise ValueError(f"LEAF_SIZE {self.leaf_size}")
        if not 1024 <= self.rules <= 32768 or self.rules & (self.rules - 1):
            raise ValueError(f"RULES {self.rules}")
        if not 16 <= self.spill <= 64 or self.spill % 8:
            raise ValueError(f"SPILL {self.spill}")
        if self.regions is None:
            object.__setattr__(self, "regions", 2 * self.profiles)
        if not 2 <= self.regions <= 128:
            raise ValueError(f"REGIONS {self.regions}")
        if not 1 <= self.route_tables <= 16:
            raise ValueError(f"ROUTE_TABLES {self.route_tables}")
        if self.lanes not in (1, 2):
            raise ValueError(f"LANES {self.lanes}")

    @property
    def last_pipeline(self):
        """The tree pipeline that walks route tables."""
        return self.trees - 1

    @property
    def trees_pow2(self):
        """``T2``: TREES rounded up to a power of two."""
        count = 1
        while count < self.trees:
            count *= 2
        return count

    @property
    def share(self):
        """``S``: the rule share of one tree pipeline."""
        return self.rules // self.trees_pow2

    @property
    def leaf_slots(self):
        return 2 * self.share

    @property
    def action_words(self):
        return self.depth(TARGET_ACTION) * ACTION_WORDS_PER_ROW

    def depth(self, target):
        """Rows of one memory, by image target. The leaf depth is in rows, not slots."""
        if target == TARGET_CUT0:
            return self.share
        if target == TARGET_CUT1:
            return 2 * self.share
        if TARGET_SPLIT0 <= target < TARGET_SPLIT0 + SPLIT_LEVELS:
            return self.share // 8
        if target == TARGET_LEAF:
            return 2 * self.share // self.leaf_size
        if target == TARGET_ACTION:
            return self.rules // 2
        raise ValueError(f"target {target}")

    def memory_ids(self, pipeline):
        """IDs of the memories of one pipeline, by local number."""
        locals_ = list(range(MEMORY_ID_LEAF0)) + [
            MEMORY_ID_LEAF0 + column for column in range(self.leaf_size)
        ]
        return [memory_id(pipeline, local) for local in locals_]

    def all_memory_ids(self):
        ids = []
        for pipeline in range(self.trees):
            ids.extend(self.memory_ids(pipeline))
        ids.append(MEMORY_ID_ACTION)
        return ids

    def config0(self, latency=40):
        """Expected CONFIG0 register value."""
        return (
            self.profiles
            | self.trees << 8
            | self.leaf_size << 12
            | self.spill << 16
            | latency << 24
        )

    def config1(self):
        """Expected CONFIG1 register value."""
        return self.rules | self.regions << 17 | self.route_tables << 25 | (self.lanes - 1) << 30


TREE_TARGETS = (TARGET_CUT0, TARGET_CUT1) + tuple(
    TARGET_SPLIT0 + level for level in range(SPLIT_LEVELS)
) + (TARGET_LEAF,)
ALL_TARGETS = TREE_TARGETS + (TARGET_ACTION,)


@dataclass(frozen=True)
class Bounds:
    """First and last row of each memory of one region; an absent or
    inverted range is empty. The leaf range is in leaf rows."""

    ranges: dict

    def range(self, target):
        first, last = self.ranges.get(target, (1, 0))
        return first, last

    def rows(self, target):
        first, last = self.range(target)
        return max(0, last - first + 1)

    def contains(self, target, row):
        first, last = self.range(target)
        return first <= row <= last


def even_bounds(geometry, pipeline, slot, slots):
    """Bounds for the ``slot``-th of ``slots`` equal regions of a pipeline.

    Each tree memory is cut into ``slots`` equal parts. The shared action
    memory is cut into ``TREES * slots`` parts, so the bounds of every
    (pipeline, slot) pair are disjoint there too.
    """
    if not 0 <= slot < slots or not 0 <= pipeline < geometry.trees:
        raise ValueError(f"slot {slot} of {slots}, pipeline {pipeline}")
    ranges = {}
    for target in TREE_TARGETS:
        size = geometry.depth(target) // slots
        if size == 0:
            raise ValueError(f"{slots} regions do not fit target {target}")
        ranges[target] = (slot * size, slot * size + size - 1)
    parts = geometry.trees * slots
    size = geometry.depth(TARGET_ACTION) // parts
    part = pipeline * slots + slot
    ranges[TARGET_ACTION] = (part * size, part * size + size - 1)
    return Bounds(ranges)
