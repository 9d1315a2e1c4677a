import pyuvm
from meter_helpers import (
    GREEN,
    HALF_MODULUS,
    LARGEST_LAG,
    METER_MODULUS,
    OP_READ,
    OP_WRITE,
    RED,
    REBASE_LAG,
    MeterTest,
    Profile,
    host_rules,
    meter_command,
    rate,
    settle,
    with_classes,
)
from skmodel.meter import MeterRow

from env.clocking import wait_cycles

JUMBO = 9018
SMALL_BURST = 1518
LARGE_BURST = 1 << 24
STILL_SMALL = 5
STILL_LARGE = 6
MOVING = 7
MOVING_RATE = 3.0
FRAME_MAX = 0xFFFF
# a key sent right behind a command is accepted within this many cycles of its B
SEND_SLACK = 16
SPACING = 12


@pyuvm.test()
class MeterPassTest(MeterTest):
    """The pass test of a bucket on rows set by meter write commands: frames longer
    than the burst on lagging and on leading rows, frames of length 0, frames at
    exactly the tokens a leading row holds, and a 16 MiB burst on rows lagging by
    2^30, by the largest lag a live row reaches before the sweep rewrites it, and
    just below and at half the modulus, where a full bucket must still pass any
    frame. Profiles 5 and 6 have rate 0, so their clocks stay at 0 and each lag is
    exact. Profile 7 has a running clock."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (1, 2))
        self.targets = [rule.rule_id for rule, _ in pairs[:3]]
        classes = dict(zip(self.targets, (STILL_SMALL, STILL_LARGE, MOVING)))
        pairs = with_classes(pairs, classes)
        profiles = {
            1: Profile(rate(20), rate(10), 3000, 1500),
            2: Profile(rate(50), rate(5), 12000, 1500),
            STILL_SMALL: Profile(0, 0, SMALL_BURST, SMALL_BURST),
            STILL_LARGE: Profile(0, 0, LARGE_BURST, LARGE_BURST),
            MOVING: Profile(rate(MOVING_RATE), rate(MOVING_RATE), SMALL_BURST, SMALL_BURST),
        }
        await self.start_meters(pairs, profiles, sweep=False)
        small, large, moving = self.targets

        # burst of 1,518 at a clock of 0
        lagging = (METER_MODULUS - 100_000) % METER_MODULUS
        await self.case(small, lagging, [JUMBO], [RED])
        await self.case(small, lagging, [SMALL_BURST, SMALL_BURST + 1], [GREEN, RED])
        await self.case(small, lagging, [SMALL_BURST + 1], [RED])
        await self.case(small, 500, [JUMBO], [RED])
        await self.case(small, 500, [SMALL_BURST - 500], [GREEN])
        await self.case(small, 500, [SMALL_BURST - 499], [RED])
        await self.case(small, SMALL_BURST, [0], [GREEN])
        await self.case(small, SMALL_BURST + 1, [0], [RED])
        await self.case(small, lagging, [0, 0, 0], [GREEN] * 3)
        await self.case(small, 0, [SMALL_BURST, 0, 1], [GREEN, GREEN, RED])

        # burst of 16 MiB on rows far behind the clock
        for lag in (REBASE_LAG, LARGEST_LAG, HALF_MODULUS - LARGE_BURST, HALF_MODULUS - 1):
            finish = (METER_MODULUS - lag) % METER_MODULUS
            await self.case(large, finish, [FRAME_MAX, 1500], [GREEN, GREEN])
            await self.case(large, finish, [0], [GREEN])
        # a row that far behind reads as leading from half the modulus on
        await self.case(large, HALF_MODULUS, [0], [RED])
        await self.case(large, LARGE_BURST - FRAME_MAX, [FRAME_MAX, 1], [GREEN, RED])
        await self.case(large, LARGE_BURST - 1000, [1001], [RED])

        # the same on a running clock, with the sweep on at the largest lag
        await self.control.meter_sweep(True)
        for lag, frames, colors in (
            (100_000, [JUMBO, SMALL_BURST], [RED, GREEN]),
            (LARGEST_LAG, [SMALL_BURST + 1, 64], [RED, GREEN]),
            (-400, [SMALL_BURST - 300, 300], [RED, GREEN]),
        ):
            await self.moving_case(moving, lag, frames, colors)
        await self.finish_meters()

    async def case(self, rule_id, peak_finish, frames, colors, commit_finish=None, rate_class=None):
        """Writes the row, sends one key per frame spaced past the forwarding window,
        reads the row back, and checks that the model colors the keys as the case
        intends."""
        rate_class = rate_class or self.class_of(rule_id)
        commit_finish = peak_finish if commit_finish is None else commit_finish
        row = MeterRow(rate_class, peak_finish % METER_MODULUS, commit_finish % METER_MODULUS)
        await meter_command(self.control, OP_WRITE, rule_id, row)
        start = len(self.log.entries)
        for frame in frames:
            await self.send_keys([(key, key.to_int()) for key in [self.maker.key(rule_id, frame)]])
            await wait_cycles(self.dut, SPACING)
        await settle(self, 8)
        seen = [entry.color for entry in self.log.entries[start:] if entry.rule_id == rule_id]
        assert seen == colors, (
            f"rule {rule_id} from row {row}: frames {frames} colored {seen} by the model, "
            f"the case is built for {colors}"
        )
        await meter_command(self.control, OP_READ, rule_id)

    async def moving_case(self, rule_id, lag, frames, colors):
        """As ``case`` with the finish values set ``lag`` bytes behind the clock (ahead
        for a negative lag), as the clock stands when the first key is sent."""
        peak, _ = await self.control.meter_clock(MOVING)
        ahead = round(MOVING_RATE * (SEND_SLACK + 40))
        await self.case(rule_id, peak + ahead - lag, frames, colors)

    def class_of(self, rule_id):
        return dict((rule.rule_id, action.rate_class) for rule, action in self.pairs)[rule_id]
