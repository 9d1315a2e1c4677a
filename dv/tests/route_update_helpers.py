import bisect
from dataclasses import dataclass

from skmodel import regs
from skmodel.fields import SIDEBAND_LAYOUT, Result, RouteSelect, unpack
from update_helpers import check_commit_ack

from env.axi_agents import OKAY, SLVERR
from env.clocking import wait_cycles

CODE_MASK = 0xF
COUNT_SHIFT = 16
# every bit of ROUTE_SELECT that holds a field
SELECT_FIELDS = RouteSelect(0xF, 1, 0xF, 1).to_int()
# o_irq follows INT_STATUS within this many cycles of the B that sets it
IRQ_DELAY = 2


def select_word(ipv4_table=None, ipv6_table=None):
    """ROUTE_SELECT value: None leaves a family without a table."""
    return RouteSelect.tables(ipv4_table, ipv6_table).to_int()


@dataclass(frozen=True)
class Sideband:
    """The route fields of a TUSER word and its reserved bits; the meter bits
    are the scoreboard's to check."""

    next_hop: int
    route_id: int
    route_hit: int
    reserved: int

    @classmethod
    def from_int(cls, word):
        values = unpack(SIDEBAND_LAYOUT, word)
        del values["metered"], values["color"]
        return cls(**values)


class RouteLog:
    """Every checked result with its key and both beats, as the scoreboard saw it."""

    def __init__(self, scoreboard):
        self.entries = []
        scoreboard.listeners.append(self.add)

    def add(self, accept, beat, expected, actual):
        self.entries.append((accept.cycle, accept.key, beat.tdata, beat.tuser))

    def between(self, first=0, last=None, profile=None):
        """Entries whose key was accepted in [first, last)."""
        return [
            entry
            for entry in self.entries
            if first <= entry[0]
            and (last is None or entry[0] < last)
            and (profile is None or entry[1].profile == profile)
        ]


class Schedule:
    """Values that take effect at given cycles, for checks written apart from the model."""

    def __init__(self, cycle, value):
        self.cycles = [cycle]
        self.values = [value]

    def add(self, cycle, value):
        assert cycle >= self.cycles[-1], f"change at {cycle} before the one at {self.cycles[-1]}"
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        assert index >= 0, f"cycle {cycle} is before the schedule starts"
        return self.values[index]


def entry_winner(entries, key):
    """Best (Rule, next hop) of a route table for a key by plain search, or None."""
    best = None
    for rule, hop in entries:
        if rule.matches(key) and (best is None or rule.rank < best[0].rank):
            best = (rule, hop)
    return best


def switching(reference, key, point):
    """True when the key's route result differs between the versions on either
    side of a commit point."""
    model = reference.model
    return model.expected_tuser(key, point - 1) != model.expected_tuser(key, point)


async def counts(control):
    """COMMIT_STATUS and the refused-commit counter."""
    status = await control.read(regs.COMMIT_STATUS)
    counter = await control.counter(regs.COUNT_COMMIT_REFUSALS)
    return status, counter


async def commit_route(control, table, ignored=0):
    """A route commit, with ``ignored`` set in the bits that the route form ignores."""
    record = await control.csr.write(regs.COMMIT, regs.COMMIT_ROUTE_WORD(table) | ignored)
    assert record is not None, "route commit was lost to a reset"
    return record


async def expect_taken(control, write):
    """Runs a commit write and checks that it took effect and left the refusal counts."""
    status, counter = await counts(control)
    record = await write()
    check_commit_ack(record)
    if record.resp != OKAY:
        after = await control.read(regs.COMMIT_STATUS)
        raise AssertionError(
            f"commit {record.data:#x} refused with code {after & CODE_MASK}, expected to pass"
        )
    after, counter_after = await counts(control)
    control.env.scoreboard.reference.commit_code(record, after & CODE_MASK)
    assert after & CODE_MASK == regs.COMMIT_OK, f"COMMIT_STATUS {after:#x} after a commit taken"
    assert (after >> COUNT_SHIFT, counter_after) == (
        status >> COUNT_SHIFT,
        counter,
    ), "refusal counts moved on a commit that took effect"
    return record


async def expect_refused(test, write, code, enabled):
    """Runs a commit write that must be refused with ``code``, then checks
    COMMIT_STATUS, the refused-commit counter, INT_STATUS and o_irq, and clears
    the interrupt."""
    control = test.control
    dut = test.dut
    status, counter = await counts(control)
    record = await write()
    check_commit_ack(record)
    assert record.resp == SLVERR, (
        f"commit {record.data:#x} answered {record.resp}, expected SLVERR with code {code}"
    )
    await wait_cycles(dut, IRQ_DELAY)
    irq = int(dut.irq.value)
    after, counter_after = await counts(control)
    control.env.scoreboard.reference.commit_code(record, after & CODE_MASK)
    assert after & CODE_MASK == code, (
        f"commit {record.data:#x} refused with code {after & CODE_MASK}, expected {code}"
    )
    assert (
        after >> COUNT_SHIFT == (status >> COUNT_SHIFT) + 1
    ), f"COMMIT_STATUS count {after >> COUNT_SHIFT} after {status >> COUNT_SHIFT}"
    assert counter_after == counter + 1, f"refused-commit counter {counter_after} after {counter}"
    pending = await control.read(regs.INT_STATUS)
    assert pending & regs.INT_COMMIT_REFUSED, f"INT_STATUS {pending:#x} after a refused commit"
    assert irq == int(bool(enabled)), f"o_irq {irq} with COMMIT_REFUSED enabled {enabled}"
    await control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED)
    assert (
        not await control.read(regs.INT_STATUS) & regs.INT_COMMIT_REFUSED
    ), "COMMIT_REFUSED not cleared"
    await wait_cycles(dut, IRQ_DELAY)
    assert int(dut.irq.value) == 0, "o_irq still high after INT_STATUS was cleared"
    return record


def offsets_seen(entries, points, offsets, keep):
    """For each offset, the commit points that had a kept entry accepted at point + offset."""
    by_cycle = {}
    for entry in entries:
        by_cycle.setdefault(entry[0], []).append(entry)
    seen = {offset: [] for offset in offsets}
    for point in points:
        for offset in offsets:
            if any(keep(entry, point) for entry in by_cycle.get(point + offset, ())):
                seen[offset].append(point)
    return seen


async def check_route_counters(control, entries):
    """Route hit and miss counters against the logged results, which the
    scoreboard has checked."""
    hits = misses = 0
    for _, _, tdata, tuser in entries:
        result = Result.from_int(tdata)
        if Sideband.from_int(tuser).route_hit:
            hits += 1
        elif not (result.err_uncorrectable or result.err_bad_key):
            misses += 1
    counted = (
        await control.counter(regs.COUNT_ROUTE_HITS),
        await control.counter(regs.COUNT_ROUTE_MISSES),
    )
    assert counted == (hits, misses), (
        f"route hit and miss counters {counted}, expected {(hits, misses)}"
    )
    return hits, misses
