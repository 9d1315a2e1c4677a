"""Meter state of every rule ID in key order, with the banks of the meter
memory, their errors, forwarding, repairs and the sweep, as the Meter errors
and sweep section gives them.

Where the specification leaves an outcome open (when the sweep visits a row,
where a repair falls and what it writes), every possible state of the meter is
kept as a world. A key or a command read whose outcome differs between worlds
gets every outcome that some world gives, and the block's answer, once seen,
narrows the worlds to those that give it. An outcome that no rule of the
specification decides (a tag decoded from an uncorrectable codeword selecting
between two different rows) raises ModelError.
"""

from __future__ import annotations

from dataclasses import dataclass, replace

from .ecc import stored_width
from .errors import ModelError
from .meter import (
    FULL_ROW,
    PROFILES,
    REBASE_LAG,
    ZERO_PROFILE,
    Clock,
    MeterProfile,
    apply_key,
    signed_lag,
)

WINDOW = 5
REPAIR_LIMIT = 16
COMMAND_PLACE = 40
# a sweep step already under way when SWEEP is cleared still completes
SWEEP_STOP = 64
MEMORY_ID_METER = 0x48
ROW_DATA_BITS = 68

OP_READ, OP_WRITE, OP_RESET = 0, 1, 2
OKAY, SLVERR = 0, 2
FAIL = "fail"

CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"
# found by a read command, whose write-back the specification does not give
MAYBE_CORRECTED = "maybe corrected"
UNKNOWN = "unknown"


@dataclass(frozen=True)
class Bank:
    row: object = FULL_ROW
    tag: int | None = 0
    error: str | None = None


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
    """One possible state of one meter. ``banks`` is None while every bank
    decodes to ``row``; ``tags`` are the writers' tags an update reads."""

    row: object = FULL_ROW
    tags: tuple = (0, 0)
    last: int | None = None
    banks: tuple | None = None
    corrupted: int | None = None
    repair: int | None = None
    repair_full: bool = True
    reads: tuple = ()


@dataclass(frozen=True)
class Decode:
    failed: bool
    row: object
    tags: tuple
    reports: tuple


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
    repair: bool = False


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
        self.repair_rule = None
        self.beat_cycle = None
        self.beat_metered = False
        self.busy = set()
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

    def sweep_possible(self, first, last):
        """True if a sweep step may run in some cycle of [first, last]."""
        if first > last:
            return False
        for index, (start, enabled) in enumerate(self.sweep):
            if not enabled:
                continue
            end = None
            for later, on in self.sweep[index + 1:]:
                if not on:
                    end = later + SWEEP_STOP
                    break
            if start <= last and (end is None or first <= end):
                return True
        return False

    # keys

    def key_cycle(self, cycle):
        """A beat with a key was accepted in ``cycle``; it may be given to
        ``beat`` later. A repair never takes such a cycle."""
        self.busy.add(cycle)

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
        self.busy.discard(cycle)
        self._key_cycle(cycle)
        if not candidates:
            return {}
        if cycle == self.command_cycle:
            self.conflicts.append(
                f"a metered key was accepted in cycle {cycle}, which is b - 40 of a meter command"
            )

        groups = {}
        for lane, rule_id, rate_class, length in candidates:
            groups.setdefault(rule_id % self.rules, []).append((lane, rate_class, length))
        queued = self._repair_queued(cycle)
        outcomes = {}
        reports = []
        certain = True
        requests = set()
        repaired = None
        for rule, keys in groups.items():
            alternatives = []
            for world in self._advance(rule, cycle):
                alternatives.extend(self._keys(world, rule, cycle, keys))
            results = {alternative.outcome for alternative in alternatives}
            if any(UNKNOWN in result for result in results):
                raise ModelError(self._open(rule, cycle, keys, results))
            if len(results) == 1:
                for (lane, _, _), outcome in zip(keys, next(iter(results))):
                    outcomes[lane] = outcome
            else:
                self.events += 1
                number = self.events
                self.open[number] = (rule, set(range(len(keys))))
                alternatives = [
                    replace(alternative, world=replace(
                        alternative.world, reads=alternative.world.reads + ((number, alternative.outcome),)
                    ))
                    for alternative in alternatives
                ]
                for position, (lane, _, _) in enumerate(keys):
                    outcomes[lane] = Open(number, position, frozenset(result[position] for result in results))
            found = {alternative.reports for alternative in alternatives}
            if len(found) == 1:
                reports.extend(next(iter(found)))
            else:
                certain = False
            worlds = []
            for alternative in alternatives:
                if not alternative.repair:
                    worlds.append(alternative.world)
                    continue
                requests.add(rule)
                queued_worlds = self._queue_repair(alternative.world, rule, cycle, queued)
                if queued_worlds[0] is not alternative.world:
                    repaired = rule
                worlds.extend(queued_worlds)
            self.worlds[rule] = _deduplicate(worlds, cycle)

        if len(requests) > 1:
            raise ModelError(
                f"cycle {cycle}: uncorrectable meter reads of meters {sorted(requests)} in one "
                "beat; which one's repair is queued is not specified"
            )
        if repaired is not None:
            self.repair_rule = repaired
        self._log(reports, certain, cycle, f"meter reads of the beat of cycle {cycle}")
        for outcome in outcomes.values():
            if outcome != FAIL and not isinstance(outcome, Open):
                self.colors[outcome] += 1
        return outcomes

    def _keys(self, world, rule, cycle, keys):
        """Alternatives of the keys of one beat on one meter in one world."""
        lane = keys[0][0]
        if world.last is not None and world.last >= cycle - WINDOW:
            views = [(world, None, ())]
        else:
            views = self._reads(world, rule, cycle, (lane,))
        alternatives = []
        paired = len(keys) == 2
        for base, decode, extra in views:
            if decode is not None and decode.row == UNKNOWN and not decode.failed:
                alternatives.append(Alternative((UNKNOWN,) * len(keys), base))
                continue
            state = base
            outcomes = []
            reports = list(extra)
            repair = False
            for index, (lane, rate_class, length) in enumerate(keys):
                read = decode if index == 0 else None
                if read is not None:
                    reports.extend(self._key_reports(read, rule, cycle))
                row = state.row if read is None else read.row
                tags = state.tags if read is None else read.tags
                if read is not None and read.failed:
                    outcome, new_row = FAIL, FULL_ROW
                    repair = self.lanes == 2
                else:
                    peak, commit = self.clocks.clocks(rate_class, cycle)
                    profile = self.clocks.profile(rate_class, cycle)
                    outcome, new_row = apply_key(row, rate_class, length, peak, commit, profile)
                writes = not (paired and index == 0)
                state = self._write(state, new_row, tags, cycle, lane if writes else None)
                outcomes.append(outcome)
            alternatives.append(Alternative(tuple(outcomes), self._settle(state), tuple(reports), repair))
        return alternatives

    def _write(self, state, row, tags, cycle, writer):
        """The state after an update of ``row`` that read ``tags``, written
        by ``writer`` (None for a lane 0 whose lane 1 writes)."""
        if state.banks is None:
            return replace(state, row=row, last=cycle)
        banks = list(state.banks)
        if writer is None:
            new_tags = tags
        elif self.lanes == 1:
            banks[0] = Bank(row)
            new_tags = (0, 0)
        elif writer == 0:
            tag = tags[1]
            banks[0] = banks[1] = Bank(row, tag)
            new_tags = (tag, tag)
        else:
            tag = None if tags[0] is None else 1 - tags[0]
            banks[2] = banks[3] = Bank(row, tag)
            new_tags = (tags[0], tag)
        return replace(state, row=row, tags=new_tags, last=cycle, banks=tuple(banks))

    def _settle(self, state):
        """Drops the banks of a state once each of them holds a clean codeword
        and every reader decodes the meter's row."""
        if state.banks is None:
            return state
        if any(bank.error or bank.tag is None for bank in state.banks):
            return state
        for reader in range(2 if self.lanes == 2 else 1):
            decode = self._decode(state, (reader,))
            if decode.row != state.row:
                return state
        return replace(state, tags=(0, 0), banks=None, corrupted=None)

    # memory reads

    def _reads(self, world, rule, cycle, readers):
        """(state read from, Decode, sweep marks) for each way a read from the
        memory may find the row: as the updates left it, after the sweep fixed
        a faulty bank, or after the sweep re-based a lagging row."""
        views = [(world, ())]
        if world.banks is not None and any(bank.error for bank in world.banks):
            if self.sweep_possible(world.corrupted, cycle - 1):
                views.extend((swept, (("sweep", rule),)) for swept in self._swept(world))
        for state, marks in list(views):
            if self._may_rebase(state, cycle):
                views.append((replace(state, row=FULL_ROW, tags=(0, 0), banks=None, corrupted=None), marks))
        found = []
        for state, marks in views:
            decode = self._decode(state, readers)
            if decode.row not in (None, UNKNOWN, state.row):
                raise ModelError(
                    f"cycle {cycle}: meter {rule} decodes to {decode.row} from its banks where key "
                    f"order gives {state.row}; the model has no rule for this state"
                )
            found.append((state, decode, marks))
        return found

    def _swept(self, world):
        """States after a sweep step on a faulty row: written full if a bank
        is uncorrectable, otherwise corrected, with equal tags."""
        if any(bank.error == UNCORRECTABLE for bank in world.banks):
            return [replace(world, row=FULL_ROW, tags=(0, 0), banks=None, corrupted=None)]
        rows = {self._decode(world, (reader,)).row for reader in range(2 if self.lanes == 2 else 1)}
        return [replace(world, row=row, tags=(0, 0), banks=None, corrupted=None) for row in rows if row != UNKNOWN]

    def _may_rebase(self, world, cycle):
        """True if the sweep may have written a lagging row full since its last update."""
        rate_class = world.row.rate_class
        if rate_class == 0 or world.last is None:
            return False
        then = self.clocks.clocks(rate_class, world.last)
        advance = self.clocks.advance(rate_class, world.last, cycle)
        lags = (
            signed_lag(then[0], world.row.peak_finish) + advance[0],
            signed_lag(then[1], world.row.commit_finish) + advance[1],
        )
        if max(lags) <= REBASE_LAG:
            return False
        return self.sweep_possible(world.last + 1, cycle - 1)

    def _decode(self, world, readers):
        """What a read by reader lanes ``readers`` finds in the memory."""
        if world.banks is None:
            return Decode(False, world.row, world.tags, ())
        reports = []
        failed = False
        rows = set()
        tags = (0, 0)
        for reader in readers:
            pair = [reader] if self.lanes == 1 else [reader, 2 + reader]
            banks = [world.banks[index] for index in pair]
            for index, bank in zip(pair, banks):
                if bank.error:
                    reports.append((bank.error, index))
            if any(bank.error == UNCORRECTABLE for bank in banks):
                failed = True
                tags = tuple(None if bank.error == UNCORRECTABLE else bank.tag for bank in banks)
                continue
            if self.lanes == 1:
                rows.add(banks[0].row)
                continue
            first, second = banks
            tags = (first.tag, second.tag)
            if None in tags:
                rows.add(first.row if first.row == second.row else UNKNOWN)
            else:
                rows.add(first.row if first.tag == second.tag else second.row)
        if failed:
            return Decode(True, None, tags, tuple(reports))
        row = rows.pop() if len(rows) == 1 else UNKNOWN
        return Decode(False, row, tags, tuple(reports))

    def _key_reports(self, decode, rule, cycle):
        return [(kind, MEMORY_ID_METER + bank, bank % 2, rule, False) for kind, bank in decode.reports]

    def _log(self, reports, certain, cycle, where):
        """Arbitrates the reports of one cycle: uncorrectable first, then the
        lowest memory ID; the others are lost."""
        if not certain:
            self.uncertain.append(f"{where} may or may not have reported errors")
            return
        found = [report for report in reports if report[0] in (CORRECTED, UNCORRECTABLE, MAYBE_CORRECTED)]
        if any(report[0] == "sweep" for report in reports):
            self.uncertain.append(f"{where} may follow a sweep step")
        if not found:
            return
        if any(report[0] == MAYBE_CORRECTED for report in found):
            self.uncertain.append(f"{where} read a bank whose correction by a read command is not specified")
        found.sort(key=lambda report: (report[0] != UNCORRECTABLE, report[1]))
        for index, (kind, memory_id, lane, row, scrub) in enumerate(found):
            kind = CORRECTED if kind == MAYBE_CORRECTED else kind
            self.reports.append(Report(cycle, kind, memory_id, lane, row, scrub, index == 0))
        self.lost += len(found) - 1

    # repairs

    def _repair_queued(self, cycle):
        """Whether a repair of another meter waits in ``cycle``: True, False, or
        None when that depends on where it falls."""
        if self.repair_rule is None:
            return False
        pending = {
            world.repair is not None and world.repair > cycle
            for world in self.worlds.get(self.repair_rule, ())
        }
        if pending <= {False}:
            self.repair_rule = None
            return False
        return True if pending == {True} else None

    def _queue_repair(self, world, rule, cycle, queued):
        """Worlds after an uncorrectable read of ``rule`` at two lanes: a
        repair in any cycle up to REPAIR_LIMIT later, writing the full row or
        the row it finds, unless a repair already waits."""
        if world.repair is not None and world.repair > cycle:
            return [world]
        if rule != self.repair_rule:
            if queued is None:
                raise ModelError(
                    f"cycle {cycle}: an uncorrectable read of meter {rule} while the repair of "
                    f"meter {self.repair_rule} may still wait; whether it is repaired is not specified"
                )
            if queued:
                return [world]
        worlds = [
            replace(world, repair=place, repair_full=full)
            for place in range(cycle + 1, cycle + REPAIR_LIMIT + 1)
            if place not in self.busy
            for full in (True, False)
        ]
        if not worlds:
            raise ModelError(f"cycle {cycle}: no cycle without a key is left for the repair of meter {rule}")
        return worlds

    def _key_cycle(self, cycle):
        """A repair takes a cycle with no key, so worlds that place one in
        ``cycle`` end."""
        if self.repair_rule is None:
            return
        worlds = [world for world in self.worlds.get(self.repair_rule, ()) if world.repair != cycle]
        if not worlds:
            raise ModelError(f"no cycle is left for the repair of meter {self.repair_rule}")
        self.worlds[self.repair_rule] = worlds

    def _advance(self, rule, cycle):
        """The worlds of a meter in ``cycle``, with the repairs placed before it done."""
        worlds = []
        for world in self.worlds.get(rule, (World(),)):
            if world.repair is not None and world.repair < cycle:
                row = FULL_ROW if world.repair_full else world.row
                world = replace(
                    world, row=row, tags=(0, 0), last=world.repair, banks=None, corrupted=None, repair=None
                )
            worlds.append(world)
        return worlds

    # commands

    def command(self, b_cycle, op, rule_id, row=None, injection=None):
        """A METER_CMD whose B is first offered in ``b_cycle``, placed as a key
        accepted in b - 40. ``injection`` is (bank, bit positions) of an armed
        injection for a write or reset. Returns the command's number and the
        set of (response, row read) the block may give, row None for a write
        or reset."""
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
        rule = rule_id % self.rules
        if self.repair_rule is not None:
            worlds = [world for world in self.worlds.get(self.repair_rule, ()) if world.repair != cycle]
            self.worlds[self.repair_rule] = worlds

        alternatives = []
        for world in self._advance(rule, cycle):
            if op == OP_READ:
                alternatives.extend(self._read_command(world, rule, cycle))
            else:
                written = FULL_ROW if op == OP_RESET else row
                alternatives.append(Alternative((OKAY, None), self._written(world, written, cycle, injection)))
        outcomes = {alternative.outcome for alternative in alternatives}
        if any(UNKNOWN in outcome for outcome in outcomes):
            raise ModelError(self._open(rule, cycle, [], outcomes))
        number = self.commands
        worlds = []
        for alternative in alternatives:
            world = alternative.world
            if len(outcomes) > 1:
                world = replace(world, reads=world.reads + ((number, alternative.outcome),))
            worlds.append(world)
        self.worlds[rule] = _deduplicate(worlds, cycle)
        found = {alternative.reports for alternative in alternatives}
        certain = len(found) == 1
        self._log(next(iter(found)) if certain else (), certain, cycle, f"meter command at {cycle}")
        corrupted = any(world.corrupted == cycle for world in worlds)
        if corrupted and self.sweep_possible(cycle, cycle + 1):
            self.uncertain.append(f"a meter row was made faulty in cycle {cycle} with the sweep running")
        return number, outcomes

    def _read_command(self, world, rule, cycle):
        if world.last is not None and world.last >= cycle - WINDOW:
            return [Alternative((OKAY, world.row), replace(world, last=cycle))]
        readers = (0, 1) if self.lanes == 2 else (0,)
        alternatives = []
        for base, decode, extra in self._reads(world, rule, cycle, readers):
            reports = tuple(extra) + tuple(
                (kind, MEMORY_ID_METER + bank, bank % 2, rule, True) for kind, bank in decode.reports
            )
            if decode.failed:
                state = replace(base, row=FULL_ROW, tags=(0, 0), last=cycle, banks=None, corrupted=None)
                alternatives.append(Alternative((SLVERR, FULL_ROW), state, reports))
                continue
            state = replace(base, last=cycle)
            if state.banks is not None:
                banks = tuple(
                    replace(bank, error=MAYBE_CORRECTED) if bank.error == CORRECTED else bank
                    for bank in state.banks
                )
                state = replace(state, banks=banks)
            alternatives.append(Alternative((OKAY, decode.row), state, reports))
        return alternatives

    def _written(self, world, row, cycle, injection):
        """A write or reset: every bank gets ``row`` with equal tags, and an
        armed injection flips bits of one bank's codeword."""
        state = replace(world, row=row, tags=(0, 0), last=cycle, banks=None, corrupted=None)
        if injection is None:
            return state
        bank, positions = injection
        flips = {position for position in positions if 0 <= position < self.width}
        if not flips:
            return state
        error = CORRECTED if len(flips) == 1 else UNCORRECTABLE
        banks = [Bank(row)] * self.bank_count
        banks[bank] = Bank(row, 0, error)
        return replace(state, banks=tuple(banks), corrupted=cycle)

    def observe(self, number, rule_id, outcome):
        """Keeps the worlds in which command ``number`` gave ``outcome``."""
        self._narrow(rule_id % self.rules, f"meter command {number}", lambda notes: notes.pop(number, outcome) == outcome)

    def observe_key(self, open_lane, outcome):
        """Keeps the worlds in which the lane of ``open_lane`` (an Open) had
        ``outcome``; raises ModelError when none does."""
        if open_lane.number not in self.open:
            raise ModelError(f"event {open_lane.number} of the meters is not open")
        rule, positions = self.open[open_lane.number]

        def keeps(notes):
            found = notes.get(open_lane.number)
            if found is None or found[open_lane.position] == outcome:
                if len(positions) == 1:
                    notes.pop(open_lane.number, None)
                return True
            return False

        self._narrow(rule, f"the key of event {open_lane.number}", keeps)
        positions.discard(open_lane.position)
        if not positions:
            del self.open[open_lane.number]
        if outcome != FAIL:
            self.colors[outcome] += 1

    def _narrow(self, rule, what, keeps):
        kept = []
        for world in self.worlds.get(rule, [World()]):
            notes = dict(world.reads)
            if keeps(notes):
                kept.append(replace(world, reads=tuple(notes.items())))
        if not kept:
            raise ModelError(f"no state of meter {rule} allowed by the specification gives what {what} gave")
        self.worlds[rule] = _deduplicate(kept, self.beat_cycle or self.origin)

    def sweep_rewrote(self, rule_id):
        """The sweep was seen to log an uncorrectable bank of this meter and
        rewrite it full; no key on the meter is in flight."""
        rule = rule_id % self.rules
        worlds = []
        for world in self._advance(rule, (self.beat_cycle or self.origin) + REPAIR_LIMIT + 1):
            if world.banks is None or not any(bank.error == UNCORRECTABLE for bank in world.banks):
                raise ModelError(f"meter {rule} holds no uncorrectable bank for the sweep to rewrite")
            worlds.append(replace(world, row=FULL_ROW, tags=(0, 0), banks=None, corrupted=None))
        self.worlds[rule] = _deduplicate(worlds, self.beat_cycle or self.origin)

    # queries

    def rows(self, rule_id, cycle=None):
        """Every row the meter may hold after the updates given so far, with
        the repairs due by ``cycle`` done (all of them by default)."""
        rule = rule_id % self.rules
        if cycle is None:
            cycle = max(self.beat_cycle or self.origin, self.command_cycle or self.origin)
            cycle += REPAIR_LIMIT + 1
        return {world.row for world in self._advance(rule, cycle)}

    def row(self, rule_id, cycle=None):
        rows = self.rows(rule_id, cycle)
        if len(rows) != 1:
            raise ModelError(f"meter {rule_id % self.rules} may hold any of {sorted(rows, key=str)}")
        return rows.pop()

    def taken(self, kind):
        if self.uncertain:
            raise ModelError(f"meter error reports are not predictable: {self.uncertain[0]}")
        return [report for report in self.reports if report.kind == kind and report.taken]

    def _corrupt_rows(self):
        return [
            rule
            for rule, worlds in self.worlds.items()
            if any(world.banks is not None and any(bank.error for bank in world.banks) for world in worlds)
        ]

    def _open(self, rule, cycle, keys, results):
        return (
            f"cycle {cycle}: a read of meter {rule} may decode either of two different rows, "
            "selected by a tag written from an uncorrectable codeword before the repair "
            "landed; the specification does not say which"
        )
