import pyuvm
from skmodel import rulegen
from skmodel.refmodel import LATENCY

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.result_agent import always_ready, random_ready, stalled_between

RULE_SET = "acl-small-21"
STALL = 400
AFTER = 600
RANDOM_PHASE = 1500
# keys accepted whose results are not yet taken, the admission limit plus the key
# accepted in the cycle a result is taken
OUTSTANDING_LIMIT = LATENCY - 2 + 1


@pyuvm.test()
class Backpressure(SkBaseTest):
    """Holds the result port for a long period, then releases it, with keys at full load."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=rules)
        image = await control.load_tree(pairs, 0, 0, bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        pool = rulegen.key_mix(pairs, [image], 1000, self.seed)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        scoreboard = self.env.scoreboard
        await wait_cycles(self.dut, 200)

        # long stall, then release
        start = cycle_now() + 2
        self.env.results.ready.pattern = stalled_between(start, start + STALL - 1)
        peak = 0
        for _ in range(STALL + AFTER):
            await wait_cycles(self.dut, 1)
            peak = max(peak, len(scoreboard.pending))
        assert peak <= OUTSTANDING_LIMIT, f"{peak} keys outstanding, limit {OUTSTANDING_LIMIT}"
        self.logger.info(f"{peak} keys outstanding at most during the stall")
        released = start + STALL
        exact = [
            accept
            for accept in scoreboard.accepted
            if released <= accept.cycle <= released + AFTER - LATENCY
        ]
        assert len(exact) > AFTER // 2, "too few keys accepted after the release"

        # random back-pressure, keys offered at a random rate
        self.env.results.ready.pattern = random_ready(0.6, self.seed)
        self.env.keys.driver.set_rate(0.7, self.seed)
        await wait_cycles(self.dut, RANDOM_PHASE)
        self.env.results.ready.pattern = always_ready
        self.env.keys.driver.set_rate(1.0, self.seed)
        await traffic.stop()
        await self.drain()

        start_cov = self.coverage_start
        coverage.require_bins("sk.result.stall", [(200, 1 << 30), (1, 1)], start_cov)
        coverage.require_bins("sk.result.latency", ["exact", "after_stall"], start_cov)
