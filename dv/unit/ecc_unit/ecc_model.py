"""Memories, error reports, the scrubber and the error log as the specification defines them."""

from collections import deque

TREE_MEMS = 16
MAX_TREES = 4
LANES = MAX_TREES * TREE_MEMS + 1
ACTION_ID = 0x40
METER_ID = 0x48
RULE_ID_BITS = 15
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

REPAIR_QUEUE = 4
# a taken report reaches the repair queue this many cycles after it reaches the unit
REPAIR_DELAY = 3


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

    def repair(self, row):
        """Write-back of a corrected row: every word returns to its stored data."""
        if not self.has_error(row, DOUBLE):
            self.errors.pop(row, None)

    def plant(self, row, word, kind):
        states = list(self.row_errors(row))
        states[word] = kind
        self.errors[row] = states

    def error_rows(self, kind=None):
        return [row for row in self.errors if self.has_error(row, kind)]


class Report:
    __slots__ = ("mem_id", "uncorrectable", "row", "scrub", "lane")

    def __init__(self, mem_id, uncorrectable, row, scrub, lane=0):
        self.mem_id = mem_id
        self.uncorrectable = uncorrectable
        self.row = row
        self.scrub = scrub
        self.lane = lane

    def __repr__(self):
        kind = "uncorrectable" if self.uncorrectable else "corrected"
        source = "scrub" if self.scrub else "key"
        return f"{kind} {source} read of memory {self.mem_id:#x} row {self.row} in lane {self.lane}"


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
        """Take one report of the cycle and return it: uncorrectable first, then the lowest
        memory ID, then key reads by lane ahead of the scrubber."""
        if not reports:
            return None
        self.reports += len(reports)
        winner = min(
            reports,
            key=lambda report: (not report.uncorrectable, report.mem_id, report.scrub, report.lane),
        )
        lost = len(reports) - 1
        if lost:
            self.lost += lost
            self.lost_pulses += 1
        if winner.uncorrectable:
            self.uncorrectable_pulses += 1
            if len(self.log) < LOG_DEPTH:
                self.log.append((int(winner.scrub), winner.lane, winner.mem_id, winner.row))
            else:
                self.ue_lost = min(LOST_MAX, self.ue_lost + 1)
                self.overflow_pulses += 1
        elif self.corr_last != (winner.lane, winner.mem_id, winner.row):
            self.corrected += 1
            self.corr_last = (winner.lane, winner.mem_id, winner.row)
        return winner

    def pop(self):
        return self.log.popleft() if self.log else None


class Command:
    __slots__ = ("mem_id", "row", "repair")

    def __init__(self, mem_id, row, repair):
        self.mem_id = mem_id
        self.row = row
        self.repair = repair

    def __repr__(self):
        kind = "repair" if self.repair else "round read"
        return f"{kind} of memory {self.mem_id:#x} row {self.row}"


class ScrubModel:
    """Scrub credits, rounds and the repair queue, one cycle behind the unit.

    The command offered in cycle k is known only from the unit's output in k + 1,
    so resolve() settles cycle k once that output has been seen.
    """

    def __init__(self, memory_map):
        self.map = memory_map
        self.credit = {mem_id: True for mem_id in memory_map.ids}
        self.queue = []
        self.round = -1
        self.pending = set()
        self.last_round_handshake = None
        self.offered = None
        self.sent_row = {}
        self.requests = {}
        self.enable_last = None
        self.enable_before = None
        self.stats = {
            "repairs_queued": 0,
            "repairs_sent": 0,
            "repairs_duplicate": 0,
            "repairs_full": 0,
            "round_reads": 0,
            "credit_stalls": 0,
        }
        self.first_offer = {}
        self.last_handshake = {}

    def round_row(self, round_index, mem_id):
        return (round_index % self.map.deepest) % self.map.depth(mem_id)

    def rounds_done(self):
        if self.pending or self.round < 0:
            return max(self.round, 0)
        offered = self.offered
        if offered is not None and not offered.repair:
            return self.round
        return self.round + 1

    def passes(self):
        return self.rounds_done() // self.map.deepest

    def request(self, cycle, mem_id, row):
        self.requests[cycle + REPAIR_DELAY] = (mem_id, row)

    def note_enable(self, cycle, enable):
        self.enable_before = self.enable_last
        if enable:
            self.enable_last = cycle

    def resolve(self, cycle, offered_now, ready, freed):
        """Settle cycle `cycle`, in which `ready` and `freed` were driven.

        offered_now is the (mem_id, row) the unit offers in the next cycle, or None.
        Returns an error message or None.
        """
        offered = self.offered
        handshake = offered is not None and ready
        load = offered is None or ready
        available = {mem_id for mem_id, held in self.credit.items() if held}
        if offered is not None:
            available.discard(offered.mem_id)
        queue_before = list(self.queue)

        if handshake:
            self.credit[offered.mem_id] = False
            self.sent_row[offered.mem_id] = offered.row
            if offered.repair:
                self.stats["repairs_sent"] += 1
            else:
                self.stats["round_reads"] += 1
                self.last_round_handshake = cycle
                self.last_handshake[self.round] = cycle

        popped = False
        if not load:
            if offered_now != (offered.mem_id, offered.row):
                return f"{offered} changed to {offered_now} before the head took it"
            new = offered
        else:
            eligible = [entry for entry in self.queue if entry[0] in available]
            round_ready = self.pending & available
            if self.pending and not round_ready and not eligible:
                self.stats["credit_stalls"] += 1
            if eligible:
                if offered_now not in eligible:
                    return f"offered {offered_now} while repairs {eligible} held their credits"
                self.queue.remove(offered_now)
                popped = True
                new = Command(*offered_now, True)
            elif round_ready:
                if offered_now is None:
                    return f"no command while memories {sorted(round_ready)} were owed a round read"
                mem_id, row = offered_now
                if mem_id not in round_ready:
                    return f"round read {offered_now} for a memory not owed one with its credit"
                want = self.round_row(self.round, mem_id)
                if row != want:
                    return f"round {self.round} read of memory {mem_id:#x} row {row}, not {want}"
                self.pending.discard(mem_id)
                new = Command(mem_id, row, False)
            elif offered_now is not None:
                mem_id, row = offered_now
                if mem_id not in available:
                    return f"command {offered_now} for a memory without its scrub credit"
                if self.pending:
                    return f"command {offered_now} outside the round and the repair queue"
                if self.last_round_handshake is not None and self.last_round_handshake >= cycle:
                    return f"round started with {offered_now} before the last one ended"
                done = self.last_round_handshake if self.last_round_handshake is not None else 0
                if self.enable_before is None or self.enable_before < done:
                    return f"round started with {offered_now} while the scrubber was disabled"
                self.round += 1
                want = self.round_row(self.round, mem_id)
                if row != want:
                    return f"round {self.round} read of memory {mem_id:#x} row {row}, not {want}"
                self.pending = set(self.map.ids) - {mem_id}
                self.first_offer[self.round] = cycle + 1
                new = Command(mem_id, row, False)
            else:
                new = None
        self.offered = new

        request = self.requests.pop(cycle, None)
        if request is not None:
            duplicate = request in queue_before or (
                offered is not None and offered.repair and (offered.mem_id, offered.row) == request
            )
            if duplicate:
                self.stats["repairs_duplicate"] += 1
            elif len(queue_before) >= REPAIR_QUEUE and not popped:
                self.stats["repairs_full"] += 1
            else:
                self.queue.append(request)
                self.stats["repairs_queued"] += 1

        for mem_id in freed:
            if self.credit[mem_id]:
                return f"memory {mem_id:#x} freed with no scrub command outstanding"
            self.credit[mem_id] = True
        return None

    def idle(self):
        return (
            self.offered is None
            and not self.queue
            and not self.pending
            and not self.requests
            and all(self.credit.values())
        )
