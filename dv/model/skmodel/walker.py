"""Tree walk over packed memory rows, as the Tree walk section defines it.

The walker decodes only the integers of the rows and the root descriptor, so
it is independent of how the builder laid the tree out.
"""

from __future__ import annotations

from dataclasses import dataclass, field
from functools import lru_cache

from .fields import (
    ACTION_WORDS_PER_ROW,
    LEVEL_CUT0,
    LEVEL_CUT1,
    LEVEL_LEAF,
    LEVEL_SPLIT0,
    SPLIT_LEVELS,
    TARGET_ACTION,
    TARGET_LEAF,
    CutWord,
    Descriptor,
    LeafSlot,
    SplitNode,
    level_target,
    mask_bits,
)
from .geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, memory_id

INDEX_BITS = 8
MAX_FIELD_BITS = 8

# every key of a tree reads the same few rows, so each word is decoded once
DECODE_CACHE = 1 << 16
_cut_word = lru_cache(maxsize=DECODE_CACHE)(CutWord.from_int)
_split_node = lru_cache(maxsize=DECODE_CACHE)(SplitNode.from_int)
_leaf_slot = lru_cache(maxsize=DECODE_CACHE)(LeafSlot.from_int)


class MissingRow(KeyError):
    """The walk read a row that the memory map does not hold."""


@dataclass
class WalkResult:
    """Outcome of one tree walk.

    ``reads`` lists every (memory ID, row) that the lookup reads, in order,
    and ``levels`` the pointer level of each read.
    ``action_read`` is the (memory ID, row, word) of the action word named by
    the best slot, which the block reads only when that slot wins the merge.
    """

    slot: int | None = None
    entry: LeafSlot | None = None
    reads: list = field(default_factory=list)
    levels: list = field(default_factory=list)

    @property
    def deepest(self):
        """Pointer level of the deepest cut or split node read, the leaf level
        when the walk read only leaf slots, or None when it read nothing."""
        nodes = [level for level in self.levels if level != LEVEL_LEAF]
        if nodes:
            return max(nodes)
        return LEVEL_LEAF if self.levels else None

    @property
    def hit(self):
        return self.entry is not None

    @property
    def rule(self):
        return self.entry.rule if self.entry else None

    @property
    def action_index(self):
        return self.entry.action_index if self.entry else None

    def action_read(self, geometry):
        if self.entry is None:
            return None
        return action_location(geometry, self.entry.action_index)


def action_location(geometry, index):
    """(memory ID, row, word) of action index ``index``.

    The row is taken modulo the action memory depth, as for the other memories.
    """
    row = (index // ACTION_WORDS_PER_ROW) % geometry.depth(TARGET_ACTION)
    return MEMORY_ID_ACTION, row, index % ACTION_WORDS_PER_ROW


def cut_index(params, key):
    src_bits = min(params.src_bits, MAX_FIELD_BITS)
    dst_bits = min(params.dst_bits, MAX_FIELD_BITS)
    src_part = (key.src_mapped >> params.src_shift) & mask_bits(src_bits)
    dst_part = (key.dst_mapped >> params.dst_shift) & mask_bits(dst_bits)
    return ((src_part << dst_bits) | dst_part) & mask_bits(INDEX_BITS)


def split_child(node, key):
    value = key.field_value(node.field)
    for index, threshold in enumerate(node.thresholds):
        if value <= threshold:
            return index
    return 3


def walk_rows(memory, descriptor, key, geometry, pipeline=0, strict=True):
    """Walks one tree for ``key``.

    ``memory`` maps (target, row) to the row's data, with leaf rows keyed by
    slot number. ``descriptor`` is the 54-bit descriptor or a Descriptor. A row
    missing from ``memory`` raises MissingRow when ``strict`` is set and reads
    as zero otherwise, as after initialization.
    """
    if not isinstance(descriptor, Descriptor):
        descriptor = Descriptor.from_int(descriptor)
    result = WalkResult()
    if not descriptor.valid:
        return result

    def read(target, row):
        try:
            return memory[(target, row)]
        except KeyError:
            if strict:
                raise MissingRow(f"target {target} row {row} is not in the image") from None
            return 0

    pointer = descriptor.pointer
    params = descriptor.params
    for level in range(LEVEL_CUT0, LEVEL_LEAF + 1):
        if pointer.level != level:
            continue
        target = level_target(level)

        # cut levels
        if level in (LEVEL_CUT0, LEVEL_CUT1):
            row = (pointer.address + cut_index(params, key)) % geometry.depth(target)
            result.reads.append((memory_id(pipeline, target), row))
            result.levels.append(level)
            word = _cut_word(read(target, row))
            pointer = word.pointer
            params = word.params
            continue

        # split levels
        if LEVEL_SPLIT0 <= level < LEVEL_SPLIT0 + SPLIT_LEVELS:
            row = pointer.address % geometry.depth(target)
            result.reads.append((memory_id(pipeline, target), row))
            result.levels.append(level)
            node = _split_node(read(target, row))
            pointer = node.children[split_child(node, key)]
            continue

        # leaf
        count = min(pointer.count, geometry.leaf_size)
        best = None
        for offset in range(count):
            slot = (pointer.address + offset) % geometry.leaf_slots
            column = slot % geometry.leaf_size
            result.reads.append(
                (memory_id(pipeline, MEMORY_ID_LEAF0 + column), slot // geometry.leaf_size)
            )
            result.levels.append(level)
            entry = _leaf_slot(read(TARGET_LEAF, slot))
            if not entry.valid or not entry.rule.matches(key):
                continue
            if best is None or entry.rule.rank < best[1].rule.rank:
                best = (slot, entry)
        if best is not None:
            result.slot, result.entry = best
    return result


def walk(image, key, strict=True):
    """Walks a TreeImage for ``key``; see walk_rows."""
    return walk_rows(
        image.memory, image.descriptor, key, image.geometry, image.pipeline, strict=strict
    )
