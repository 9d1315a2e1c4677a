"""SECDED codeword widths and what an error injection does to a stored row."""

from __future__ import annotations

from .fields import ACTION_BITS, ACTION_WORDS_PER_ROW, CUT_WORD_BITS, LEAF_SLOT_BITS, SPLIT_NODE_BITS
from .geometry import MEMORY_ID_ACTION

CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"


def check_bits(data_bits):
    """Hamming check bits ``r``: the least with 2^r >= data bits + r + 1."""
    count = 1
    while (1 << count) < data_bits + count + 1:
        count += 1
    return count


def stored_width(data_bits):
    """Data bits, check bits and the overall parity bit."""
    return data_bits + check_bits(data_bits) + 1


CUT_WORD_STORED = stored_width(CUT_WORD_BITS)
SPLIT_NODE_STORED = stored_width(SPLIT_NODE_BITS)
LEAF_SLOT_STORED = stored_width(LEAF_SLOT_BITS)
ACTION_WORD_STORED = stored_width(ACTION_BITS)


def codeword_layout(memory_id):
    """(codeword width, codewords per row) of a memory, by memory ID."""
    if memory_id == MEMORY_ID_ACTION:
        return ACTION_WORD_STORED, ACTION_WORDS_PER_ROW
    local = memory_id % 16
    if local in (0, 1):
        return CUT_WORD_STORED, 1
    if 2 <= local <= 7:
        return SPLIT_NODE_STORED, 1
    return LEAF_SLOT_STORED, 1


def injection_effect(memory_id, positions):
    """Error class per codeword after flipping ``positions`` of one stored row.

    Returns {codeword index: CORRECTED or UNCORRECTABLE}. Every codeword of a
    row except the action memory's is index 0. Two flips of one codeword are
    uncorrectable, one is corrected. A position past the stored row is
    rejected, because the specification does not say what it does.
    """
    width, words = codeword_layout(memory_id)
    flips = {}
    for position in positions:
        if not 0 <= position < width * words:
            raise ValueError(
                f"bit {position} is outside the {width * words}-bit row of memory {memory_id:#x}"
            )
        word = position // width
        flips[word] = flips.get(word, 0) ^ (1 << (position % width))
    effect = {}
    for word, pattern in flips.items():
        weight = bin(pattern).count("1")
        if weight == 1:
            effect[word] = CORRECTED
        elif weight >= 2:
            effect[word] = UNCORRECTABLE
    return effect
