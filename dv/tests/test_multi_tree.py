import pyuvm
from skmodel import rulegen
from skmodel.builder import build_profile, partition
from skmodel.fields import SpillEntry

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE_SETS = {0: "mix-small-5", 1: "acl6-small-1"}
UPDATE_SETS = ("mix-small-2", "mix-small-3")
SLOTS = 4


@pyuvm.test()
class MultiTree(SkBaseTest):
    """Two trees and spill entries per profile, one tree rewritten while the other stays live."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        trees = self.parameters["TREES"]
        mask = (1 << trees) - 1

        # region 2p + k of every pipeline belongs to profile p
        bounds = {}
        for pipeline in range(trees):
            for region in range(SLOTS):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])

        entry = 0
        pool = []
        profile_pairs = {}
        for profile, name in PROFILE_SETS.items():
            pairs = rulegen.generate(name, id_space=rules)
            profile_pairs[profile] = pairs
            region = 2 * profile
            image = build_profile(
                pairs,
                geometry,
                [bounds[(pipeline, region)] for pipeline in range(trees)],
                [region] * trees,
                spill_limit=self.parameters["SPILL"] // 2,
            )
            for pipeline, tree in enumerate(image.trees):
                await control.write_image(tree)
                await control.arm(profile, pipeline, tree.descriptor)
            for rule, action in image.spill:
                await control.burst_writes(
                    control.spill_writes(entry, profile, SpillEntry(rule, action))
                )
                entry += 1
            await control.commit_ok(profile, mask, spill=True)
            pool += rulegen.key_mix(pairs, image.trees, 400, f"{self.seed}/{profile}", profile)

        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, 300)

        # rewrite the last tree of profile 0 only, rule IDs kept apart from its other trees
        kept = {rule.rule_id for rule, _ in profile_pairs[0]}
        last = trees - 1
        for index, name in enumerate(UPDATE_SETS):
            region = index % 2 ^ 1
            pairs = [
                (rule, action)
                for rule, action in rulegen.generate(name, id_space=rules)
                if rule.rule_id not in kept
            ]
            group = partition(pairs, trees)[last]
            tree = await control.load_tree(group, last, region, bounds[(last, region)])
            await control.arm(0, last, tree.descriptor)
            await control.commit_ok(0, 1 << last)
            pool += rulegen.hit_keys(group, 200, f"{self.seed}/update{index}")
            await wait_cycles(self.dut, 400)

        await traffic.stop()
        await self.drain()
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], self.coverage_start)
        coverage.require_bins("sk.result.kind", ["hit"], self.coverage_start)
