import pyuvm
from meter_helpers import (
    COMMAND_HOLE,
    GREEN,
    METER_MODULUS,
    OP_READ,
    OP_RESET,
    OP_WRITE,
    RED,
    REBASE_LAG,
    SLOTS,
    CommandAim,
    MeterTest,
    Plan,
    Profile,
    SweepWatch,
    command_record,
    holes_between,
    host_rules,
    meter_command,
    next_admitting,
    next_slot_seven,
    rate,
    settle,
    start_plan,
    until_cycle,
    with_classes,
)
from skmodel.meter import MeterRow

from env import coverage
from env.clocking import cycle_now, wait_cycles

CLASSES = (3, 5)
RULE_PROFILE = Profile(rate(1.0), rate(1.0), 3000, 1500)
OTHER_PROFILE = Profile(rate(0.25), rate(0.25), 3000, 1500)
FILLER_PROFILES = {1: Profile(rate(90), rate(60), 60000, 30000), 2: Profile(rate(40), rate(20), 20000, 9000)}
# yellow on a full row, so the row keeps a debt that a wrong rewrite would clear
FIRST_FRAME = 2000
CHECK_FRAME = 1500
FILLER_FRAMES = (64, 1518)
CALIBRATIONS = 4
RESET_ROUNDS = 3
WINDOW_OFFSETS = range(1, 7)
# a key at (predicted end of pass) - ANCHOR has its meter read close to the sweep's read of the last row
ANCHOR = 40
SWEEP_OFFSETS = range(-12, 13)
LAG = REBASE_LAG + (1 << 28)
PASS_LIMIT = 20_000
CHECK_DELAY = 24
EARLY = 50
LATE = 34


@pyuvm.test()
class MeterClassChange(MeterTest):
    """A commit moves rule RULES - 1 between classes 3 and 5, and the first key of
    the new class meets a host reset command or the meter sweep.

    With the sweep off and keys on other rules in every admitted cycle, a reset
    command of the rule is aimed at the cycle without a key that lies 1 to 6
    cycles after the first new-class key, so it lands inside the key's forwarding
    window and just past it. The delay from a command's handshake to the keyless
    cycle it takes is learned from read commands first.

    With the sweep on and no other traffic, the rule's row is written with the old
    class lagging its clock by more than 2^30, which the sweep rewrites full, and
    the first new-class key is placed at 25 offsets around the end of a sweep pass,
    one per pass, measured from METER_SWEEP. The rule is the last row of a pass,
    so the pass ends right after the sweep reads it. A later key shows the row that
    was left, which a wrong rewrite over the key's update would have made full."""

    async def body(self):
        assert self.lanes == 1, "the test is set for one lane"
        rules = self.parameters["RULES"]
        self.rule = rules - 1
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (1, 2), fixed=(self.rule,))
        versions = [with_classes(pairs, {self.rule: rate_class}) for rate_class in CLASSES]
        profiles = dict(FILLER_PROFILES)
        profiles[CLASSES[0]] = RULE_PROFILE
        profiles[CLASSES[1]] = OTHER_PROFILE
        await self.start_meters(versions[0], profiles, sweep=False)
        self.images = [self.image, await self.write_tree(versions[1], 1)]
        self.current = 0
        self.others = [rule.rule_id for rule, _ in pairs if rule.rule_id != self.rule]
        self.unused = next(rule_id for rule_id in range(rules) if rule_id not in {r.rule_id for r, _ in pairs})

        # the row starts in the old class with a debt
        await self.send_keys([(key, key.to_int()) for key in [self.maker.key(self.rule, FIRST_FRAME)]])
        await settle(self, 16)

        self.checks = []
        await self.reset_commands()
        await self.sweep_passes()
        await self.finish_meters()
        self.check_colors()
        coverage.require_bins(
            "sk.meter.class_change",
            [f"reset.d{distance}" for distance in WINDOW_OFFSETS]
            + [f"sweep.{span}" for span in ("early", "window", "late")],
            self.coverage_start,
        )

    async def flip(self):
        """Commits the other version; returns the commit point."""
        self.current = 1 - self.current
        return await self.switch(self.images[self.current])

    def filler(self, cycle):
        frame = self.rng.randint(*FILLER_FRAMES)
        return [self.maker.key(self.rng.choice(self.others), frame) for _ in range(self.lanes)]

    async def aimed(self, aim, op, rule_id, hole=None):
        """Runs a command, started to take ``hole`` once the aim is learned; returns
        (B cycle, keyless cycle it took)."""
        if hole is not None:
            await until_cycle(self.dut, aim.start_for(hole))
        start = cycle_now()
        b_cycle, _ = await meter_command(self.control, op, rule_id)
        taken = b_cycle - COMMAND_HOLE
        holes = holes_between(self, taken - 2 * SLOTS, taken)
        assert holes and holes[-1] == taken, (
            f"command answered in cycle {b_cycle} stands in cycle {taken}, which holds a key"
        )
        record = command_record(self, b_cycle)
        aim.learn(start, record.aw_cycle, taken, holes[-2])
        return b_cycle, taken

    async def reset_commands(self):
        plan = Plan(self.filler)
        task = start_plan(self, plan)
        aim = CommandAim()
        for _ in range(CALIBRATIONS):
            await self.aimed(aim, OP_READ, self.unused)
        assert aim.ready, f"command delays do not agree: {aim.low} to {aim.high}"
        self.logger.info(f"command delay {aim.low} to {aim.high} cycles, lead {aim.lead}")

        for round_index in range(RESET_ROUNDS):
            for distance in WINDOW_OFFSETS:
                await self.flip()
                hole = next_slot_seven(cycle_now() + 12 + distance, self.phase)
                first = hole - distance
                plan.place(first, [self.maker.key(self.rule, FIRST_FRAME)])
                b_cycle, taken = await self.aimed(aim, OP_RESET, self.rule, hole)
                check = next_admitting(cycle_now() + CHECK_DELAY, self.phase)
                plan.place(check, [self.maker.key(self.rule, CHECK_FRAME)])
                await wait_cycles(self.dut, CHECK_DELAY + 8)
                offset = taken - first
                self.logger.info(f"reset aimed {distance} after the key took {offset}")
                if 1 <= offset <= 6:
                    coverage.sample_meter_class_change(f"reset.d{offset}")
                self.expect_after(check, GREEN if offset >= 1 else RED)
        plan.running = False
        await task
        await settle(self, 16)

    def expect_after(self, check, color):
        """Notes the color that the model must give the check key accepted in ``check``."""
        self.checks.append((check, color))

    async def sweep_passes(self):
        control = self.control
        await control.meter_sweep(True)
        watch = SweepWatch(self)
        first = await watch.next_boundary(cycle_now(), PASS_LIMIT)
        second = await watch.next_boundary(first[1] + 1, PASS_LIMIT)
        length = middle(second) - middle(first)
        self.logger.info(f"idle sweep pass of {length} cycles at {self.parameters['RULES']} rules")
        last = second
        for delta in SWEEP_OFFSETS:
            old = CLASSES[self.current]
            peak, commit = await control.meter_clock(old)
            row = MeterRow(old, (peak - LAG) % METER_MODULUS, (commit - LAG) % METER_MODULUS)
            await meter_command(control, OP_WRITE, self.rule, row)
            await self.flip()
            # the write, the key and the last check key each take a cycle from the sweep
            target = next_admitting(middle(last) + length + 3 - ANCHOR + delta, self.phase)
            assert target > cycle_now() + 1, f"key for offset {delta} due before it can be sent"
            await until_cycle(self.dut, target - 1)
            key = self.maker.key(self.rule, FIRST_FRAME)
            await self.send_keys([(key, key.to_int())])
            accepted = self.env.scoreboard.accepted[-1].cycle
            end = await watch.next_boundary(last[1] + 1, PASS_LIMIT)
            gap = middle(end) - accepted
            span = "early" if gap >= EARLY else "late" if gap < LATE else "window"
            coverage.sample_meter_class_change(f"sweep.{span}")
            self.logger.info(f"offset {delta}: key {gap} cycles before the pass ended ({span})")
            await until_cycle(self.dut, end[1] + CHECK_DELAY)
            check = self.maker.key(self.rule, CHECK_FRAME)
            await self.send_keys([(check, check.to_int())])
            self.expect_after(self.env.scoreboard.accepted[-1].cycle, RED)
            # the next write stands 40 cycles before its B, so it must not pass the check key
            await wait_cycles(self.dut, COMMAND_HOLE + SLOTS)
            last = end
        await watch.stop()
        await settle(self, 16)

    def check_colors(self):
        for cycle, color in self.checks:
            entry = next(
                (entry for entry in self.log.entries if entry.cycle == cycle and entry.rule_id == self.rule),
                None,
            )
            assert entry is not None, f"no result for the check key of cycle {cycle}"
            before = [
                (item.cycle, item.key.frame_length, item.expected["rate_class"], item.metered, item.color)
                for item in self.log.entries
                if item.rule_id == self.rule and cycle - 400 <= item.cycle <= cycle
            ]
            assert entry.color == color, (
                f"check key of cycle {cycle} colored {entry.color} by the model, the case is built for "
                f"{color}; keys on the rule before it (cycle, frame, class, metered, color): {before}"
            )


def middle(bounds):
    return (bounds[0] + bounds[1]) // 2
