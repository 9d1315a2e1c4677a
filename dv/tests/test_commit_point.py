import pyuvm
from skmodel import rulegen
from skmodel.builder import linear_search
from skmodel.refmodel import LATENCY

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SETS = ("acl-small-11", "acl-small-12")
COMMITS = 16
POOL = 600


@pyuvm.test()
class CommitPoint(SkBaseTest):
    """Commits of profile 0 with its keys accepted two cycles before, one before,
    in and after the commit point."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]
        images = []
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
            images.append(await control.load_tree(sets[region], 0, region, bounds[region]))

        # keys whose result tells the two sets apart
        candidates = rulegen.hit_keys(sets[0], POOL, f"{self.seed}/a")
        candidates += rulegen.hit_keys(sets[1], POOL, f"{self.seed}/b")
        pool = [
            key
            for key in candidates
            if linear_search(images[0].rules, key) != linear_search(images[1].rules, key)
        ]
        assert len(pool) > 50, "too few keys tell the two rule sets apart"
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count), chunk=8)

        points = []
        for index in range(COMMITS):
            await control.arm(0, 0, images[index % 2].descriptor)
            await wait_cycles(self.dut, self.rng.randrange(8))
            record = await control.commit_ok(0, 0b1)
            points.append(record.b_cycle)
            # the retired region must drain before it is named again
            await wait_cycles(self.dut, LATENCY + 8)
        await traffic.stop()
        await self.drain()

        accepted = {accept.cycle for accept in self.env.scoreboard.accepted}
        for point in points:
            for offset in (-2, -1, 0, 1):
                if point + offset in accepted:
                    coverage.sample_commit_key_offset(offset)
        coverage.require_bins("sk.commit.key_offset", [-2, -1, 0, 1], self.coverage_start)
