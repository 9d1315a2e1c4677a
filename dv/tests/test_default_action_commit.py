import pyuvm
from skmodel import rulegen
from skmodel.fields import VERDICT_DROP, VERDICT_PERMIT, Action

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SET = "acl-small-81"
COMMITS = 10


@pyuvm.test()
class DefaultActionCommit(SkBaseTest):
    """A default action is staged and goes live with the next commit of its own profile."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"], catch_all=False)
        image = await control.load_tree(pairs, 0, 0, bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        misses = rulegen.miss_keys(pairs, 200, self.seed)
        assert len(misses) > 50, "too few keys miss the rule set"
        pool = misses + rulegen.hit_keys(pairs, 100, self.seed)
        pool += [key.replace(profile=1) for key in rulegen.random_keys(100, self.seed + 1)]
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count), chunk=8)

        points = []
        for index in range(COMMITS):
            verdict = VERDICT_PERMIT if index % 2 else VERDICT_DROP
            await control.default_action(0, Action(verdict=verdict, flow_mark=index + 1))
            await control.default_action(1, Action(verdict=verdict, flow_mark=0x100 + index))
            await wait_cycles(self.dut, 60)
            spill_only = index % 3 == 0
            if spill_only:
                record = await control.commit_ok(0, 0, spill=True)
            else:
                await control.arm(0, 0, image.descriptor)
                record = await control.commit_ok(0, 0b1)
            points.append(record.b_cycle)
            await wait_cycles(self.dut, 60)
        await traffic.stop()
        await self.drain()

        accepted = {accept.cycle for accept in self.env.scoreboard.accepted}
        for point in points:
            for offset in (-2, -1, 0, 1):
                if point + offset in accepted:
                    coverage.sample_commit_key_offset(offset)
        assert self.env.scoreboard.kinds["miss"], "no key missed"
