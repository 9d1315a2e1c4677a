import cocotb
import pyuvm
from meter_helpers import (
    GREEN,
    OP_READ,
    RED,
    MeterTest,
    Profile,
    apply_profiles,
    command_record,
    host_rules,
    meter_command,
    rate,
    settle,
)
from reset_helpers import reset_with_access
from skmodel import regs
from skmodel.meter import MeterRow

from env import coverage
from env.clocking import cycle_now, wait_cycles
from env.result_agent import random_ready

CLASSES = (1, 2, 3)
PROFILES = {
    1: Profile(rate(20), rate(10), 4000, 2000),
    2: Profile(rate(60), rate(30), 9000, 4000, red_drop=True),
    3: Profile(rate(5), rate(2), 2000, 1000),
}
HOT_RULES = 8
TRAFFIC = 500
STAGED = ("METER_PEAK_RATE", "METER_COMMIT_RATE", "METER_PEAK_BURST", "METER_COMMIT_BURST",
          "METER_PROFILE_CONTROL")


@pyuvm.test()
class MeterReset(MeterTest):
    """Reset in mid-traffic with the meters active: hot rules of three classes at
    the full admission rate under random back-pressure, the sweep running, and a
    METER_APPLY written a few cycles before reset. An access follows on every port
    in the first cycle after reset. Then the meter state is back at its reset
    values: staged settings and clocks zero, the sweep on, every row full, the
    color counters zero, and keys before any apply colored green for frames of 0
    and red otherwise. A second reset is followed at once by a meter read command,
    whose B must wait for the end of the initialization, and meters then run
    again under the model."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", CLASSES)
        await self.start_meters(pairs, PROFILES)
        self.hot = [rule.rule_id for rule, _ in pairs[:HOT_RULES]]
        control = self.control

        # reset in mid-traffic, an apply on its way
        traffic = self.start_traffic(self.mix)
        self.env.results.ready.pattern = random_ready(0.6, self.seed)
        await wait_cycles(self.dut, TRAFFIC)
        await apply_profiles(control, PROFILES)
        self.env.csr.start_write(regs.METER_APPLY, 1)
        await wait_cycles(self.dut, 3)
        coverage.sample_reset_during("traffic")
        await reset_with_access(self)
        await traffic.stop()
        await settle(self, 16)
        await self.check_reset_state()

        # keys before any apply
        await self.reinstall(pairs)
        start = len(self.log.entries)
        keys = [self.maker.key(rule_id, frame) for rule_id in self.hot[:3] for frame in (0, 1, 1500, 0)]
        await self.send_keys([(key, key.to_int()) for key in keys])
        await settle(self, 16)
        colors = [entry.color for entry in self.log.entries[start:]]
        wanted = [GREEN if key.frame_length == 0 else RED for key in keys]
        assert colors == wanted, f"keys before any apply colored {colors} by the model, expected {wanted}"

        # a meter command right behind the second reset
        await apply_profiles(control, PROFILES)
        traffic = self.start_traffic(self.mix)
        await wait_cycles(self.dut, TRAFFIC)
        await traffic.stop()
        await settle(self, 16)
        first = await self.reset()
        polls = []
        poller = cocotb.start_soon(self.poll_status(polls))
        b_cycle, row = await meter_command(control, OP_READ, self.hot[0])
        await poller
        record = command_record(self, b_cycle)
        # a STATUS read samples in the cycle after its handshake, which is after it was issued
        not_done = [issued + 1 for issued, value in polls if not value & regs.STATUS_INIT_DONE]
        self.logger.info(
            f"meter read with its handshake {record.aw_cycle - first} cycles after reset answered "
            f"{b_cycle - first} cycles after reset, INIT_DONE clear as late as "
            f"{max(not_done, default=first) - first} cycles after reset"
        )
        # the initialization writes one row of each bank a cycle
        assert b_cycle - first >= rules, (
            f"meter read answered {b_cycle - first} cycles after reset, before the meter rows "
            f"could all be initialized"
        )
        assert row == MeterRow(0, 0, 0), f"row of a rule metered before the reset reads {row}"

        await self.reinstall(pairs)
        await apply_profiles(control, PROFILES)
        traffic = self.start_traffic(self.mix)
        await wait_cycles(self.dut, TRAFFIC)
        await traffic.stop()
        await self.finish_meters()
        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )

    async def poll_status(self, polls):
        """STATUS as (cycle the read was issued, value) until INIT_DONE is set."""
        while True:
            issued = cycle_now()
            value = await self.control.read(regs.STATUS)
            polls.append((issued, value))
            if value & regs.STATUS_INIT_DONE:
                return

    def mix(self, count):
        rng = self.rng
        return [self.maker.key(rng.choice(self.hot), rng.randint(64, 1518)) for _ in range(count)]

    async def check_reset_state(self):
        control = self.control
        for number in range(1, 16):
            for name in STAGED:
                value = await control.read(getattr(regs, name)(number))
                assert value == 0, f"{name}[{number}] reads {value:#x} after reset"
            clocks = await control.meter_clock(number)
            assert clocks == (0, 0), f"clocks of profile {number} read {clocks} after reset"
        assert await control.read(regs.METER_CONTROL) == 1, "METER_CONTROL not at its reset value"
        for index in (13, 14, 15):
            value = await control.counter(index)
            assert value == 0, f"COUNTER[{index}] reads {value} after reset"
        for rule_id in self.hot:
            _, row = await meter_command(control, OP_READ, rule_id)
            assert row == MeterRow(0, 0, 0), f"rule {rule_id} reads {row} after reset"
