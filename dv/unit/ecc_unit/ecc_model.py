"""Memories, error reports and the error log as the interface specification defines them."""

from collections import deque

TREE_MEMS = 16
MAX_TREES = 4
LANES = MAX_TREES * TREE_MEMS + 1
ACTION_ID = 0x40
LOCAL_LEAF0 = 8
ACTION_WORDS = 4
LOG_DEPTH = 8
LOST_MAX = 0xFFFF

# data and stored codeword widths of one word, from the image formats and SECDED section
CUT_BITS, CUT_STORED = 46, 53
SPLIT_BITS, SPLIT_STORED = 483, 493
LEAF_BITS, LEAF_STORED = 500, 510
ACTION_BITS, ACTION_STORED = 29, 36

NONE, SINGLE, DOUBLE = 0, 1, 2


def share(rules, trees):
    power = 1
    while power < trees:
        power *= 2
    return rules // power


class MemoryMap:
    """Memory IDs, depths and word layouts of one configuration."""

    def __init__(self, trees, leaf_size, rules):
        self.trees = trees
        self.leaf_size = leaf_size
        self.rules = rules
        s = share(rules, trees)
        self.specs = {}
        for pipeline in range(trees):
            base = pipeline * TREE_MEMS
            self.specs[base] = (s, CUT_BITS, CUT_STORED, 1)
            self.specs[base + 1] = (2 * s, CUT_BITS, CUT_STORED, 1)
            for level in range(6):
                self.specs[base + 2 + level] = (s // 8, SPLIT_BITS, SPLIT_STORED, 1)
            for column in range(leaf_size):
                self.specs[base + LOCAL_LEAF0 + column] = (
                    2 * s // leaf_size,
                    LEAF_BITS,
                    LEAF_STORED,
                    1,
                )
        self.specs[ACTION_ID] = (rules // 2, ACTION_BITS, ACTION_STORED, ACTION_WORDS)
        self.ids = sorted(self.specs)
        self.deepest = max(spec[0] for spec in self.specs.values())

    def depth(self, mem_id):
        return self.specs[mem_id][0]


class Memory:
    """Rows of one memory: true data and the error state of each stored word."""

    def __init__(self, mem_id, spec, rng):
        self.mem_id = mem_id
        self.depth, self.word_bits, self.stored_bits, self.words = spec
        self.data_bits = self.word_bits * self.words
        self.rng = rng
        self.data = {}
        self.errors = {}

    def word_mask(self, word):
        return ((1 << self.word_bits) - 1) << (word * self.word_bits)

    def row_errors(self, row):
        return self.errors.get(row, [NONE] * self.words)

    def has_error(self, row, kind=None):
        states = self.row_errors(row)
        if kind is None:
            return any(states)
        return kind in states

    def read(self, row):
        """Decoded data and per-word (corrected, uncorrectable) bits of a maintenance read."""
        data = self.data.get(row, 0)
        corrected = uncorrectable = 0
        for word, state in enumerate(self.row_errors(row)):
            if state == SINGLE:
                corrected |= 1 << word
            elif state == DOUBLE:
                uncorrectable |= 1 << word
                # a word that cannot be corrected comes back damaged
                data ^= self.rng.getrandbits(self.word_bits) << (word * self.word_bits) | (
                    1 << (word * self.word_bits)
                )
        return data, corrected, uncorrectable

    def key_read(self, row, word):
        return self.row_errors(row)[word]

    def write(self, row, data, injection=None):
        self.data[row] = data & ((1 << self.data_bits) - 1)
        states = [NONE] * self.words
        if injection is not None:
            two, pos0, pos1 = injection
            flips = {pos0}
            if two:
                flips.add(pos1)
            for position in flips:
                if position < self.stored_bits * self.words:
                    word = position // self.stored_bits
                    states[word] = min(DOUBLE, states[word] + 1)
        if any(states):
            self.errors[row] = states
        else:
            self.errors.pop(row, None)

    def plant(self, row, word, kind):
        states = list(self.row_errors(row))
        states[word] = kind
        self.errors[row] = states

    def error_rows(self, kind=None):
        return [row for row in self.errors if self.has_error(row, kind)]


class Report:
    __slots__ = ("mem_id", "uncorrectable", "row", "scrub")

    def __init__(self, mem_id, uncorrectable, row, scrub):
        self.mem_id = mem_id
        self.uncorrectable = uncorrectable
        self.row = row
        self.scrub = scrub

    def __repr__(self):
        kind = "uncorrectable" if self.uncorrectable else "corrected"
        source = "scrub" if self.scrub else "key"
        return f"{kind} {source} read of memory {self.mem_id:#x} row {self.row}"


class LogModel:
    """Arbitration of the reports of one cycle, the corrected-error state and the log."""

    def __init__(self):
        self.log = deque()
        self.corrected = 0
        self.corr_last = None
        self.ue_lost = 0
        self.uncorrectable_pulses = 0
        self.overflow_pulses = 0
        self.lost = 0
        self.lost_pulses = 0
        self.reports = 0

    def cycle(self, reports):
        if not reports:
            return
        self.reports += len(reports)
        uncorrectable = [report for report in reports if report.uncorrectable]
        pool = uncorrectable if uncorrectable else reports
        winner = min(pool, key=lambda report: report.mem_id)
        lost = len(reports) - 1
        if lost:
            self.lost += lost
            self.lost_pulses += 1
        if winner.uncorrectable:
            self.uncorrectable_pulses += 1
            if len(self.log) < LOG_DEPTH:
                self.log.append((int(winner.scrub), winner.mem_id, winner.row))
            else:
                self.ue_lost = min(LOST_MAX, self.ue_lost + 1)
                self.overflow_pulses += 1
        elif self.corr_last != (winner.mem_id, winner.row):
            self.corrected += 1
            self.corr_last = (winner.mem_id, winner.row)

    def pop(self):
        return self.log.popleft() if self.log else None
