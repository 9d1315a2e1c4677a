import pyuvm
from meter_helpers import (
    GREEN,
    MEMORY_ID_METER,
    METER_MODULUS,
    OP_READ,
    OP_WRITE,
    RED,
    SLOTS,
    TAG_BIT,
    YELLOW,
    MeterTest,
    Plan,
    Profile,
    host_rules,
    meter_command,
    next_admitting,
    rate,
    read_log,
    settle,
    start_plan,
    until_cycle,
)
from skmodel import regs
from skmodel.meter import MeterRow

from env import coverage
from env.clocking import cycle_now

METER_CLASS = 1
FILLER_CLASS = 2
# a few frames drain the buckets of a full row, so the keys after a failure
# take every color and each one shows the row that the one before it left
PROFILES = {
    METER_CLASS: Profile(rate(2), rate(1), 2000, 1000),
    FILLER_CLASS: Profile(rate(30), rate(15), 9000, 4000),
}
BANKS = 4
PATTERNS = {"data": (6, 51), "tag": (TAG_BIT, 20)}
DISTANCES = range(1, 13)
# lanes of the first beat on the rule after the failing key
FOLLOWING = ((True, True), (True, False), (False, True))
FRAME = 600
# later beats on the rule, as (offset from the first follower, lanes, frame)
LATER = (
    (1, (True, False), FRAME),
    (3, (False, True), FRAME),
    (6, (True, True), FRAME),
    (10, (False, True), FRAME),
    (16, (True, False), FRAME),
    (40, (True, True), 64),
    (52, (False, True), 64),
    (64, (True, False), 64),
)
LEAD = 16
FILL_BEFORE = 8
SETTLE = 40


@pyuvm.test()
class MeterBanks(MeterTest):
    """Double-bit errors in each of the four meter banks of a two-lane build, in
    the data bits and with the tag bit, each written into one bank by a meter write
    command while the other three banks take the row cleanly. The first key on the
    rule comes in the lane that reads the bad bank, alone in its beat, and fails.
    Keys on other rules fill every admitted cycle around it, so the repair waits
    for the next cycle without a key, which lies 1 to 7 cycles later. The first
    beat on the rule after the failing key comes 1 to 12 cycles after it, with
    keys in both lanes, in lane 0 only or in lane 1 only, once for each distance
    and lane pattern, so it takes the failing key's row by forwarding, the
    repair's row while the repair waits, or the repaired banks. More beats on the
    rule follow in both lanes. The buckets are small, so these keys are green,
    yellow and red, and each color shows the row the previous update left.
    Exactly one result fails each time, one UE_LOG entry names the bank, the
    reader lane and the row, and every color and the row read back at the end
    are checked against the model. The sweep is off, so the repair alone mends
    the banks, and no later key fails."""

    async def body(self):
        assert self.lanes == 2, "the test is set for two lanes"
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (METER_CLASS, FILLER_CLASS, 0))
        self.targets = [rule.rule_id for rule, action in pairs if action.rate_class == METER_CLASS]
        self.others = [rule.rule_id for rule, action in pairs if action.rate_class == FILLER_CLASS]
        await self.start_meters(pairs, PROFILES, sweep=False)
        control = self.control
        await control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)
        errors = [(bank, bits) for bank in range(BANKS) for bits in PATTERNS]
        cases = [(distance, pattern) for distance in DISTANCES for pattern in range(len(FOLLOWING))]
        seen = set()
        waits = set()
        for index, (distance, pattern) in enumerate(cases):
            bank, bits = errors[index % len(errors)]
            wait = self.repair_wait(distance, pattern)
            await self.event(self.targets[index % len(self.targets)], bank, bits, distance, pattern, wait)
            seen.add((distance, pattern))
            waits.add("window" if distance <= 5 else "waiting" if distance < wait else "landed")
        await self.finish_meters()
        assert seen == set(cases), f"cases not run: {sorted(set(cases) - seen)}"
        assert waits == {"window", "waiting", "landed"}, f"the first followers only came {sorted(waits)}"
        coverage.require_bins(
            "sk.meter.bank_error",
            [f"bank{bank}.{bits}" for bank in range(BANKS) for bits in PATTERNS],
            self.coverage_start,
        )

    @staticmethod
    def repair_wait(distance, pattern):
        """Cycles from the failing key to the next cycle without a key (1 to 7),
        varied over the cases and never the first follower's own cycle."""
        wait = (distance + 3 * pattern) % 7 + 1
        if wait % SLOTS == distance % SLOTS:
            wait = wait % 7 + 1
        return wait

    def beat_lanes(self, rule_id, present, frame):
        return [self.maker.key(rule_id, frame) if flag else None for flag in present]

    def filler(self):
        return [self.maker.key(self.rng.choice(self.others), self.rng.randint(64, 1518)) for _ in range(2)]

    async def event(self, rule_id, bank, bits, distance, pattern, wait):
        control = self.control
        reader = bank % 2
        name = f"bank {bank} ({bits}), follower at {distance} in lanes {FOLLOWING[pattern]}, repair after {wait}"
        await read_log(control)
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        peak, commit = await control.meter_clock(METER_CLASS)
        row = MeterRow(METER_CLASS, (peak + 2000) % METER_MODULUS, (commit + 800) % METER_MODULUS)
        await control.inject(MEMORY_ID_METER + bank, *PATTERNS[bits])
        await meter_command(control, OP_WRITE, rule_id, row)
        assert not await control.read(regs.INJECT) >> 31, "meter injection still armed after the write"

        # the failing key, with the next cycle without a key ``wait`` cycles on
        failing = cycle_now() + LEAD
        while (self.phase - failing) % SLOTS != wait:
            failing += 1
        first = [False, False]
        first[reader] = True
        placed = {failing: self.beat_lanes(rule_id, first, 900)}
        follower = failing + distance
        placed[follower] = self.beat_lanes(rule_id, FOLLOWING[pattern], FRAME)
        for offset, lanes, frame in LATER:
            cycle = next_admitting(follower + offset, self.phase)
            while cycle in placed:
                cycle = next_admitting(cycle + 1, self.phase)
            placed[cycle] = self.beat_lanes(rule_id, lanes, frame)
        last = max(placed)
        busy = (failing - FILL_BEFORE, follower + LATER[4][0] + 1)
        plan = Plan(lambda cycle: self.filler() if busy[0] <= cycle <= busy[1] else None)
        for cycle, lanes in placed.items():
            plan.place(cycle, lanes)
        keys = {key for lanes in placed.values() for key in lanes if key is not None}
        failed = self.env.scoreboard.kinds["uncorrectable"]
        start_entries = len(self.log.entries)
        task = start_plan(self, plan)
        await until_cycle(self.dut, last + 1)
        plan.running = False
        await task
        await settle(self, SETTLE)

        failed = self.env.scoreboard.kinds["uncorrectable"] - failed
        assert failed == 1, f"{name}: {failed} results failed, expected one"
        entries = await read_log(control)
        wanted = [(1, 0, reader, MEMORY_ID_METER + bank, rule_id)]
        assert entries == wanted, f"{name}: UE_LOG held {entries}, expected {wanted}"
        results = [entry for entry in self.log.entries[start_entries:] if entry.key in keys]
        assert len(results) == len(keys), f"{name}: {len(results)} results for {len(keys)} keys"
        failing_entries = [entry for entry in results if entry.expected["err_uncorrectable"]]
        assert failing_entries and failing_entries[0].lane == reader and failing_entries[0] is results[0], (
            f"{name}: the model fails {[(entry.cycle, entry.lane) for entry in failing_entries]}, "
            f"not the first key in lane {reader}"
        )
        assert results[0].cycle == failing and results[1].cycle == follower, (
            f"{name}: keys accepted in cycles {results[0].cycle} and {results[1].cycle}, "
            f"planned for {failing} and {follower}"
        )
        colors = {entry.color for entry in results[1:] if entry.metered}
        assert colors == {GREEN, YELLOW, RED}, f"{name}: the keys after the failing one took only {sorted(colors)}"
        for entry in results[1:]:
            gap = entry.cycle - failing
            if 1 <= gap <= 6:
                coverage.sample_meter_after_uncorrectable(gap)
        coverage.sample_meter_bank_error(bank, bits)
        await meter_command(control, OP_READ, rule_id)
