import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_QUEUE, SpillEntry
from skmodel.refmodel import LATENCY
from update_helpers import (
    COMMIT_GAP,
    DRAIN_FIRST,
    DRAIN_LAST,
    RELEASE_SLACK,
    Pool,
    check_commit_ack,
    check_every_latency,
    marked_action,
    spill_state,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

FIRST = 1
SECOND = 2
RULE_SET = "ipc-small-221"
# the last entry is searched last, so a key still in flight reads it longest
LAST_ENTRY = -1
RETRY_LOADS = 24
RANDOM_ROUNDS = 48
RANDOM_ENTRIES = 12


class Entries:
    """Spill entry states as the specification gives them, kept apart from the model."""

    def __init__(self, size):
        self.owner = [None] * size
        self.shadow = [0] * size
        self.active = [0] * size
        self.retired = [None] * size

    def load_outcomes(self, entry, record):
        """Responses the specification allows for a load executed between the
        record's address handshake and its B."""
        if self.active[entry]:
            return {SLVERR}
        retired = self.retired[entry]
        if retired is None or record.aw_cycle > retired + DRAIN_LAST + RELEASE_SLACK:
            return {OKAY}
        if record.b_cycle < retired + DRAIN_FIRST:
            return {SLVERR}
        return {OKAY, SLVERR}

    def loaded(self, entry, owner):
        self.owner[entry] = owner
        self.shadow[entry] = 1
        self.retired[entry] = None

    def commit(self, profile, point):
        for entry, owner in enumerate(self.owner):
            if owner != profile:
                continue
            if self.active[entry] and not self.shadow[entry]:
                self.retired[entry] = point
            self.active[entry] = self.shadow[entry]

    def surely_drained(self, entry, cycle):
        retired = self.retired[entry]
        return retired is None or cycle > retired + DRAIN_LAST + RELEASE_SLACK


@pyuvm.test()
class SpillOwnership(SkBaseTest):
    """Two profiles share the spill bank with interleaved loads, disarms and commits;
    a commit acts only on its own profile's entries and loads of ACTIVE or DRAINING
    entries are refused."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        size = self.parameters["SPILL"]
        self.entries = Entries(size)
        self.last = size + LAST_ENTRY if LAST_ENTRY < 0 else LAST_ENTRY
        self.candidates = [
            rule
            for rule, _ in rulegen.generate(
                RULE_SET, id_space=self.parameters["RULES"], catch_all=False
            )
        ]
        self.next_id = 0
        keys = rulegen.random_keys(40, f"{self.seed}/random1", FIRST)
        keys += rulegen.random_keys(40, f"{self.seed}/random2", SECOND)
        self.pool = Pool(self.rng, keys)
        traffic = self.start_traffic(self.pool.draw, chunk=8)

        await self.directed()
        await self.random_rounds()

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert self.env.scoreboard.kinds["spill_hit"], "no key hit a spill entry"

    def patch(self, index):
        rule = self.candidates[index % len(self.candidates)]
        self.next_id += 1
        rule = rule.replace(priority=self.rng.randrange(8), rule_id=self.next_id)
        for profile in (FIRST, SECOND):
            self.pool.keys += rulegen.hit_keys(
                [rule], 40, f"{self.seed}/{self.next_id}/{profile}", profile
            )
        return SpillEntry(rule, marked_action(VERDICT_QUEUE, self.next_id, queue=self.next_id % 64))

    async def stage(self, patch):
        for index, word in enumerate(patch.stage_words()):
            await self.control.write(regs.SPILL_STAGE(index), word)

    async def load(self, entry, owner, patch, expect):
        await self.stage(patch)
        record = await self.control.write(regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(entry, owner), None)
        assert (
            record.resp == expect
        ), f"load of entry {entry} for profile {owner} answered {record.resp}"
        if record.resp == OKAY:
            self.entries.loaded(entry, owner)
        return record

    async def commit(self, profile):
        record = await self.control.commit_ok(profile, 0, spill=True)
        check_commit_ack(record)
        self.entries.commit(profile, record.b_cycle)
        return record

    async def expect_state(self, entry):
        entries = self.entries
        start = cycle_now()
        shadow, active, draining, owner = await spill_state(self.control, entry)
        wanted = (entries.shadow[entry], entries.active[entry], entries.owner[entry] or 0)
        assert (
            shadow,
            active,
            owner,
        ) == wanted, f"entry {entry}: (shadow, active, owner) ({shadow}, {active}, {owner}), expected {wanted}"
        if entries.surely_drained(entry, start):
            assert (
                not draining
            ), f"entry {entry} reads draining in cycle {start}, retired {entries.retired[entry]}"

    async def directed(self):
        entries = self.entries
        first_entry, second_entry, last = 5, 40 % self.parameters["SPILL"], self.last

        # a commit of one profile leaves the other profile's loaded entry alone
        await self.load(first_entry, FIRST, self.patch(0), OKAY)
        await self.load(second_entry, SECOND, self.patch(1), OKAY)
        await self.commit(FIRST)
        await self.expect_state(first_entry)
        await self.expect_state(second_entry)

        # ACTIVE entries are refused, a FREE entry with its shadow bit set may be reloaded
        await self.load(first_entry, FIRST, self.patch(2), SLVERR)
        await self.load(first_entry, SECOND, self.patch(3), SLVERR)
        await self.load(second_entry, SECOND, self.patch(4), OKAY)
        await self.commit(SECOND)
        await self.load(second_entry, FIRST, self.patch(5), SLVERR)

        # a disarm takes effect only with a commit of the owner
        await self.control.disarm_spill(first_entry)
        entries.shadow[first_entry] = 0
        await self.commit(SECOND)
        await self.expect_state(first_entry)
        assert entries.active[
            first_entry
        ], "entry of the first profile lost by the other profile's commit"
        await wait_cycles(self.dut, 2 * LATENCY)

        # the entry retired by a commit is refused until it has drained
        await self.load(last, FIRST, self.patch(6), OKAY)
        await self.commit(FIRST)
        await wait_cycles(self.dut, 2 * LATENCY)
        await self.control.disarm_spill(last)
        entries.shadow[last] = 0
        await self.stage(self.patch(7))
        writes = [(regs.COMMIT, regs.COMMIT_WORD(FIRST, 0, 1))]
        writes += [(regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(last, SECOND))] * RETRY_LOADS
        records = await self.control.burst_writes(writes)
        commit = records[0]
        assert commit.resp == OKAY, f"commit answered {commit.resp}"
        check_commit_ack(commit)
        entries.commit(FIRST, commit.b_cycle)
        point = commit.b_cycle
        loads = records[1:]
        while loads[-1].resp != OKAY:
            assert (
                loads[-1].aw_cycle <= point + DRAIN_LAST + RELEASE_SLACK
            ), f"entry {last} refused {loads[-1].aw_cycle - point} cycles after the commit point"
            loads.append(
                await self.control.write(regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(last, SECOND), None)
            )
        responses = [record.resp for record in loads]
        accepted = responses.index(OKAY)
        self.logger.info(
            f"loads of the retired entry answered from T{loads[0].b_cycle - point:+d}: "
            f"{accepted} refused, first accepted at T{loads[accepted].b_cycle - point:+d}"
        )
        for record in loads:
            assert record.b_cycle >= point + COMMIT_GAP, "load executed too soon after the commit"
            allowed = entries.load_outcomes(last, record)
            assert (
                record.resp in allowed
            ), f"load at T{record.b_cycle - point:+d} answered {record.resp}, allowed {allowed}"
            if record.resp == OKAY:
                entries.loaded(last, SECOND)
        # a key accepted just before T still searches the last entry after the load's B
        in_flight = [
            accept for accept in self.env.scoreboard.accepted if point - 8 <= accept.cycle < point
        ]
        assert in_flight, "no key was in flight across the commit point"
        assert accepted, (
            f"the first load behind the commit (B at T{loads[0].b_cycle - point:+d}) was taken "
            f"although keys accepted before T were still in flight"
        )
        assert responses[accepted:] == [OKAY] * (
            len(responses) - accepted
        ), f"loads refused again after one was taken: {responses}"
        await self.commit(SECOND)
        await self.expect_state(last)

    async def random_rounds(self):
        entries = self.entries
        for index in range(RANDOM_ROUNDS):
            entry = self.rng.randrange(RANDOM_ENTRIES)
            owner = self.rng.choice((FIRST, SECOND))
            patch = self.patch(100 + index)
            await self.stage(patch)
            record = await self.control.write(
                regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(entry, owner), None
            )
            allowed = entries.load_outcomes(entry, record)
            assert record.resp in allowed, (
                f"round {index}: load of entry {entry} for profile {owner} answered {record.resp}, "
                f"allowed {allowed}"
            )
            if record.resp == OKAY:
                entries.loaded(entry, owner)
            if self.rng.random() < 0.4:
                victim = self.rng.randrange(RANDOM_ENTRIES)
                await self.control.disarm_spill(victim)
                entries.shadow[victim] = 0
            await self.commit(self.rng.choice((FIRST, SECOND)))
            await wait_cycles(self.dut, self.rng.choice((0, 4, 20, LATENCY + 4)))
            await self.expect_state(self.rng.randrange(RANDOM_ENTRIES))
