import pyuvm
from meter_helpers import (
    HALF_MODULUS,
    METER_MODULUS,
    OP_NAMES,
    OP_READ,
    OP_RESET,
    OP_WRITE,
    REBASE_LAG,
    MeterTest,
    Plan,
    Profile,
    host_rules,
    meter_command,
    rate,
    settle,
    start_plan,
    with_classes,
)
from skmodel import regs
from skmodel.meter import MeterRow

from env import coverage
from env.clocking import cycle_now, wait_cycles

HOT_CLASS = 2
STILL_CLASS = 6
MOVING_CLASS = 7
FOREIGN_CLASS = 9
PROFILES = {
    1: Profile(rate(30), rate(10), 6000, 3000),
    HOT_CLASS: Profile(rate(120), rate(60), 6000, 3000),
    STILL_CLASS: Profile(0, 0, 3000, 1500),
    MOVING_CLASS: Profile(rate(3), rate(3), 3000, 1500),
    FOREIGN_CLASS: Profile(rate(8), rate(4), 2000, 1000),
}
HOT_SHARE = 0.8
HOLE_SHARE = 0.12
HOT_FRAMES = (64, 512)
OFFSETS = (-42, -41, -39, -38)
COMMANDS = 90
COMMAND_GAP = (0, 24)
PASS_LIMIT = 30_000
LAGS = 6


@pyuvm.test()
class MeterCommands(MeterTest):
    """Meter read, write and reset commands on a rule that takes most keys at full
    load, until keys on it have been accepted 42, 41, 39 and 38 cycles before the
    B of each kind of command. The block orders a command after the keys accepted
    up to b - 41 and before those from b - 39, and the model checks every color
    and every row read. The sweep runs throughout.

    Then rows written by commands with finish values behind their class's clocks:
    by 2^30 + 1, by exactly 2^30, by just under half the modulus in one bucket
    only, by half the modulus, and on a running clock. After two sweep passes a
    read shows each row rewritten full exactly when it lagged either clock by
    more than 2^30 and less than 2^31, and keys on the rows are colored as the
    model says."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (1, 0))
        self.hot = pairs[0][0].rule_id
        self.lagging = [rule.rule_id for rule, _ in pairs[1 : 1 + LAGS]]
        classes = {self.hot: HOT_CLASS}
        classes.update({rule_id: STILL_CLASS for rule_id in self.lagging[:-1]})
        classes[self.lagging[-1]] = MOVING_CLASS
        pairs = with_classes(pairs, classes)
        await self.start_meters(pairs, PROFILES)
        self.others = [rule.rule_id for rule, _ in pairs[1 + LAGS :]]
        await self.commands()
        await self.rebase()
        await self.finish_meters()

    def filler(self, cycle):
        roll = self.rng.random()
        if roll < HOLE_SHARE:
            return None
        if roll < HOLE_SHARE + HOT_SHARE:
            return [self.maker.key(self.hot, self.rng.randint(*HOT_FRAMES))]
        return [self.maker.key(self.rng.choice(self.others), self.rng.randint(64, 1518))]

    async def commands(self):
        control = self.control
        plan = Plan(self.filler)
        task = start_plan(self, plan)
        issued = []
        wanted = {(OP_NAMES[op], offset) for op in range(3) for offset in OFFSETS}
        for index in range(COMMANDS):
            op = index % 3
            await wait_cycles(self.dut, self.rng.randint(*COMMAND_GAP))
            row = None
            if op == OP_WRITE:
                row = await self.random_row()
            b_cycle, _ = await meter_command(control, op, self.hot, row)
            issued.append((op, b_cycle))
            if index % 15 == 14:
                await wait_cycles(self.dut, 60)
                if not wanted - self.offsets_seen(issued):
                    break
        plan.running = False
        await task
        await settle(self, 16)
        seen = self.offsets_seen(issued)
        for op, offset in sorted(seen):
            coverage.sample_meter_command_offset(op, offset)
        missing = wanted - seen
        assert not missing, f"no key on the rule at these command offsets: {sorted(missing)}"
        self.logger.info(f"{len(issued)} commands issued")

    async def random_row(self):
        """A row of the hot rule's class, or now and then of another class, close to
        the clocks of its class, so the sweep never rewrites it."""
        rng = self.rng
        rate_class = FOREIGN_CLASS if rng.random() < 0.25 else HOT_CLASS
        peak, commit = await self.control.meter_clock(rate_class)
        return MeterRow(
            rate_class,
            (peak + rng.randint(-20_000, 6000)) % METER_MODULUS,
            (commit + rng.randint(-20_000, 3000)) % METER_MODULUS,
        )

    def offsets_seen(self, issued):
        cycles = {entry.cycle for entry in self.log.metered(rule_id=self.hot)}
        return {
            (OP_NAMES[op], offset)
            for op, b_cycle in issued
            for offset in OFFSETS
            if b_cycle + offset in cycles
        }

    async def rebase(self):
        control = self.control
        still = self.lagging[:-1]
        cases = [
            (REBASE_LAG + 1, REBASE_LAG + 1, True),
            (REBASE_LAG, REBASE_LAG, False),
            (HALF_MODULUS - 1, 0, True),
            (100, REBASE_LAG + (1 << 20), True),
            (HALF_MODULUS, HALF_MODULUS, False),
        ]
        rows = {}
        for rule_id, (peak_lag, commit_lag, rewritten) in zip(still, cases):
            rows[rule_id] = (
                MeterRow(STILL_CLASS, (-peak_lag) % METER_MODULUS, (-commit_lag) % METER_MODULUS),
                rewritten,
            )
        moving = self.lagging[-1]
        peak, commit = await control.meter_clock(MOVING_CLASS)
        lag = REBASE_LAG + 50_000
        rows[moving] = (
            MeterRow(MOVING_CLASS, (peak - lag) % METER_MODULUS, (commit - lag) % METER_MODULUS),
            True,
        )
        passes = await control.read(regs.METER_SWEEP)
        for rule_id, (row, _) in rows.items():
            await meter_command(control, OP_WRITE, rule_id, row)
        start = cycle_now()
        while (await control.read(regs.METER_SWEEP) - passes) % (1 << 32) < 2:
            assert cycle_now() - start < PASS_LIMIT, "the sweep did not complete two passes"
            await wait_cycles(self.dut, 64)
        for rule_id, (row, rewritten) in rows.items():
            _, read = await meter_command(control, OP_READ, rule_id)
            wanted = MeterRow(0, 0, 0) if rewritten else row
            assert read == wanted, (
                f"rule {rule_id} written as {row} reads {read} after two sweep passes, "
                f"expected {wanted}"
            )
        keys = [self.maker.key(rule_id, 1000) for rule_id in rows]
        await self.send_keys([(key, key.to_int()) for key in keys])
        await settle(self, 16)
        for rule_id in rows:
            await meter_command(control, OP_RESET, rule_id)
