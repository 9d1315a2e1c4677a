"""Meter state of every rule ID in key order, with the banks of the meter
memory, their errors, forwarding, repairs and the sweep, as the Meter errors
and sweep section gives them.

Key order fixes every color, every row and every bank, except where the
sweep's timing is free, and there the model keeps what the specification
allows and narrows it by the block's answer:

* While the sweep may run over a row with a faulty bank, a key or command on
  the row may come before or after the step that rewrites it. Both states are
  kept as worlds, a key gets every outcome that some world gives, and the
  block's answer, once seen, drops the worlds that do not give it. A world
  without the step ends once the sweep has had a whole visit of the row to
  itself. Error reports are then no longer predicted.
* A re-base moves a lagging finish value to the clock of the step's place,
  which is not known. It never changes a color, so the row keeps the value
  that the updates gave it, and a read command may return that value or the
  clock of any place at which the first step that moved it could have come.
  The value read back then stands.

ModelError is raised where even this leaves more than one answer open: a
second uncorrectable row while it is open whether the first one's repair
still waits, and a finish value that the sweep may have moved and that now
lags its clock by half the modulus or more.
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, replace

from .ecc import stored_width
from .errors import ModelError
from .meter import (
    FRACTION_BITS,
    FULL_ROW,
    GREEN,
    HALF,
    MODULUS,
    PROFILES,
    RED,
    REBASE_LAG,
    ZERO_PROFILE,
    Clock,
    MeterProfile,
    MeterRow,
    apply_key,
    signed_lag,
)

WINDOW = 5
COMMAND_PLACE = 40
# a METER_CONTROL write reaches the sweep some cycles after its B, and a step
# already under way when SWEEP is cleared still completes
SWEEP_SLACK = 64
# the sweep visits every row within this many cycles per row of the memory
SWEEP_VISIT = 16
INIT_SLACK = 16
MEMORY_ID_METER = 0x48
ROW_DATA_BITS = 68
FOREVER = 1 << 62

OP_READ, OP_WRITE, OP_RESET = 0, 1, 2
OKAY, SLVERR = 0, 2
FAIL = "fail"

CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"
PEAK, COMMIT = 0, 1


@dataclass(frozen=True)
class Report:
    """An error report of a meter bank, as UE_LOG and CORR_LAST name it."""

    cycle: int
    kind: str
    memory_id: int
    lane: int
    row: int
    scrub: bool
    taken: bool = True

    def word(self):
        return 1 << 31 | int(self.scrub) << 30 | self.lane << 24 | self.memory_id << 16 | self.row


@dataclass(frozen=True)
class World:
    """One possible state of one meter. ``banks`` holds the error of each bank,
    or is None while every bank is clean. ``written`` gives where each finish
    value was last set, and ``updates`` the updates of the row since, kept
    while a finish value may lag its clock by more than 2^30. ``notes`` are
    the outcomes this world gave to open keys and reads."""

    row: MeterRow = FULL_ROW
    last: int | None = None
    banks: tuple | None = None
    corrupted: int | None = None
    written: tuple = (None, None)
    updates: tuple = ()
    notes: tuple = ()


@dataclass(frozen=True)
class Open:
    """A lane whose outcome differs between the worlds of its meter: event
    ``number``, the lane's place among the keys of that meter in its beat, and
    the outcomes it may have."""

    number: int
    position: int
    choices: frozenset


@dataclass(frozen=True)
class Alternative:
    outcome: tuple
    world: World
    reports: tuple = ()
    failed: bool = False
    swept: bool = False


# cycle intervals, inclusive and sorted


def _intersect(left, right):
    found = []
    i = j = 0
    while i < len(left) and j < len(right):
        first = max(left[i][0], right[j][0])
        last = min(left[i][1], right[j][1])
        if first <= last:
            found.append((first, last))
        if left[i][1] < right[j][1]:
            i += 1
        else:
            j += 1
    return found


def _remove(intervals, holes):
    """``intervals`` without the cycles of ``holes`` (sorted by start)."""
    found = []
    for first, last in intervals:
        start = first
        for hole_first, hole_last in holes:
            if hole_last < start or hole_first > last:
                continue
            if hole_first > start:
                found.append((start, hole_first - 1))
            start = max(start, hole_last + 1)
            if start > last:
                break
        if start <= last:
            found.append((start, last))
    return found


def _merge(intervals):
    merged = []
    for first, last in sorted(intervals):
        if merged and first <= merged[-1][1] + 1:
            merged[-1] = (merged[-1][0], max(merged[-1][1], last))
        else:
            merged.append((first, last))
    return merged


def _inside(intervals, cycle):
    index = bisect.bisect_right(intervals, (cycle, FOREVER)) - 1
    return index >= 0 and intervals[index][0] <= cycle <= intervals[index][1]


# what a read command may return


@dataclass(frozen=True)
class Span:
    """The step places at which the sweep would move one finish value to its
    clock, and the place by which a step must have come, or None."""

    index: int
    steps: tuple
    latest: int | None


@dataclass(frozen=True, eq=False)
class Rebased:
    """A row read back whose finish values the sweep may have moved: each one
    is its value in ``row``, or the clock of the first step that moved it."""

    row: MeterRow
    cycle: int
    spans: tuple
    both_latest: int | None
    meters: object

    def _moved_at(self, span, value):
        """Step places of ``span`` whose clock is ``value``."""
        if span is None:
            return set()
        meters = self.meters
        rate_class = self.row.rate_class
        found = set()
        for first, last in span.steps:
            if span.latest is not None:
                last = min(last, span.latest)
            if first > last:
                continue
            low = meters._bytes(rate_class, first)[span.index]
            high = meters._bytes(rate_class, last)[span.index]
            target = low + (value - low) % MODULUS
            while target <= high:
                start = meters._first_place(rate_class, span.index, first, last, target)
                end = meters._first_place(rate_class, span.index, first, last, target + 1) - 1
                found.update(cycle for cycle in range(start, end + 1) if cycle not in meters.taken_cycles)
                target += MODULUS
        return found

    def _may_step(self, span, cycle):
        return span is not None and _inside(span.steps, cycle) and cycle not in self.meters.taken_cycles

    def allows(self, row):
        if not isinstance(row, MeterRow) or row.rate_class != self.row.rate_class:
            return False
        values = (row.peak_finish, row.commit_finish)
        nominal = (self.row.peak_finish, self.row.commit_finish)
        kept = [
            values[index] == nominal[index] and (span is None or span.latest is None)
            for index, span in enumerate(self.spans)
        ]
        moved = [self._moved_at(span, values[index]) for index, span in enumerate(self.spans)]
        peak, commit = self.spans
        if all(kept) and self.both_latest is None:
            return True
        if kept[PEAK] and any(not self._may_step(peak, cycle) for cycle in moved[COMMIT]):
            return True
        if kept[COMMIT] and any(not self._may_step(commit, cycle) for cycle in moved[PEAK]):
            return True
        if moved[PEAK] & moved[COMMIT]:
            return True
        # moved by two steps, which come at least a pass apart
        gap = self.meters.rules
        for first, second, other in ((PEAK, COMMIT, commit), (COMMIT, PEAK, peak)):
            early = [cycle for cycle in moved[first] if not self._may_step(other, cycle)]
            if early and moved[second] and min(early) + gap <= max(moved[second]):
                return True
        return False

    def __str__(self):
        names = [("peak", "commit")[span.index] for span in self.spans if span is not None]
        return f"{self.row} with its {' and '.join(names)} finish possibly moved to the clock by the sweep"


def _space_allows(space, row):
    if isinstance(space, Rebased):
        return space.allows(row)
    return space == row


class Outcomes:
    """What a meter command may give, as (response, row) entries: row None for
    a write or reset, and for a read a MeterRow or a Rebased."""

    def __init__(self, entries):
        self.entries = tuple(dict.fromkeys(entries))

    def responses(self):
        return {response for response, _ in self.entries}

    def restrict(self, response):
        return Outcomes(entry for entry in self.entries if entry[0] == response)

    def allows(self, outcome):
        response, row = outcome
        return any(entry[0] == response and _space_allows(entry[1], row) for entry in self.entries)

    def only(self):
        """The one (response, row) allowed, or None."""
        if len(self.entries) == 1 and not isinstance(self.entries[0][1], Rebased):
            return self.entries[0]
        return None

    def __str__(self):
        return " or ".join(f"{response}: {row}" for response, row in self.entries)


class Meters:
    """Every meter of the block: profiles, clocks, the state of each rule ID
    in key order, and the error reports of the meter banks.

    ``beat`` takes the metered keys of each accepted beat in acceptance order,
    and ``command`` each METER_CMD at its place (b - 40) among them.
    """

    def __init__(self, rules, lanes=1):
        self.rules = rules
        self.lanes = lanes
        self.bank_count = 4 if lanes == 2 else 1
        self.width = stored_width(ROW_DATA_BITS + (lanes == 2))
        self.reset(0)

    def reset(self, cycle):
        self.origin = cycle
        self.clocks = Clock(cycle)
        self.staged = [ZERO_PROFILE] * PROFILES
        self.worlds = {}
        self.sweep = [(cycle, True)]
        self.beat_cycle = None
        self.beat_metered = False
        self.keyed = set()
        # places that a metered key or a command took, which no sweep step can
        self.taken_cycles = set()
        self.repair_queue = None
        self.repairs = []
        self.command_cycle = None
        self.commands = 0
        self.events = 0
        self.open = {}
        self.reports = []
        self.lost = 0
        self.uncertain = []
        self.colors = [0, 0, 0]
        self.conflicts = []

    # profiles, clocks and the sweep

    def stage(self, rate_class, profile):
        if not 1 <= rate_class < PROFILES:
            raise ModelError(f"meter profile {rate_class} is not one of 1 to {PROFILES - 1}")
        if not isinstance(profile, MeterProfile):
            raise TypeError("a MeterProfile is staged")
        self.staged[rate_class] = profile

    def apply(self, cycle):
        """A METER_APPLY whose B is first offered in ``cycle``."""
        self.clocks.apply(cycle, self.staged)

    def profile(self, rate_class, cycle):
        return self.clocks.profile(rate_class, cycle)

    def clock_read(self, rate_class, cycle):
        """(peak, committed) of a clock read with its address handshake in ``cycle``."""
        if not 1 <= rate_class < PROFILES:
            raise ModelError(f"meter profile {rate_class} has no clocks")
        return self.clocks.read(rate_class, cycle)

    def set_sweep(self, enabled, cycle):
        if cycle < self.sweep[-1][0]:
            raise ModelError(f"METER_CONTROL write in cycle {cycle} comes before the last one")
        self.sweep.append((cycle, bool(enabled)))
        if enabled and self._corrupt_rows():
            self.uncertain.append(f"the sweep was enabled in cycle {cycle} with a faulty meter row")

    def _sweep_spans(self, certain):
        """Places at which a sweep step may come, or with ``certain`` those at
        which the sweep surely runs."""
        spans = []
        start = None
        for index, (cycle, enabled) in enumerate(self.sweep):
            if enabled and start is None:
                start = (index, cycle)
            elif not enabled and start is not None:
                spans.append((start, cycle))
                start = None
        if start is not None:
            spans.append((start, None))
        found = []
        for (index, on), off in spans:
            if index == 0:
                first = self.origin + (self.rules + INIT_SLACK + SWEEP_SLACK if certain else 0)
            else:
                first = on + SWEEP_SLACK if certain else on - COMMAND_PLACE
            if off is None:
                last = FOREVER
            else:
                last = off - COMMAND_PLACE if certain else off + SWEEP_SLACK
            if first <= last:
                found.append((first, last))
        return _merge(found)

    def sweep_possible(self, first, last):
        """True if a sweep step may come at some place in [first, last]."""
        return first <= last and bool(_intersect(self._sweep_spans(False), [(first, last)]))

    def _visit_due(self, intervals):
        """The place by which the sweep must have visited a row that lies in
        ``intervals`` (quiet places at which the sweep surely runs), or None.
        A visit comes within 16 RULES cycles plus one for each repair."""
        for first, last in intervals:
            bound = SWEEP_VISIT * self.rules
            while True:
                repairs = sum(1 for cycle in self.repairs if first - SWEEP_SLACK <= cycle <= first + bound)
                if SWEEP_VISIT * self.rules + repairs == bound:
                    break
                bound = SWEEP_VISIT * self.rules + repairs
            if last - first >= bound:
                return first + bound
        return None

    # keys

    def key_cycle(self, cycle):
        """A beat with a key was accepted in ``cycle``; it may be given to
        ``beat`` later."""
        self.keyed.add(cycle)

    def beat(self, cycle, candidates):
        """Colors (or FAIL) by lane of the metered keys of one accepted beat.

        ``candidates`` holds (lane, rule ID, rate class, frame length) of every
        lane whose result would be metered, in lane order. Every beat that
        carries a key is given, metered or not.
        """
        if self.beat_cycle is not None and cycle <= self.beat_cycle:
            raise ModelError(f"beat of cycle {cycle} given after the beat of cycle {self.beat_cycle}")
        if self.command_cycle is not None and cycle < self.command_cycle:
            raise ModelError(f"beat of cycle {cycle} given after a meter command placed at {self.command_cycle}")
        self.beat_cycle = cycle
        self.beat_metered = bool(candidates)
        self.keyed.add(cycle)
        if not candidates:
            return {}
        self.taken_cycles.add(cycle)
        if cycle == self.command_cycle:
            self.conflicts.append(
                f"a metered key was accepted in cycle {cycle}, which is b - 40 of a meter command"
            )

        groups = {}
        for lane, rule_id, rate_class, length in candidates:
            groups.setdefault(rule_id % self.rules, []).append((lane, rate_class, length))
        waiting = None
        queued = None
        outcomes = {}
        reports = []
        certain = True
        for rule, keys in groups.items():
            alternatives = []
            for world in self.worlds.get(rule, (World(),)):
                alternatives.extend(self._keys(world, rule, cycle, keys))
            results = {alternative.outcome for alternative in alternatives}
            if len(results) == 1:
                for (lane, _, _), outcome in zip(keys, next(iter(results))):
                    outcomes[lane] = outcome
            else:
                self.events += 1
                number = self.events
                self.open[number] = (rule, set(range(len(keys))))
                alternatives = [
                    replace(alternative, world=replace(
                        alternative.world, notes=alternative.world.notes + ((("key", number), alternative.outcome),)
                    ))
                    for alternative in alternatives
                ]
                for position, (lane, _, _) in enumerate(keys):
                    outcomes[lane] = Open(number, position, frozenset(result[position] for result in results))
            found = {alternative.reports for alternative in alternatives}
            if len(found) == 1 and not any(alternative.swept for alternative in alternatives):
                reports.extend(next(iter(found)))
            else:
                certain = False

            # a failing read queues a repair unless one waits or lane 0 queued one
            failing = {alternative.failed for alternative in alternatives}
            repair = False
            if self.lanes == 2 and True in failing:
                if waiting is None:
                    waiting = self._repair_waiting(cycle, rule)
                if not waiting and queued is None:
                    repair = True
                    queued = rule
                    # while the failure is open, the key's event tells whether it queued
                    self.repair_queue = (cycle, rule, None if failing == {True} else self.events)
                    self.repairs.append(cycle)
            worlds = []
            for alternative in alternatives:
                world = alternative.world
                if repair and alternative.failed:
                    # the repair writes every bank and is forwarded until it lands
                    world = replace(world, banks=None, corrupted=None)
                worlds.append(world)
            self.worlds[rule] = _deduplicate(worlds, cycle)

        self._log(reports, certain, cycle, f"meter reads of the beat of cycle {cycle}")
        for outcome in outcomes.values():
            if outcome != FAIL and not isinstance(outcome, Open):
                self.colors[outcome] += 1
        self._prune(cycle)
        return outcomes

    def _keys(self, world, rule, cycle, keys):
        """Alternatives of the keys of one beat on one meter in one world."""
        forwarded = world.last is not None and world.last >= cycle - WINDOW
        views = [(world, False)] if forwarded else self._views(world, cycle)
        paired = len(keys) == 2
        alternatives = []
        for state, swept in views:
            reports = ()
            failed = False
            if not forwarded:
                reports = self._errors(state, (keys[0][0],), rule, scrub=False)
                failed = any(report[0] == UNCORRECTABLE for report in reports)
            outcomes = []
            for index, (lane, rate_class, length) in enumerate(keys):
                if index == 0 and failed:
                    outcome = FAIL
                    state = replace(state, row=FULL_ROW, written=(cycle, cycle))
                else:
                    outcome, state = self._apply(state, rule, rate_class, length, cycle)
                state = self._write_banks(state, None if paired and index == 0 else lane)
                outcomes.append(outcome)
            state = self._updated(state, cycle)
            alternatives.append(Alternative(tuple(outcomes), state, reports, failed, swept))
        return alternatives

    def _apply(self, state, rule, rate_class, length, cycle):
        row = state.row
        self._check_lag(state, rule, cycle)
        peak, commit = self.clocks.clocks(rate_class, cycle)
        profile = self.clocks.profile(rate_class, cycle)
        outcome, new_row = apply_key(row, rate_class, length, peak, commit, profile)
        if row.rate_class != rate_class:
            written = (cycle, cycle)
        else:
            written = list(state.written)
            if outcome != RED:
                written[PEAK] = cycle
            if outcome == GREEN:
                written[COMMIT] = cycle
            written = tuple(written)
        return outcome, replace(state, row=new_row, written=written)

    def _write_banks(self, state, writer):
        """A key of lane ``writer`` (None for a lane 0 whose lane 1 writes)
        writes the banks of its writer lane."""
        if state.banks is None or writer is None:
            return state
        banks = list(state.banks)
        for bank in range(len(banks)):
            if bank // 2 == writer or self.lanes == 1:
                banks[bank] = None
        if any(banks):
            return replace(state, banks=tuple(banks))
        return replace(state, banks=None, corrupted=None)

    def _errors(self, state, readers, rule, scrub):
        """Error reports of a read by reader lanes ``readers``: a reader r
        decodes banks (0, r) and (1, r)."""
        if state.banks is None:
            return ()
        found = []
        for bank, error in enumerate(state.banks):
            if error and (self.lanes == 1 or bank % 2 in readers):
                found.append((error, MEMORY_ID_METER + bank, bank % 2, rule, scrub))
        return tuple(found)

    def _views(self, world, cycle):
        """(state, swept) for each way a read of the memory in ``cycle`` may find
        a row: as the updates left it, or, while the sweep may run, after a
        step that rewrote a faulty row."""
        if world.banks is None:
            return [(world, False)]
        first = world.corrupted if world.last is None else world.last + WINDOW + 1
        views = []
        gap = [(first, cycle - 1)]
        if self._visit_due(_intersect(self._sweep_spans(True), gap)) is None:
            views.append((world, False))
        places = _intersect(self._sweep_spans(False), gap)
        if any(place not in self.taken_cycles for start, end in places for place in range(start, end + 1)):
            row = FULL_ROW if UNCORRECTABLE in world.banks else world.row
            written = (cycle, cycle) if row != world.row else world.written
            views.append((replace(world, row=row, banks=None, corrupted=None, written=written), True))
        return views

    def _updated(self, state, cycle):
        """The state after an update of its row in ``cycle``."""
        updates = (cycle,)
        if any(lag > REBASE_LAG for lag in self._lags(state, cycle)):
            updates = state.updates + (cycle,)
        return replace(state, last=cycle, updates=updates)

    def _lags(self, state, cycle):
        """How far each finish value lags its clock in ``cycle``, counted from
        where it was set, so past half the modulus without wrapping."""
        rate_class = state.row.rate_class
        if rate_class == 0:
            return ()
        lags = []
        values = (state.row.peak_finish, state.row.commit_finish)
        for index, written in enumerate(state.written):
            if written is None:
                continue
            then = self._bytes(rate_class, written)[index]
            now = self._bytes(rate_class, cycle)[index]
            lags.append(signed_lag(then % MODULUS, values[index]) + now - then)
        return lags

    def _bytes(self, rate_class, cycle):
        """Unbounded (peak, committed) clocks in bytes."""
        return tuple(value >> FRACTION_BITS for value in self.clocks.accumulators(rate_class, cycle))

    def _check_lag(self, state, rule, cycle):
        """A key on a finish value that lags by half the modulus or more reads it
        as leading, but would not if the sweep had moved it."""
        for index, lag in enumerate(self._lags(state, cycle)):
            if lag >= HALF and self._span(state, index, cycle) is not None:
                raise ModelError(
                    f"cycle {cycle}: meter {rule}'s {('peak', 'commit')[index]} finish lags by half the "
                    "modulus or more and the sweep may have moved it, so the color is open"
                )

    # re-base

    def _span(self, state, index, cycle):
        """The Span of finish ``index`` of a row read in ``cycle``, or None when
        no sweep step can have moved it."""
        rate_class = state.row.rate_class
        written = state.written[index]
        if rate_class == 0 or written is None or written >= cycle - 1:
            return None
        value = (state.row.peak_finish, state.row.commit_finish)[index]
        then = self._bytes(rate_class, written)[index]
        lag = signed_lag(then % MODULUS, value)
        # places where the lag is above 2^30 and below 2^31
        first = self._first_place(rate_class, index, written + 1, cycle - 1, then + REBASE_LAG - lag + 1)
        last = self._first_place(rate_class, index, written + 1, cycle - 1, then + HALF - lag) - 1
        if first > last:
            return None
        lagging = [(first, last)]
        holes = [(update, update + WINDOW) for update in sorted(set(state.updates + (written,)))]
        steps = _remove(_intersect(lagging, self._sweep_spans(False)), holes)
        if not steps:
            return None
        due = self._visit_due(_remove(_intersect(lagging, self._sweep_spans(True)), holes))
        return Span(index, tuple(steps), due)

    def _first_place(self, rate_class, index, first, last, target):
        """The first place in [first, last] whose unbounded clock is at least
        ``target``, or last + 1."""
        low, high = first, last + 1
        while low < high:
            middle = (low + high) // 2
            if self._bytes(rate_class, middle)[index] >= target:
                high = middle
            else:
                low = middle + 1
        return low

    def _read_space(self, state, cycle):
        """The row a read in ``cycle`` may return: a MeterRow, or a Rebased."""
        spans = tuple(self._span(state, index, cycle) for index in (PEAK, COMMIT))
        if spans == (None, None):
            return state.row
        quiet = _merge([step for span in spans if span is not None for step in span.steps])
        due = self._visit_due(_intersect(quiet, self._sweep_spans(True)))
        return Rebased(state.row, cycle, spans, due, self)

    # repairs

    def _repair_waiting(self, cycle, rule):
        """Whether a repair queued before ``cycle`` still waits. It takes the
        first later cycle in which no key is read from the meter memory; a cycle
        with no key is surely one, and one with a metered key surely not."""
        if self.repair_queue is None:
            return False
        queued, repaired, event = self.repair_queue
        between = range(queued + 1, cycle)
        if any(place not in self.keyed for place in between):
            self.repair_queue = None
            return False
        if event is not None:
            raise ModelError(
                f"cycle {cycle}: an uncorrectable read of meter {rule} while it is open whether "
                f"meter {repaired} failed in cycle {queued} and queued a repair"
            )
        if all(place in self.taken_cycles for place in between):
            return True
        raise ModelError(
            f"cycle {cycle}: an uncorrectable read of meter {rule} while the repair of meter "
            f"{repaired} may still wait, since every cycle after it held a key but not every key was metered"
        )

    def _prune(self, cycle):
        """Forgets the keyed cycles that no waiting repair can look at."""
        if len(self.keyed) < 4096:
            return
        if self.repair_queue is not None:
            queued = self.repair_queue[0]
            if any(place not in self.keyed for place in range(queued + 1, cycle)):
                self.repair_queue = None
        start = cycle - 64 if self.repair_queue is None else self.repair_queue[0]
        self.keyed = {place for place in self.keyed if place >= start}

    # commands

    def command(self, b_cycle, op, rule_id, row=None, injection=None):
        """A METER_CMD whose B is first offered in ``b_cycle``, placed as a key
        accepted in b - 40. ``injection`` is (bank, bit positions) of an armed
        injection for a write or reset. Returns the command's number and the
        Outcomes it may give."""
        cycle = b_cycle - COMMAND_PLACE
        if self.beat_cycle is not None and cycle < self.beat_cycle:
            raise ModelError(
                f"meter command placed at {cycle} given after the beat of cycle {self.beat_cycle}"
            )
        if cycle == self.beat_cycle and self.beat_metered:
            self.conflicts.append(
                f"a metered key was accepted in cycle {cycle}, which is b - 40 of a meter command"
            )
        self.command_cycle = cycle
        self.commands += 1
        self.taken_cycles.add(cycle)
        number = self.commands
        rule = rule_id % self.rules

        entries = []
        for world in self.worlds.get(rule, (World(),)):
            if any(name[0] == "command" for name, _ in world.notes) and op == OP_READ:
                raise ModelError(f"cycle {cycle}: meter {rule} read again before the last read was seen")
            forwarded = world.last is not None and world.last >= cycle - WINDOW
            views = [(world, False)] if forwarded else self._views(world, cycle)
            for state, swept in views:
                if op == OP_READ:
                    entries.append(self._read(state, rule, cycle, forwarded) + (swept,))
                else:
                    written = FULL_ROW if op == OP_RESET else row
                    entries.append(((OKAY, None), self._written(state, written, cycle, injection), (), swept))
        outcomes = Outcomes(entry[0] for entry in entries)
        worlds = []
        for outcome, world, _, _ in entries:
            world = self._updated(world, cycle)
            if outcomes.only() is None:
                world = replace(world, notes=world.notes + ((("command", number), outcome),))
            worlds.append(world)
        self.worlds[rule] = _deduplicate(worlds, cycle)
        found = {entry[2] for entry in entries}
        certain = len(found) == 1 and not any(entry[3] for entry in entries)
        self._log(next(iter(found)) if certain else (), certain, cycle, f"meter command at {cycle}")
        if any(world.corrupted == cycle for world in worlds) and self.sweep_possible(cycle, cycle + 1):
            self.uncertain.append(f"a meter row was made faulty in cycle {cycle} with the sweep running")
        return number, outcomes

    def _read(self, state, rule, cycle, forwarded):
        """(outcome, state after, reports) of a read command, which reads every
        bank and writes what it read to every bank."""
        reports = () if forwarded else self._errors(state, (0, 1), rule, scrub=True)
        if any(report[0] == UNCORRECTABLE for report in reports):
            state = replace(state, row=FULL_ROW, written=(cycle, cycle), banks=None, corrupted=None)
            return (SLVERR, FULL_ROW), state, reports
        space = self._read_space(state, cycle)
        state = replace(state, banks=None, corrupted=None)
        if not isinstance(space, Rebased):
            state = replace(state, written=(cycle, cycle))
        return (OKAY, space), state, reports

    def _written(self, world, row, cycle, injection):
        """A write or reset: every bank gets ``row``, and an armed injection
        flips bits of one bank's codeword."""
        state = replace(world, row=row, written=(cycle, cycle), banks=None, corrupted=None)
        if injection is None:
            return state
        bank, positions = injection
        flips = {position for position in positions if 0 <= position < self.width}
        if not flips:
            return state
        banks = [None] * self.bank_count
        banks[bank] = CORRECTED if len(flips) == 1 else UNCORRECTABLE
        return replace(state, banks=tuple(banks), corrupted=cycle)

    # narrowing by what the block gave

    def observe(self, number, rule_id, outcome):
        """Keeps the worlds in which command ``number`` may have given
        ``outcome``, and takes the row it read as the row it wrote back."""
        name = ("command", number)

        def keeps(world, notes):
            space = notes.pop(name, None)
            if space is None:
                return world
            response, row = space
            if response != outcome[0] or not _space_allows(row, outcome[1]):
                return None
            if isinstance(row, Rebased):
                world = self._settle_read(world, row, outcome[1])
            return world

        self._narrow(rule_id % self.rules, f"meter command {number}", keeps)

    def _settle_read(self, world, space, read):
        """The finish values that a read left and no update has set since are
        the ones it returned."""
        values = [world.row.peak_finish, world.row.commit_finish]
        written = list(world.written)
        for index, value in enumerate((read.peak_finish, read.commit_finish)):
            if written[index] is not None and written[index] < space.cycle:
                values[index] = value
                written[index] = space.cycle
        return replace(world, row=MeterRow(world.row.rate_class, *values), written=tuple(written))

    def observe_key(self, open_lane, outcome):
        """Keeps the worlds in which the lane of ``open_lane`` (an Open) had
        ``outcome``; raises ModelError when none does."""
        if open_lane.number not in self.open:
            raise ModelError(f"event {open_lane.number} of the meters is not open")
        rule, positions = self.open[open_lane.number]
        name = ("key", open_lane.number)

        def keeps(world, notes):
            found = notes.get(name)
            if found is not None and found[open_lane.position] != outcome:
                return None
            if len(positions) == 1:
                notes.pop(name, None)
            return world

        self._narrow(rule, f"the key of event {open_lane.number}", keeps)
        if self.repair_queue is not None and self.repair_queue[2] == open_lane.number and open_lane.position == 0:
            queued, repaired, _ = self.repair_queue
            if outcome == FAIL:
                self.repair_queue = (queued, repaired, None)
            else:
                self.repair_queue = None
                self.repairs.remove(queued)
        positions.discard(open_lane.position)
        if not positions:
            del self.open[open_lane.number]
        if outcome != FAIL:
            self.colors[outcome] += 1

    def _narrow(self, rule, what, keeps):
        kept = []
        for world in self.worlds.get(rule, [World()]):
            notes = dict(world.notes)
            world = keeps(world, notes)
            if world is not None:
                kept.append(replace(world, notes=tuple(notes.items())))
        if not kept:
            raise ModelError(f"no state of meter {rule} allowed by the specification gives what {what} gave")
        self.worlds[rule] = _deduplicate(kept, self.beat_cycle or self.origin)

    def sweep_rewrote(self, rule_id):
        """The sweep was seen to log an uncorrectable bank of this meter and
        rewrite it full; no key on the meter is in flight."""
        rule = rule_id % self.rules
        worlds = []
        for world in self.worlds.get(rule, (World(),)):
            if world.banks is None or UNCORRECTABLE not in world.banks:
                raise ModelError(f"meter {rule} holds no uncorrectable bank for the sweep to rewrite")
            cycle = self.beat_cycle or self.origin
            worlds.append(replace(world, row=FULL_ROW, written=(cycle, cycle), banks=None, corrupted=None))
        self.worlds[rule] = _deduplicate(worlds, self.beat_cycle or self.origin)

    # queries

    def rows(self, rule_id):
        """Every row the meter may hold after the updates given so far, with
        each finish value as the updates left it."""
        return {world.row for world in self.worlds.get(rule_id % self.rules, (World(),))}

    def row(self, rule_id):
        rows = self.rows(rule_id)
        if len(rows) != 1:
            raise ModelError(f"meter {rule_id % self.rules} may hold any of {sorted(rows, key=str)}")
        return rows.pop()

    def taken(self, kind):
        if self.uncertain:
            raise ModelError(f"meter error reports are not predictable: {self.uncertain[0]}")
        return [report for report in self.reports if report.kind == kind and report.taken]

    def _log(self, reports, certain, cycle, where):
        """Arbitrates the reports of one cycle: uncorrectable first, then the
        lowest memory ID; the others are lost."""
        if not certain:
            self.uncertain.append(f"{where} may or may not have reported errors")
            return
        if not reports:
            return
        found = sorted(reports, key=lambda report: (report[0] != UNCORRECTABLE, report[1]))
        for index, (kind, memory_id, lane, row, scrub) in enumerate(found):
            self.reports.append(Report(cycle, kind, memory_id, lane, row, scrub, index == 0))
        self.lost += len(found) - 1

    def _corrupt_rows(self):
        return [
            rule
            for rule, worlds in self.worlds.items()
            if any(world.banks is not None for world in worlds)
        ]


def _deduplicate(worlds, cycle):
    """Worlds in first-seen order, merging those that differ only in the cycle
    of an update that no later key can take by forwarding."""
    merged = {}
    for world in worlds:
        key = world
        if world.last is not None and world.last < cycle - WINDOW:
            key = replace(world, last=None)
        kept = merged.get(key)
        if kept is None or (world.last is not None and world.last < kept.last):
            merged[key] = world
    return list(merged.values())
