import pyuvm
from meter_helpers import (
    MEMORY_ID_METER,
    METER_MODULUS,
    OP_READ,
    OP_WRITE,
    TAG_BIT,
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

METER_CLASS = 1
# Where the repair falls among the keys right after the failing one, and so which
# of their updates it overwrites, is left open, so the buckets are far larger
# than the frames and every metered key is green in every placement.
PROFILES = {METER_CLASS: Profile(rate(4), rate(2), 60_000, 30_000), 2: Profile(rate(30), rate(15), 9000, 4000)}
BANKS = 4
PATTERNS = {"data": (6, 51), "tag": (TAG_BIT, 20)}
DISTANCES = range(1, 9)
# lane patterns of the beats that follow the failing key, in turn
FOLLOWING = ((True, True), (True, False), (False, True))
CHECKS = ((True, True), (True, False), (False, True), (True, True))
SETTLE = 40


@pyuvm.test()
class MeterBanks(MeterTest):
    """Double-bit errors in each of the four meter banks of a two-lane build, in
    the data bits and with the tag bit, each written into one bank by a meter write
    command while the other three banks take the row cleanly. The first key on the
    rule comes in the lane that reads the bad bank, alone in its beat, and fails.
    Beats follow at every distance from 1 to 8 cycles with keys in both lanes, in
    lane 0 only and in lane 1 only, and more beats after the repair has had time
    to land. Exactly one result fails and one UE_LOG entry names the bank, the
    reader lane and the row, and every color is checked against the model. The
    sweep is off, so the repair alone mends the banks, and later keys in the
    reader lane must not fail again."""

    async def body(self):
        assert self.lanes == 2, "the test is set for two lanes"
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (METER_CLASS, 2, 0))
        self.targets = [rule.rule_id for rule, action in pairs if action.rate_class == METER_CLASS]
        await self.start_meters(pairs, PROFILES, sweep=False)
        control = self.control
        await control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)
        index = 0
        for bank in range(BANKS):
            for bits, positions in PATTERNS.items():
                await self.event(self.targets[index], bank, bits, positions)
                index += 1
        await self.finish_meters()
        coverage.require_bins(
            "sk.meter.bank_error",
            [f"bank{bank}.{bits}" for bank in range(BANKS) for bits in PATTERNS],
            self.coverage_start,
        )

    def beat(self, rule_id, lanes, frame):
        return [self.maker.key(rule_id, frame) if present else None for present in lanes]

    async def event(self, rule_id, bank, bits, positions):
        control = self.control
        reader = bank % 2
        await read_log(control)
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        peak, commit = await control.meter_clock(METER_CLASS)
        row = MeterRow(METER_CLASS, (peak + 2000) % METER_MODULUS, (commit + 800) % METER_MODULUS)
        await control.inject(MEMORY_ID_METER + bank, *positions)
        await meter_command(control, OP_WRITE, rule_id, row)
        assert not await control.read(regs.INJECT) >> 31, "meter injection still armed after the write"

        first = [False, False]
        first[reader] = True
        placements = {0: self.beat(rule_id, first, 900)}
        for distance in DISTANCES:
            pattern = FOLLOWING[(distance + bank) % len(FOLLOWING)]
            placements[distance] = self.beat(rule_id, pattern, 64 + 16 * distance)
        for index, pattern in enumerate(CHECKS):
            placements[40 + 12 * index] = self.beat(rule_id, pattern, 200)
        failed = self.env.scoreboard.kinds["uncorrectable"]
        start_entries = len(self.log.entries)
        await place_keys(self, placements)
        await settle(self, SETTLE)

        failed = self.env.scoreboard.kinds["uncorrectable"] - failed
        assert failed == 1, f"bank {bank} ({bits}): {failed} results failed, expected one"
        entries = await read_log(control)
        wanted = [(1, 0, reader, MEMORY_ID_METER + bank, rule_id)]
        assert entries == wanted, f"bank {bank} ({bits}): UE_LOG held {entries}, expected {wanted}"
        results = self.log.entries[start_entries:]
        failing = [entry for entry in results if entry.expected["err_uncorrectable"]]
        assert failing and failing[0].lane == reader and failing[0] is results[0], (
            f"bank {bank}: the model fails {[(entry.cycle, entry.lane) for entry in failing]}, "
            f"not the first key in lane {reader}"
        )
        for entry in results[1:]:
            distance = entry.cycle - results[0].cycle
            if 1 <= distance <= 6:
                coverage.sample_meter_after_uncorrectable(distance)
        coverage.sample_meter_bank_error(bank, bits)
        await meter_command(control, OP_READ, rule_id)
