from collections import Counter

import pyuvm
from skmodel import rulegen
from skmodel.builder import build_tree
from skmodel.fields import LEVEL_LEAF
from deep_helpers import DEEP_SPLITS, deep_tree, depth_census, threshold_keys
from update_helpers import Pool, ResultLog, check_commit_ack, check_every_latency, renumber

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import wait_cycles
from env.control import Control

SLOTS = 4
IPV4_PROFILE = 0
IPV6_PROFILE = 1
LEAF_PROFILE = 2
REWRITE_REGION = 3
HIT_KEYS = 300
OTHER_KEYS = 40
LEAF_RULES = 3
ID_STRIDE = 64
# profile 0 keys only, this long on each side of the rewrite's commit point
COMMIT_WINDOW = 64


@pyuvm.test()
class DeepWalk(SkBaseTest):
    """IPv4 and IPv6 trees in every pipeline that walk cut 0, cut 1 and all six split
    levels to the leaf, keys on the split thresholds, and a deep rewrite committed
    while keys of its profile run."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        geometry = self.reference.geometry
        trees = self.parameters["TREES"]
        mask = (1 << trees) - 1
        ids = iter(range(0, self.parameters["RULES"], ID_STRIDE))
        bounds = {}
        for pipeline in range(trees):
            for region in range(SLOTS):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])

        # deep trees of profiles 0 and 1, single-leaf trees of profile 2
        pools = {}
        sides = Counter()
        for profile, ipv6 in ((IPV4_PROFILE, False), (IPV6_PROFILE, True)):
            pools[profile] = []
            for pipeline in range(trees):
                first = next(ids)
                pairs, image = deep_tree(
                    f"deep-{profile}-{pipeline}", ipv6, geometry, bounds[(pipeline, profile)],
                    pipeline, profile, range(first, first + ID_STRIDE),
                )
                pools[profile] += self.tree_keys(pairs, image, profile, sides)
                await control.write_image(image)
                await control.arm(profile, pipeline, image.descriptor)
            await control.commit_ok(profile, mask)
        leaf_keys = []
        for pipeline in range(trees):
            first = next(ids)
            pairs = rulegen.generate(f"acl-small-{pipeline + 40}", catch_all=False)[:LEAF_RULES]
            pairs = renumber(pairs, range(first, first + LEAF_RULES))
            image = build_tree(
                pairs, geometry.leaf_size, geometry, bounds[(pipeline, LEAF_PROFILE)],
                region=LEAF_PROFILE, pipeline=pipeline,
            )
            assert image.descriptor.pointer.level == LEVEL_LEAF, "the small tree is not one leaf"
            await control.write_image(image)
            await control.arm(LEAF_PROFILE, pipeline, image.descriptor)
            seed = f"{self.seed}/leaf{pipeline}"
            leaf_keys += rulegen.hit_keys(pairs, OTHER_KEYS, seed, LEAF_PROFILE)
        await control.commit_ok(LEAF_PROFILE, mask)
        self.logger.info(f"threshold keys at split 4 and 5 by (level, side): {dict(sorted(sides.items()))}")
        for level in DEEP_SPLITS:
            for side in (0, 1):
                assert sides[(level, side)], f"no key at t + {side} reaches level {level}"

        # every key at full load, results checked against the model
        pool = pools[IPV4_PROFILE] + pools[IPV6_PROFILE] + leaf_keys
        pool += rulegen.random_keys(OTHER_KEYS, f"{self.seed}/random", IPV4_PROFILE)
        self.rng.shuffle(pool)
        await self.send_keys([(key, key.to_int()) for key in pool])

        # a deep rewrite of profile 0 committed with only profile 0 keys in flight
        rewrite = {}
        rewrite_keys = []
        for pipeline in range(trees):
            first = next(ids)
            pairs, image = deep_tree(
                f"deep-rewrite-{pipeline}", False, geometry, bounds[(pipeline, REWRITE_REGION)],
                pipeline, REWRITE_REGION, range(first, first + ID_STRIDE),
            )
            rewrite[pipeline] = image
            seed = f"{self.seed}/rewrite{pipeline}"
            rewrite_keys += rulegen.hit_keys(pairs, HIT_KEYS // 2, seed, IPV4_PROFILE)
        live = Pool(self.rng, pools[IPV4_PROFILE] + rewrite_keys)
        traffic = self.start_traffic(live.draw)
        for pipeline in range(trees):
            await control.write_image(rewrite[pipeline])
            await control.arm(IPV4_PROFILE, pipeline, rewrite[pipeline].descriptor)
        await wait_cycles(self.dut, COMMIT_WINDOW)
        record = await control.commit_ok(IPV4_PROFILE, mask)
        check_commit_ack(record)
        point = record.b_cycle
        await wait_cycles(self.dut, COMMIT_WINDOW)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        # seven keys of profile 0 in every eight cycles across the commit point
        window = log.between(point - COMMIT_WINDOW, point + COMMIT_WINDOW)
        assert all(key.profile == IPV4_PROFILE for _, key, _, _ in window)
        cycles = [cycle for cycle, _, _, _ in window]
        faults = full_rate_faults(cycles, point - COMMIT_WINDOW + 8, point + COMMIT_WINDOW - 8)
        assert not faults, f"{len(faults)} windows without seven keys, first {faults[0]}"
        model = self.reference.model
        changed = {"before": 0, "after": 0}
        for cycle, key, _, _ in window:
            if model.classify(key, point - 1) != model.classify(key, point):
                changed["before" if cycle < point else "after"] += 1
        self.logger.info(f"profile 0 keys whose result the rewrite changed: {changed}")
        assert changed["before"] and changed["after"], f"no changed key on a side: {changed}"

        start = self.coverage_start
        depth_bins = [
            f"p{pipeline}.{level}" for pipeline in range(trees) for level in coverage.TREE_LEVELS
        ]
        coverage.require_bins("sk.tree.depth", depth_bins, start)
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], start)
        coverage.require_bins("sk.corner", ["split_threshold"], start)
        coverage.require_bins("sk.result.kind", ["hit", "miss"], start)

    def tree_keys(self, pairs, image, profile, sides):
        seed = f"{self.seed}/{profile}/{image.pipeline}"
        keys = rulegen.hit_keys(pairs, HIT_KEYS, seed, profile)
        deepest, families = depth_census(image, keys)
        name = f"profile {profile} pipeline {image.pipeline}"
        levels = dict(sorted(deepest.items(), key=str))
        self.logger.info(f"{name}: deepest levels {levels}, full-depth keys {dict(families)}")
        wanted = {"ipv6"} if profile == IPV6_PROFILE else {"ipv4", "ipv6"}
        assert wanted <= set(families), f"{name}: full-depth keys {dict(families)}"
        found, reached = threshold_keys(image, keys)
        sides.update({item: count for item, count in reached.items() if item[0] in DEEP_SPLITS})
        keys += found
        keys += rulegen.boundary_keys(pairs, OTHER_KEYS, f"{seed}/boundary", profile)
        keys += rulegen.miss_keys(pairs, OTHER_KEYS // 2, f"{seed}/miss", profile)
        return keys
