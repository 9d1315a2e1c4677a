"""CutSplit image builder.

The images are stimulus only. Expected results always come from the linear
search of the reference model, and ``walker.walk`` checks an image against
that search before it is written to the block.
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field

from .fields import (
    ACTION_WORDS_PER_ROW,
    ADDR_BITS,
    LEVEL_CUT0,
    LEVEL_CUT1,
    LEVEL_LEAF,
    NEXT_HOP_MAX,
    NO_POINTER,
    SPLIT_FIELDS,
    SPLIT_LEVELS,
    TARGET_ACTION,
    TARGET_BEATS,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
    Action,
    CutParams,
    CutWord,
    Descriptor,
    LeafSlot,
    Pointer,
    Rule,
    SplitNode,
    is_ipv4_mapped,
    mask_bits,
    pack_action_row,
    prefix_mask,
    row_bytes,
    split_level,
)
from .geometry import Bounds, Geometry

MAX_CUT_BITS = 8
SMALL_IPV4 = 16
SMALL_IPV6 = 48
CUT_GROWTH = 8
BURST_BYTES = 4096
IMAGE_TARGET_SHIFT = 36
IMAGE_PIPELINE_SHIFT = 34
IMAGE_REGION_SHIFT = 27


class BuildError(Exception):
    """The rules cannot be laid out in the given bounds."""


def image_address(target, pipeline, region, row):
    """Image port address of a row (a slot number for the leaf)."""
    offset = row * 16 * TARGET_BEATS[target]
    return (
        target << IMAGE_TARGET_SHIFT
        | pipeline << IMAGE_PIPELINE_SHIFT
        | region << IMAGE_REGION_SHIFT
        | offset
    )


def normalize_rules(rules, actions=None):
    """Returns (Rule, Action) pairs from Rules, pairs, or a mix.

    A bare Rule takes its action from ``actions`` (rule ID to Action).
    """
    pairs = []
    for item in rules:
        if isinstance(item, Rule):
            if actions is None or item.rule_id not in actions:
                raise ValueError(f"rule {item.rule_id} has no action")
            pairs.append((item, actions[item.rule_id]))
        else:
            rule, action = item
            if not isinstance(rule, Rule) or not isinstance(action, Action):
                raise TypeError(f"not a (Rule, Action) pair: {item!r}")
            pairs.append((rule, action))
    return pairs


def normalize_routes(entries):
    """Checks (Rule, next hop) pairs and returns them as a list."""
    pairs = []
    for item in entries:
        rule, hop = item
        if not isinstance(rule, Rule) or isinstance(hop, bool) or not isinstance(hop, int):
            raise TypeError(f"not a (Rule, next hop) pair: {item!r}")
        if not 0 <= hop <= NEXT_HOP_MAX:
            raise ValueError(f"next hop {hop:#x} of route {rule.rule_id} does not fit 16 bits")
        pairs.append((rule, hop))
    return pairs


def is_small(value, length, small_ipv4=SMALL_IPV4, small_ipv6=SMALL_IPV6):
    """An address field is small when its prefix is long."""
    length = min(length, ADDR_BITS)
    if is_ipv4_mapped(value, length):
        return length >= 96 + small_ipv4
    return length >= small_ipv6


def is_wide(rule):
    """A rule that no cut or split can separate: every split field is a full range."""
    full = ((0, mask_bits(ADDR_BITS)),) * 2 + ((0, 0xFFFF),) * 2 + ((0, 0xFF),)
    return tuple(rule.field_range(code) for code in SPLIT_FIELDS) == full


def partition(rules, trees, small_ipv4=SMALL_IPV4, small_ipv6=SMALL_IPV6, balance=True):
    """Splits one profile's rules into ``trees`` lists by which address fields are small.

    With four trees the lists hold the rules whose source and destination are
    both small, only the source, only the destination, and neither. Fewer
    trees merge the classes in that order: three trees put source-and-
    destination with source-only, two trees also put destination-only with
    neither, and one tree takes everything. With ``balance`` the rules small
    in both fields move from a list above the average size to the smallest
    list that can cut on one of their fields.
    """
    pairs = normalize_rules(rules)
    classes = [[], [], [], []]
    for rule, action in pairs:
        src = is_small(rule.src_value, rule.src_len, small_ipv4, small_ipv6)
        dst = is_small(rule.dst_value, rule.dst_len, small_ipv4, small_ipv6)
        if src and dst:
            classes[0].append((rule, action))
        elif src:
            classes[1].append((rule, action))
        elif dst:
            classes[2].append((rule, action))
        else:
            classes[3].append((rule, action))
    both, src_only, dst_only, neither = classes
    if trees == 4:
        groups, targets = [both, src_only, dst_only, neither], (1, 2)
    elif trees == 3:
        groups, targets = [both + src_only, dst_only, neither], (1,)
    elif trees == 2:
        groups, targets = [both + src_only, dst_only + neither], (1,)
    elif trees == 1:
        return [both + src_only + dst_only + neither]
    else:
        raise ValueError(f"{trees} trees")
    if balance:
        average = -(-len(pairs) // trees)
        movable = list(both)
        while movable and len(groups[0]) > average:
            smallest = min(targets, key=lambda index: len(groups[index]))
            if len(groups[smallest]) + 1 >= len(groups[0]):
                break
            pair = movable.pop()
            groups[0].remove(pair)
            groups[smallest].append(pair)
    return groups


@dataclass
class TreeImage:
    """One laid-out tree.

    ``memory`` maps (target, row) to row data, leaf rows keyed by slot number
    and action rows by action row. ``rules`` holds the (Rule, Action) pairs
    that the tree matches, ``unplaced`` those left for the spill bank. A
    route table (``routes`` set) holds (Rule, next hop) pairs instead and no
    action rows.
    """

    geometry: Geometry
    region: int
    pipeline: int
    bounds: Bounds
    descriptor: Descriptor
    memory: dict = field(default_factory=dict)
    actions: dict = field(default_factory=dict)
    rules: list = field(default_factory=list)
    unplaced: list = field(default_factory=list)
    thresholds: list = field(default_factory=list)
    stats: dict = field(default_factory=dict)
    routes: bool = False

    @property
    def descriptor_word(self):
        return self.descriptor.to_int()

    def rows(self):
        """(target, row, data) of every row, sorted by target and row."""
        return [(target, row, data) for (target, row), data in sorted(self.memory.items())]

    def writes(self, pipeline=None):
        """Image port writes as (address, bytes), one per run of consecutive rows.

        A run never crosses a 4 KB boundary, so each write is one legal AXI4
        burst of whole rows (at most 256 beats).
        """
        pipeline = self.pipeline if pipeline is None else pipeline
        writes = []
        run_target = run_start = run_next = None
        data = bytearray()
        for target, row, value in self.rows():
            beats = TARGET_BEATS[target]
            address = image_address(target, pipeline, self.region, row)
            boundary = address % BURST_BYTES == 0
            if target != run_target or row != run_next or boundary:
                if data:
                    writes.append((image_address(run_target, pipeline, self.region, run_start), bytes(data)))
                run_target, run_start, data = target, row, bytearray()
            data += row_bytes(value, beats)
            run_next = row + 1
        if data:
            writes.append((image_address(run_target, pipeline, self.region, run_start), bytes(data)))
        return writes


@dataclass
class ProfileImage:
    trees: list
    spill: list


class _Node:
    __slots__ = (
        "rules", "kind", "level", "min_level", "params", "children", "split", "address", "count", "stuck"
    )

    def __init__(self, rules, min_level):
        self.rules = rules
        self.kind = "leaf"
        self.level = LEVEL_LEAF
        self.min_level = min_level
        self.params = CutParams()
        self.children = []
        self.split = None
        self.address = 0
        self.count = 0
        self.stuck = False


class _Allocator:
    def __init__(self, bounds, target, scale=1):
        first, last = bounds.range(target)
        self.next = first * scale
        self.end = (last + 1) * scale if last >= first else first * scale

    @property
    def free(self):
        return max(0, self.end - self.next)

    def take(self, count):
        if count > self.free:
            raise BuildError("allocation past the region bounds")
        start = self.next
        self.next += count
        return start


class _Builder:
    def __init__(
        self, pairs, geometry, bounds, region, pipeline, share_actions, deep=False, routes=False
    ):
        self.pairs = pairs
        self.deep = deep
        self.routes = routes
        self.geometry = geometry
        self.bounds = bounds
        self.region = region
        self.pipeline = pipeline
        self.share_actions = share_actions
        self.leaf_size = geometry.leaf_size
        self.rank = [rule.rank for rule, _ in pairs]
        self.ranges = [[rule.field_range(code) for code in SPLIT_FIELDS] for rule, _ in pairs]
        self.prefix = [
            (
                (rule.src_value & prefix_mask(rule.src_len), min(rule.src_len, ADDR_BITS)),
                (rule.dst_value & prefix_mask(rule.dst_len), min(rule.dst_len, ADDR_BITS)),
            )
            for rule, _ in pairs
        ]
        self.small = [
            (is_small(*self.prefix[index][0]), is_small(*self.prefix[index][1]))
            for index in range(len(pairs))
        ]
        self.nodes = {}
        self.thresholds = []

    # node sharing

    def node(self, rules, parent_level):
        """A node for ``rules`` below a parent at ``parent_level``.

        Equal rule sets share one node, so identical subtrees and leaves are
        stored once. A node already placed at or above the parent's level is
        not shared, because a pointer to a passed level reads as a miss.
        """
        rules = tuple(sorted(rules))
        candidates = self.nodes.setdefault(rules, [])
        for candidate in candidates:
            if candidate.kind == "leaf":
                candidate.min_level = max(candidate.min_level, parent_level + 1)
                return candidate
            if candidate.level > parent_level:
                return candidate
        created = _Node(rules, parent_level + 1)
        candidates.append(created)
        return created

    # cuts

    def common_prefix(self, rules, dim):
        small = [self.prefix[index][dim] for index in rules if self.small[index][dim]]
        if not small:
            return None
        length = min(prefix_length for _, prefix_length in small)
        first = small[0][0]
        differ = 0
        for value, _ in small:
            differ |= value ^ first
        if differ:
            length = min(length, ADDR_BITS - differ.bit_length())
        return length

    def index_ranges(self, rules, dim, known, bits):
        """Children of one cut dimension that each rule overlaps, as a range per rule."""
        if bits == 0:
            return [(0, 0)] * len(rules)
        shift = ADDR_BITS - known - bits
        ranges = []
        for index in rules:
            value, length = self.prefix[index][dim]
            care = max(0, min(bits, length - known))
            free = bits - care
            low = ((value >> (shift + free)) & ((1 << care) - 1)) << free
            ranges.append((low, low | ((1 << free) - 1)))
        return ranges

    def cut_ranges(self, rules, known, bits):
        return zip(
            self.index_ranges(rules, 0, known[0], bits[0]),
            self.index_ranges(rules, 1, known[1], bits[1]),
        )

    def cut_counts(self, rules, known, bits, ranges=None):
        src_bits, dst_bits = bits
        width = 1 << dst_bits
        diff = [[0] * (width + 1) for _ in range((1 << src_bits) + 1)]
        for (src_low, src_high), (dst_low, dst_high) in ranges or self.cut_ranges(rules, known, bits):
            diff[src_low][dst_low] += 1
            diff[src_low][dst_high + 1] -= 1
            diff[src_high + 1][dst_low] -= 1
            diff[src_high + 1][dst_high + 1] += 1
        counts = []
        for row in range(1 << src_bits):
            for column in range(width + 1):
                if row:
                    diff[row][column] += diff[row - 1][column]
            running = 0
            for column in range(width):
                running += diff[row][column]
                counts.append(running)
        return counts

    def estimate(self, sizes, rows=0, row_budget=1):
        """Share of the slot, split-row and cut-row budgets that nodes of
        ``sizes`` rules will take, assuming each big node doubles its rules
        on the way down."""
        slots = splits = 0.0
        for size in sizes:
            if size <= self.leaf_size:
                slots += size
                continue
            slots += 2 * size
            splits += (2 * size / self.leaf_size - 1) / 3
        return slots / self.slot_budget + splits / self.split_budget + rows / row_budget

    def cut_children(self, rules, known, bits, ranges=None):
        src_bits, dst_bits = bits
        children = [[] for _ in range(1 << (src_bits + dst_bits))]
        for index, ((src_low, src_high), (dst_low, dst_high)) in zip(
            rules, ranges or self.cut_ranges(rules, known, bits)
        ):
            for src_part in range(src_low, src_high + 1):
                base = src_part << dst_bits
                for dst_part in range(dst_low, dst_high + 1):
                    children[base | dst_part].append(index)
        return children

    def choose_cut(self, rules, max_bits, row_budget):
        """Cut bits just below the common prefix of the small fields that take
        the least of the budgets, or None if no cut beats leaving the node to
        the split levels."""
        known = [self.common_prefix(rules, dim) for dim in (0, 1)]
        limits = [0 if length is None else min(MAX_CUT_BITS, ADDR_BITS - length) for length in known]
        known = [0 if length is None else length for length in known]
        best = None
        # the ranges of each dimension depend on its own bit count only
        src_ranges = [self.index_ranges(rules, 0, known[0], bits) for bits in range(limits[0] + 1)]
        dst_ranges = [self.index_ranges(rules, 1, known[1], bits) for bits in range(limits[1] + 1)]
        for src_bits in range(limits[0] + 1):
            for dst_bits in range(limits[1] + 1):
                bits = (src_bits, dst_bits)
                if not 0 < src_bits + dst_bits <= max_bits:
                    continue
                ranges = list(zip(src_ranges[src_bits], dst_ranges[dst_bits]))
                counts = self.cut_counts(rules, known, bits, ranges)
                if max(counts) >= len(rules) or sum(counts) > CUT_GROWTH * len(rules):
                    continue
                children = self.cut_children(rules, known, bits, ranges)
                distinct = {tuple(child) for child in children if child}
                score = self.estimate([len(child) for child in distinct], len(children), row_budget)
                if best is None or score < best[0]:
                    best = (score, bits)
        if best is None or best[0] >= self.estimate([len(rules)]):
            return None
        return known, best[1]

    def make_cut(self, node, level, known, bits):
        src_bits, dst_bits = bits
        children = self.cut_children(node.rules, known, bits)
        node.kind = "cut"
        node.level = level
        node.params = CutParams(
            src_shift=ADDR_BITS - known[0] - src_bits if src_bits else 0,
            src_bits=src_bits,
            dst_shift=ADDR_BITS - known[1] - dst_bits if dst_bits else 0,
            dst_bits=dst_bits,
        )
        node.children = [self.node(child, level) if child else None for child in children]

    # splits

    def best_threshold(self, intervals, low, high):
        """Threshold in [low, high) that best halves ``intervals``, or None."""
        lows = sorted([interval[0] for interval in intervals])
        highs = sorted([interval[1] for interval in intervals])
        candidates = {value - 1 for value in lows if low <= value - 1 < high}
        candidates.update(value for value in highs if low <= value < high)
        count = len(intervals)
        bisect_right = bisect.bisect_right
        # the threshold ends each score, so the best one is unique
        best = None
        for threshold in candidates:
            left = bisect_right(lows, threshold)
            right = count - bisect_right(highs, threshold)
            score = (left if left > right else right, left + right, threshold)
            if best is None or score < best:
                best = score
        if best is None or best[0] >= count:
            return None
        return best[2]

    def choose_split(self, rules):
        best = None
        for position, code in enumerate(SPLIT_FIELDS):
            field_max = mask_bits(ADDR_BITS)
            intervals = [self.ranges[index][position] for index in rules]
            middle = self.best_threshold(intervals, 0, field_max)
            if middle is None:
                continue
            left = [interval for interval in intervals if interval[0] <= middle]
            right = [interval for interval in intervals if interval[1] > middle]
            lower = self.best_threshold(left, 0, middle)
            upper = self.best_threshold(right, middle + 1, field_max)
            thresholds = (
                middle if lower is None else lower,
                middle,
                middle if upper is None else upper,
            )
            children = self.split_children(rules, position, thresholds)
            sizes = [len(child) for child in children]
            score = (max(sizes), sum(sizes), position)
            if best is None or score < best[0]:
                best = (score, code, thresholds, children)
        if best is None or best[0][0] >= len(rules):
            return None
        return best[1:]

    def choose_deep_split(self, rules, remaining):
        """A split whose largest child keeps about the share of rules that lets
        the remaining split levels each take off an equal part."""
        count = len(rules)
        target = self.leaf_size + (count - self.leaf_size) * (remaining - 1) // remaining
        best = None
        for position, code in enumerate(SPLIT_FIELDS):
            intervals = [self.ranges[index][position] for index in rules]
            for thresholds in self.peel_thresholds(intervals, mask_bits(ADDR_BITS)):
                children = self.split_children(rules, position, thresholds)
                largest = max(len(child) for child in children)
                if largest >= count:
                    continue
                score = (abs(largest - target), largest, sum(len(child) for child in children), position)
                if best is None or score < best[0]:
                    best = (score, code, thresholds, children)
        if best is None:
            return None
        return best[1:]

    def peel_thresholds(self, intervals, field_max):
        """Threshold triples in which child 0 or child 3 keeps the rules on one
        side of a cut point and the other three children share the rest."""
        points = set()
        for interval_low, interval_high in intervals:
            if 0 <= interval_low - 1 < field_max:
                points.add(interval_low - 1)
            if 0 <= interval_high < field_max:
                points.add(interval_high)
        triples = set()
        for point in sorted(points):
            upper = [interval for interval in intervals if interval[1] > point]
            middle = self.best_threshold(upper, point + 1, field_max)
            middle = point if middle is None else middle
            top = [interval for interval in upper if interval[1] > middle]
            high = self.best_threshold(top, middle + 1, field_max)
            triples.add((point, middle, middle if high is None else high))
            lower = [interval for interval in intervals if interval[0] <= point]
            middle = self.best_threshold(lower, 0, point)
            middle = point if middle is None else middle
            bottom = [interval for interval in lower if interval[0] <= middle]
            low = self.best_threshold(bottom, 0, middle)
            triples.add((middle if low is None else low, middle, point))
        return sorted(triples)

    def split_children(self, rules, position, thresholds):
        edges = (-1,) + tuple(thresholds) + (mask_bits(ADDR_BITS),)
        children = [[] for _ in range(4)]
        spans = [
            (children[child], edges[child], edges[child + 1])
            for child in range(4)
            if edges[child] < edges[child + 1]
        ]
        ranges = self.ranges
        for index in rules:
            interval_low, interval_high = ranges[index][position]
            for child, low, high in spans:
                if interval_low <= high and interval_high > low:
                    child.append(index)
        return children

    # structure

    def big(self, node):
        return node is not None and node.kind == "leaf" and len(node.rules) > self.leaf_size

    def build(self):
        self.slot_budget = max(1, _Allocator(self.bounds, TARGET_LEAF, self.leaf_size).free)
        self.split_budget = max(
            1, sum(_Allocator(self.bounds, TARGET_SPLIT0 + level).free for level in range(SPLIT_LEVELS))
        )
        cut0 = _Allocator(self.bounds, TARGET_CUT0)
        cut1 = _Allocator(self.bounds, TARGET_CUT1)
        stages = [(LEVEL_CUT0, cut0), (LEVEL_CUT1, cut1)]
        for level in range(SPLIT_LEVELS):
            stages.append((split_level(level), _Allocator(self.bounds, TARGET_SPLIT0 + level)))

        self.root = self.node(range(len(self.pairs)), LEVEL_CUT0 - 1) if self.pairs else None
        pending = [self.root] if self.big(self.root) else []

        # largest nodes first, so budgets go where they help most
        for level, allocator in stages:
            waiting = []
            queued = set()
            for node in sorted(pending, key=lambda item: -len(item.rules)):
                if node.kind != "leaf":
                    continue
                choice = None
                if node.min_level <= level and allocator.free:
                    choice = self.place(node, level, allocator)
                if choice is None:
                    if id(node) not in queued:
                        queued.add(id(node))
                        waiting.append(node)
                    continue
                for child in node.children:
                    if self.big(child) and id(child) not in queued:
                        queued.add(id(child))
                        waiting.append(child)
            pending = waiting

    def place(self, node, level, allocator):
        if level in (LEVEL_CUT0, LEVEL_CUT1):
            max_bits = min(MAX_CUT_BITS, allocator.free.bit_length() - 1)
            choice = self.choose_cut(node.rules, max_bits, allocator.free) if max_bits > 0 else None
            if choice is None:
                return None
            self.make_cut(node, level, *choice)
            node.address = allocator.take(len(node.children))
            return node
        if node.stuck:
            return None
        if self.deep:
            choice = self.choose_deep_split(node.rules, split_level(SPLIT_LEVELS) - level)
        else:
            choice = self.choose_split(node.rules)
        if choice is None:
            node.stuck = True
            return None
        code, thresholds, children = choice
        node.kind = "split"
        node.level = level
        node.split = (code, thresholds)
        node.children = [self.node(child, level) if child else None for child in children]
        node.address = allocator.take(1)
        self.thresholds.extend((code, threshold) for threshold in thresholds)
        return node

    # overflow and layout

    def reachable(self):
        seen = set()
        order = []
        stack = [self.root] if self.root is not None else []
        while stack:
            node = stack.pop()
            if node is None or id(node) in seen:
                continue
            seen.add(id(node))
            order.append(node)
            stack.extend(node.children)
        return order

    def drop_overflow(self):
        leaves = [node for node in self.reachable() if node.kind == "leaf" and node.rules]
        live = {id(node): set(node.rules) for node in leaves}
        holders = {}
        for node in leaves:
            for index in node.rules:
                holders.setdefault(index, []).append(node)
        dropped = set()

        def drop(index):
            dropped.add(index)
            for holder in holders.pop(index, []):
                live[id(holder)].discard(index)

        def replication(index):
            return (len(holders.get(index, ())), self.rank[index])

        # leaves over LEAF_SIZE, the first of the fullest in leaf order first
        sets = [live[id(node)] for node in leaves]
        while sets:
            worst = max(sets, key=len)
            if len(worst) <= self.leaf_size:
                break
            drop(max(worst, key=replication))

        # leaf memory
        slots = _Allocator(self.bounds, TARGET_LEAF, self.leaf_size).free
        while True:
            unique = {tuple(sorted(rules)) for rules in live.values() if rules}
            if sum(len(rules) for rules in unique) <= slots:
                break
            drop(max(holders, key=replication))

        for node in leaves:
            node.rules = tuple(sorted(live[id(node)]))
        return dropped

    def layout(self):
        dropped = self.drop_overflow()
        placed = sorted(
            {index for node in self.reachable() if node.kind == "leaf" for index in node.rules},
            key=lambda index: self.rank[index],
        )

        # action words, or the next hops of a route table
        actions = {}
        action_of = {}
        action_rows = _Allocator(self.bounds, TARGET_ACTION)
        base = action_rows.next * ACTION_WORDS_PER_ROW
        shared = {}
        for index in placed:
            action = self.pairs[index][1]
            if self.routes:
                action_of[index] = action
                continue
            if self.share_actions and action in shared:
                action_of[index] = shared[action]
                continue
            word = base + len(actions)
            actions[word] = action
            action_of[index] = shared[action] = word
        rows_needed = -(-len(actions) // ACTION_WORDS_PER_ROW)
        if rows_needed > action_rows.free:
            raise BuildError(
                f"{len(actions)} action words need {rows_needed} rows, bounds hold {action_rows.free}"
            )

        # leaf slots
        slots = _Allocator(self.bounds, TARGET_LEAF, self.leaf_size)
        placed_leaves = {}
        memory = {}
        for node in self.reachable():
            if node.kind != "leaf" or not node.rules:
                continue
            found = placed_leaves.get(node.rules)
            if found is None:
                found = slots.take(len(node.rules))
                placed_leaves[node.rules] = found
                order = sorted(node.rules, key=lambda index: self.rank[index], reverse=True)
                for offset, index in enumerate(order):
                    entry = LeafSlot(self.pairs[index][0], action_of[index], 1)
                    memory[(TARGET_LEAF, found + offset)] = entry.to_int()
            node.address = found
            node.count = len(node.rules)

        # nodes
        for node in self.reachable():
            if node.kind == "cut":
                target = TARGET_CUT0 if node.level == LEVEL_CUT0 else TARGET_CUT1
                for index, child in enumerate(node.children):
                    params = child.params if child is not None and child.kind == "cut" else CutParams()
                    memory[(target, node.address + index)] = CutWord(self.pointer(child), params).to_int()
            elif node.kind == "split":
                code, thresholds = node.split
                split = SplitNode(code, thresholds, tuple(self.pointer(child) for child in node.children))
                memory[(TARGET_SPLIT0 + node.level - split_level(0), node.address)] = split.to_int()

        # action rows
        for word in range(0, len(actions), ACTION_WORDS_PER_ROW):
            row_words = [
                actions[base + word + offset]
                for offset in range(ACTION_WORDS_PER_ROW)
                if base + word + offset in actions
            ]
            memory[(TARGET_ACTION, (base + word) // ACTION_WORDS_PER_ROW)] = pack_action_row(row_words)

        root = self.root
        descriptor = Descriptor(
            valid=1,
            region=self.region,
            params=root.params if root is not None and root.kind == "cut" else CutParams(),
            pointer=self.pointer(root),
        )
        image = TreeImage(
            geometry=self.geometry,
            region=self.region,
            pipeline=self.pipeline,
            bounds=self.bounds,
            descriptor=descriptor,
            memory=memory,
            actions=actions,
            rules=[
                self.pairs[index]
                for index in sorted(range(len(self.pairs)), key=lambda index: self.rank[index])
                if index not in dropped
            ],
            unplaced=[self.pairs[index] for index in sorted(dropped, key=lambda index: self.rank[index])],
            thresholds=sorted(set(self.thresholds)),
            routes=self.routes,
        )
        image.stats = self.stats(placed_leaves)
        return image

    def pointer(self, node):
        if node is None:
            return NO_POINTER
        if node.kind == "leaf":
            if not node.rules:
                return NO_POINTER
            return Pointer(LEVEL_LEAF, node.address, node.count)
        return Pointer(node.level, node.address, 0)

    def stats(self, placed_leaves):
        nodes = self.reachable()
        levels = {}
        for node in nodes:
            if node.kind != "leaf":
                levels[node.level] = levels.get(node.level, 0) + 1
        return {
            "rules": len(self.pairs),
            "leaves": len(placed_leaves),
            "slots": sum(len(rules) for rules in placed_leaves),
            "nodes_by_level": dict(sorted(levels.items())),
        }


def build_tree(
    rules, leaf_size, depths, bounds, region=0, pipeline=0, actions=None, share_actions=False, deep=False
):
    """Lays out one tree.

    ``rules`` holds (Rule, Action) pairs or Rules whose actions come from
    ``actions``. ``depths`` is the Geometry of the block, whose LEAF_SIZE must
    equal ``leaf_size``. ``bounds`` is the region's Bounds; every row written
    lies inside them. Rules that do not fit a leaf or the leaf memory are
    dropped from the whole tree and returned in ``unplaced``. Action words are
    one per rule unless ``share_actions`` is set. With ``deep`` each split
    takes off only part of its rules, spread over the split levels left, so
    that a node reaches its leaves as late as the split levels allow.
    """
    if not isinstance(depths, Geometry):
        raise TypeError("depths must be the block's Geometry")
    if depths.leaf_size != leaf_size:
        raise ValueError(f"leaf size {leaf_size} against LEAF_SIZE {depths.leaf_size}")
    for target, (first, last) in bounds.ranges.items():
        if first <= last and last >= depths.depth(target):
            raise BuildError(f"bounds of target {target} pass its depth {depths.depth(target)}")
    pairs = normalize_rules(rules, actions)
    builder = _Builder(pairs, depths, bounds, region, pipeline, share_actions, deep)
    builder.build()
    return builder.layout()


def build_route_table(entries, geometry, bounds, region, deep=False, allow_unplaced=False):
    """Lays out one route table in the last tree pipeline (TREES - 1).

    ``entries`` holds (Rule, next hop) pairs. Each slot carries its entry's
    next hop as its action index and no action word is written, so the
    action range of ``bounds`` is not used. The tree cuts and splits on
    whatever fields part the entries, which is the destination address for
    the entries of ``rulegen.route_set``. An entry that fits no leaf raises
    BuildError, because the spill bank holds no route, unless
    ``allow_unplaced`` is set; it is then left out of ``rules`` and listed in
    ``unplaced``. The descriptor is the route descriptor of the table.
    """
    if not isinstance(geometry, Geometry):
        raise TypeError("geometry must be the block's Geometry")
    for target, (first, last) in bounds.ranges.items():
        if first <= last and last >= geometry.depth(target):
            raise BuildError(f"bounds of target {target} pass its depth {geometry.depth(target)}")
    pairs = normalize_routes(entries)
    builder = _Builder(
        pairs, geometry, bounds, region, geometry.trees - 1, False, deep=deep, routes=True
    )
    builder.build()
    image = builder.layout()
    if image.unplaced and not allow_unplaced:
        raise BuildError(
            f"{len(image.unplaced)} of {len(pairs)} routes fit no leaf, first route "
            f"{image.unplaced[0][0].rule_id}"
        )
    return image


def build_profile(
    rules, geometry, bounds, regions, spill_limit=None, share_actions=False, wide_to_spill=True
):
    """Partitions and builds every tree of one profile.

    ``bounds`` and ``regions`` give one Bounds and one region number per tree
    pipeline. The spill list holds every rule that a tree could not place and,
    with ``wide_to_spill``, every rule that would be copied into each leaf of
    a tree (see ``is_wide``).
    """
    pairs = normalize_rules(rules)
    spill = [pair for pair in pairs if wide_to_spill and is_wide(pair[0])]
    groups = partition([pair for pair in pairs if pair not in spill], geometry.trees)
    trees = []
    for pipeline, group in enumerate(groups):
        image = build_tree(
            group,
            geometry.leaf_size,
            geometry,
            bounds[pipeline],
            region=regions[pipeline],
            pipeline=pipeline,
            share_actions=share_actions,
        )
        trees.append(image)
        spill.extend(image.unplaced)
    if spill_limit is not None and len(spill) > spill_limit:
        raise BuildError(f"{len(spill)} rules left for a spill bank of {spill_limit}")
    return ProfileImage(trees, spill)


def linear_search(pairs, key):
    """Best (Rule, Action) of ``pairs`` for ``key`` by plain search, or None."""
    best = None
    for rule, action in pairs:
        if rule.matches(key) and (best is None or rule.rank < best[0].rank):
            best = (rule, action)
    return best
