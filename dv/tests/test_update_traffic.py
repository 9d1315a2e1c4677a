import pyuvm
from skmodel import rulegen

from env import coverage
from env.base_test import SkBaseTest, switching_keys
from env.clocking import wait_cycles
from env.control import Control

RULE_SETS = ("acl-small-1", "acl-400-2", "acl-small-3", "acl-350-4", "acl-small-5")
POOL_PER_SET = 300
RANDOM_KEYS = 300
WINDOW = 60


@pyuvm.test()
class UpdateTraffic(SkBaseTest):
    """Rewrites and commits one tree again and again while keys run at full load."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]

        image = await control.load_tree(sets[0], 0, 0, bounds[0])
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # keys that hit every set, so each commit changes results
        pool = []
        for index, pairs in enumerate(sets):
            pool += rulegen.hit_keys(pairs, POOL_PER_SET, f"{self.seed}/{index}")
        pool += rulegen.random_keys(RANDOM_KEYS, self.seed)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        points = []
        region = 0
        for pairs in sets[1:]:
            region ^= 1
            image = await control.load_tree(pairs, 0, region, bounds[region])
            await control.arm(0, 0, image.descriptor)
            record = await control.commit_ok(0, 0b1)
            points.append(record.b_cycle)
            await wait_cycles(self.dut, 2 * WINDOW)
        await traffic.stop()
        await self.drain()

        accepted = self.env.scoreboard.accepted
        for point in points:
            changed = switching_keys(self.reference, accepted, point, WINDOW)
            assert changed, f"no key near the commit point {point} saw a different result"
        coverage.require_bins("sk.commit.outcome", ["okay"], self.coverage_start)
        coverage.require_bins("sk.result.latency", ["exact"], self.coverage_start)
