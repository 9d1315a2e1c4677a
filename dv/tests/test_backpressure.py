import pyuvm
from cocotb.triggers import RisingEdge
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
# a stall longer than the admission limit takes to fill, shorter than the long one
MEDIUM_STALL = 120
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

        # medium stall: the credit stops the key port until the stall ends
        await self.medium_stall()

        # random back-pressure, keys offered at a random rate
        self.env.results.ready.pattern = random_ready(0.6, self.seed)
        self.env.keys.driver.set_rate(0.7, self.seed)
        await wait_cycles(self.dut, RANDOM_PHASE)
        self.env.results.ready.pattern = always_ready
        self.env.keys.driver.set_rate(1.0, self.seed)
        await traffic.stop()
        await self.drain()

        start_cov = self.coverage_start
        coverage.require_bins("sk.result.stall", [(200, 1 << 30), (40, 199), (1, 1)], start_cov)
        coverage.require_bins("sk.result.latency", ["exact", "after_stall"], start_cov)

    async def medium_stall(self):
        dut = self.dut
        scoreboard = self.env.scoreboard
        start = cycle_now() + 2
        end = start + MEDIUM_STALL - 1
        self.env.results.ready.pattern = stalled_between(start, end)
        accepted_before = len(scoreboard.accepted)
        ready_cycles = []
        while cycle_now() <= end:
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if start <= cycle <= end and dut.key_tready.value == 1:
                ready_cycles.append(cycle)
        during = [
            accept for accept in scoreboard.accepted[accepted_before:] if accept.cycle >= start
        ]
        outstanding = len(scoreboard.pending)
        last_ready = ready_cycles[-1] if ready_cycles else None
        self.logger.info(
            f"{MEDIUM_STALL}-cycle stall: {len(during)} keys accepted, key port ready in "
            f"{len(ready_cycles)} cycles, last in cycle {last_ready}, "
            f"{outstanding} keys outstanding at its end"
        )

        # results queued behind the stall plus keys in flight never pass the credit, so
        # the port falls within one latency of the stall's start and stays low to its end
        late = [cycle for cycle in ready_cycles if cycle >= start + LATENCY]
        assert not late, f"key port ready in cycle {late[0]} of a stall from {start} to {end}"
        assert outstanding <= OUTSTANDING_LIMIT, (
            f"{outstanding} keys outstanding after the stall, limit {OUTSTANDING_LIMIT}"
        )
        assert len(during) > 0, "no key was accepted during the stall"

        # every key of the stall gets its result, at L if the port was ready throughout
        self.env.results.ready.pattern = always_ready
        released = end + 1
        await wait_cycles(dut, 2 * LATENCY)
        lost = [accept for accept in scoreboard.pending if accept.cycle <= released]
        assert not lost, (
            f"key accepted in cycle {lost[0].cycle} still has no result after the stall"
        )
