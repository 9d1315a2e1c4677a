import pyuvm
from lanes_helpers import BOTH, LANE0, LANE1, MIXED1, NONE, kinds_mix
from reset_helpers import reset_with_access
from skmodel import rulegen
from test_last_free_region import LastFreeRegion

from env import coverage
from env.clocking import wait_cycles
from env.control import Control
from env.result_agent import always_ready, random_ready

RULE_SET = "acl-small-161"
TRAFFIC = 400
MIX = {BOTH: 4, LANE0: 1, LANE1: 1, NONE: 1, MIXED1: 1}


@pyuvm.test()
class LanesLastRegionReset(LastFreeRegion):
    """The last free region with two keys per beat: with two regions and one profile
    each update waits for the region that the previous commit retired while keys
    in both lanes still read it. Then a reset in mid-traffic, with results queued
    behind back-pressure and beats of every lane pattern, followed by an access on
    every port in the first cycle after it, and lookups in both lanes again
    (1 profile, 2 regions)."""

    async def body(self):
        assert self.lanes == 2, "the test is set for two lanes"
        await super().body()
        self.control = Control(self.env)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = await self.install(pairs)
        pool = rulegen.key_mix(pairs, [image], 600, self.seed)
        self.beat_kinds = kinds_mix(MIX)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        # reset with beats in flight in both lanes and results queued
        self.env.results.ready.pattern = random_ready(0.5, self.seed)
        await wait_cycles(self.dut, TRAFFIC)
        coverage.sample_reset_during("traffic")
        await reset_with_access(self)
        self.env.results.ready.pattern = always_ready

        # the tree goes in with no keys running, then lookups in both lanes again
        await traffic.stop()
        await self.install(pairs)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        checked = self.env.scoreboard.checked
        await wait_cycles(self.dut, TRAFFIC)
        await traffic.stop()
        await self.drain()
        assert self.env.scoreboard.checked > checked, "no result checked after the reset"
        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )
        coverage.require_bins(
            "sk.lanes.pattern", ["lane0", "lane1", "both", "none", "mixed_keep"], self.coverage_start
        )

    async def install(self, pairs):
        bounds = self.control.region_bounds(0, 0, 2)
        await self.control.set_bounds(0, 0, bounds)
        image = await self.control.load_tree(pairs, 0, 0, bounds)
        await self.control.arm(0, 0, image.descriptor)
        await self.control.commit_ok(0, 0b1)
        return image
