import pyuvm
from meter_helpers import (
    MEMORY_ID_METER,
    METER_MODULUS,
    OP_READ,
    OP_WRITE,
    MeterTest,
    Profile,
    host_rules,
    meter_command,
    place_keys,
    rate,
    read_log,
    settle,
)
from skmodel import regs
from skmodel.meter import MeterRow

from env import coverage
from env.axi_agents import SLVERR
from env.clocking import cycle_now, wait_cycles

METER_CLASS = 1
PROFILES = {METER_CLASS: Profile(rate(2), rate(1), 3000, 1500), 2: Profile(rate(30), rate(15), 9000, 4000)}
SINGLE = 9
DOUBLE = (6, 51)
FOLLOWERS = range(1, 7)
FRAMES = (700, 900, 1100, 400, 1300, 600, 800)
SETTLE = 40
SWEEP_LIMIT = 40_000


@pyuvm.test()
class MeterEcc(MeterTest):
    """Errors in the meter memory with one lane and the sweep off, so every row is
    exactly as the commands and keys left it. A single-bit error in a rule's row is
    corrected on the first key's read, counted once and named in CORR_LAST, and
    the key's write-back repairs it. A double-bit error is met by a metered key
    followed by a second key on the rule 1 to 6 cycles later, and then by keys at
    every one of those distances at once: each time exactly one result fails, with
    one UE_LOG entry, and the keys after it are colored on a full row. A read
    command of a row with a double-bit error answers SLVERR with the full row and
    logs the row as found by the scrubber. Last, with the sweep on, a double-bit
    error and a single-bit error in rows that no key reads are found by the sweep,
    and keys on the first are then colored on a full row."""

    async def body(self):
        assert self.lanes == 1, "the test is set for one lane"
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (METER_CLASS, 2, 0))
        self.targets = [rule.rule_id for rule, action in pairs if action.rate_class == METER_CLASS][:12]
        await self.start_meters(pairs, PROFILES, sweep=False)
        await self.control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)
        await self.single_bit(self.targets[0])
        for index, distance in enumerate(FOLLOWERS):
            await self.double_bit(self.targets[1 + index], {0: FRAMES[0], distance: FRAMES[distance]})
        await self.double_bit(self.targets[7], {offset: FRAMES[offset] for offset in (0,) + tuple(FOLLOWERS)})
        await self.read_command(self.targets[8])
        await self.sweep_found(self.targets[9], self.targets[10])
        await self.finish_meters()
        coverage.require_bins(
            "sk.meter.after_uncorrectable", [f"d{distance}" for distance in FOLLOWERS], self.coverage_start
        )
        coverage.require_bins(
            "sk.meter.error",
            ["key_corrected", "key_uncorrectable", "sweep_corrected", "sweep_uncorrectable", "command_uncorrectable"],
            self.coverage_start,
        )

    async def corrupt(self, rule_id, positions):
        """Writes a row of the rule's class with a debt, flipping ``positions`` of the
        stored row as it is written."""
        peak, commit = await self.control.meter_clock(METER_CLASS)
        row = MeterRow(METER_CLASS, (peak + 1200) % METER_MODULUS, (commit + 300) % METER_MODULUS)
        await self.control.inject(MEMORY_ID_METER, *positions)
        await meter_command(self.control, OP_WRITE, rule_id, row)
        armed = await self.control.read(regs.INJECT)
        assert not armed >> 31, "the meter injection is still armed after the write command"
        return row

    async def single_bit(self, rule_id):
        control = self.control
        await self.corrupt(rule_id, (SINGLE,))
        corrected = await control.counter(regs.COUNT_CORRECTED)
        await place_keys(self, {0: [self.maker.key(rule_id, 500)], 2: [self.maker.key(rule_id, 500)],
                                30: [self.maker.key(rule_id, 500)], 60: [self.maker.key(rule_id, 500)]})
        await settle(self, SETTLE)
        counted = await control.counter(regs.COUNT_CORRECTED) - corrected
        assert counted == 1, f"a single-bit meter error counted {counted} times"
        last = await control.read(regs.CORR_LAST)
        assert (last >> 31, last >> 16 & 0x7F, last & 0xFFFF) == (1, MEMORY_ID_METER, rule_id), (
            f"CORR_LAST {last:#x} after a corrected meter read of rule {rule_id}"
        )
        assert not await read_log(control), "a single-bit meter error was logged as uncorrectable"
        coverage.sample_meter_error("key_corrected")

    async def double_bit(self, rule_id, frames):
        """A double-bit error met by keys at the given offsets in cycles."""
        control = self.control
        await read_log(control)
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        await self.corrupt(rule_id, DOUBLE)
        failed = self.env.scoreboard.kinds["uncorrectable"]
        start_entries = len(self.log.entries)
        placements = {offset: [self.maker.key(rule_id, frame)] for offset, frame in frames.items()}
        placements[max(frames) + 40] = [self.maker.key(rule_id, 1400)]
        await place_keys(self, placements)
        await settle(self, SETTLE)
        failed = self.env.scoreboard.kinds["uncorrectable"] - failed
        assert failed == 1, f"{failed} results failed on one double-bit error in rule {rule_id}'s row"
        entries = await read_log(control)
        assert entries == [(1, 0, 0, MEMORY_ID_METER, rule_id)], (
            f"UE_LOG held {entries} after the double-bit error in rule {rule_id}'s row"
        )
        assert await control.read(regs.INT_STATUS) & regs.INT_UNCORRECTABLE
        assert self.dut.irq.value == 1, "interrupt low with UNCORRECTABLE set and enabled"
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        coverage.sample_meter_error("key_uncorrectable")

        # the first key fails, the later ones take the full row
        placed = {lanes[0] for lanes in placements.values()}
        results = [entry for entry in self.log.entries[start_entries:] if entry.key in placed]
        assert len(results) == len(placed), f"{len(results)} results for {len(placed)} keys"
        first = results[0]
        assert first.expected["err_uncorrectable"], "the model does not fail the first key"
        for entry in results[1:]:
            assert entry.metered, f"key accepted in cycle {entry.cycle} after the failed one is not metered"
            distance = entry.cycle - first.cycle
            if 1 <= distance <= 6:
                coverage.sample_meter_after_uncorrectable(distance)

    async def read_command(self, rule_id):
        control = self.control
        await read_log(control)
        await self.corrupt(rule_id, DOUBLE)
        _, row = await meter_command(control, OP_READ, rule_id, expect=SLVERR)
        assert row == MeterRow(0, 0, 0), f"read of an uncorrectable row returned {row}"
        entries = await read_log(control)
        assert entries == [(1, 1, 0, MEMORY_ID_METER, rule_id)], f"UE_LOG held {entries} after the read"
        _, row = await meter_command(control, OP_READ, rule_id)
        assert row == MeterRow(0, 0, 0), f"row read uncorrectable reads {row} afterwards"
        coverage.sample_meter_error("command_uncorrectable")

    async def sweep_found(self, double_rule, single_rule):
        control = self.control
        await read_log(control)
        await self.corrupt(double_rule, DOUBLE)
        await self.corrupt(single_rule, (SINGLE + 20,))
        corrected = await control.counter(regs.COUNT_CORRECTED)
        await control.meter_sweep(True)
        start = cycle_now()
        logged = []
        while True:
            logged += await read_log(control)
            last = await control.read(regs.CORR_LAST)
            named = (last >> 31, last >> 16 & 0x7F, last & 0xFFFF) == (1, MEMORY_ID_METER, single_rule)
            if logged and named:
                break
            assert cycle_now() - start < SWEEP_LIMIT, (
                f"the sweep did not report both rows: UE_LOG {logged}, CORR_LAST {last:#x}"
            )
            await wait_cycles(self.dut, 64)
        await control.meter_sweep(False)
        assert logged == [(1, 1, 0, MEMORY_ID_METER, double_rule)], f"UE_LOG held {logged} from the sweep"
        assert await control.counter(regs.COUNT_CORRECTED) - corrected == 1
        coverage.sample_meter_error("sweep_uncorrectable")
        coverage.sample_meter_error("sweep_corrected")

        # the model cannot know when the sweep came, so a read settles it first
        for rule_id in (double_rule, single_rule):
            _, row = await meter_command(control, OP_READ, rule_id)
            if rule_id == double_rule:
                assert row == MeterRow(0, 0, 0), f"row {rule_id} reads {row} after the sweep logged it"
        failed = self.env.scoreboard.kinds["uncorrectable"]
        await place_keys(self, {0: [self.maker.key(double_rule, 1400)], 20: [self.maker.key(double_rule, 1400)]})
        await settle(self, SETTLE)
        assert self.env.scoreboard.kinds["uncorrectable"] == failed, "a key failed on a row the sweep rewrote"
