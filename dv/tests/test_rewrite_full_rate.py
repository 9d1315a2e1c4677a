import pyuvm
from skmodel import rulegen

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "mix-medium-1"
# a 4,096-rule set from three generated sets, renumbered into one ID range
REWRITE_SETS = (("acl-large-1", 0), ("acl6-large-2", 3000), ("mix-large-3", 6000))
REWRITE_RULES = 4096
AFTER_COMMIT = 400


@pyuvm.test()
class RewriteFullRate(SkBaseTest):
    """Mixed IPv4 and IPv6 keys at seven in every eight cycles while a 4,096-rule tree
    image is written and committed, with no key refused a slot."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        rules = self.parameters["RULES"]
        live = rulegen.generate(LIVE_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        pairs = []
        for name, offset in REWRITE_SETS:
            for rule, action in rulegen.generate(name, id_space=rules, catch_all=False):
                pairs.append((rule.replace(priority=rule.priority + offset), action))
        pairs = [
            (rule.replace(rule_id=index), action) for index, (rule, action) in enumerate(pairs)
        ]
        pairs = pairs[:REWRITE_RULES]
        assert len(pairs) == REWRITE_RULES

        pool = rulegen.hit_keys(live, 600, self.seed) + rulegen.hit_keys(pairs, 600, self.seed + 1)
        pool += rulegen.random_keys(300, self.seed + 2)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, 100)
        start = cycle_now()
        rewrite = await control.load_tree(pairs, 0, 1, bounds[1])
        assert not rewrite.unplaced, f"{len(rewrite.unplaced)} rules did not fit the tree"
        await control.arm(0, 0, rewrite.descriptor)
        await control.commit_ok(0, 0b1)
        await wait_cycles(self.dut, AFTER_COMMIT)
        end = cycle_now()
        await traffic.stop()
        await self.drain()

        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        self.logger.info(f"{end - start} cycles at full load across the rewrite and its commit")
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], self.coverage_start)
