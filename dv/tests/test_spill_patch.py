import pyuvm
from skmodel import rulegen
from skmodel.fields import VERDICT_SOFTWARE, Action, SpillEntry

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SET = "acl-small-61"
PATCHES = 8


@pyuvm.test()
class SpillPatch(SkBaseTest):
    """Spill entries with the priority and rule ID of a tree rule replace its action."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = await control.load_tree(pairs, 0, 0, bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # same rule, same priority and ID, another action
        chosen = self.rng.sample(pairs[:-2], PATCHES)
        patched = [rule for rule, _ in chosen]
        pool = rulegen.hit_keys(patched, 300, self.seed) + rulegen.hit_keys(
            pairs, 300, self.seed + 1
        )
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        for entry, (rule, action) in enumerate(chosen):
            patch = SpillEntry(rule, Action(verdict=VERDICT_SOFTWARE, flow_mark=0xBEEF ^ entry))
            await control.burst_writes(control.spill_writes(entry, 0, patch))
            await control.commit_ok(0, 0, spill=True)
            await wait_cycles(self.dut, 100)
        await traffic.stop()
        await self.drain()

        patched_ids = {rule.rule_id for rule in patched}
        spill_hits = [
            accept
            for accept in self.env.scoreboard.accepted
            if self.reference.model.classify(accept.key, accept.cycle).spill_hit
            and self.reference.model.classify(accept.key, accept.cycle).rule_id in patched_ids
        ]
        assert spill_hits, "no key hit a patched rule through the spill bank"
        coverage.require_bins("sk.result.kind", ["spill_hit"], self.coverage_start)
