import pyuvm
from skmodel import rulegen
from skmodel.builder import build_profile, build_tree, linear_search, partition
from skmodel.fields import PORT_MAX, VERDICT_PERMIT, VERDICT_QUEUE, Rule, SpillEntry
from skmodel.refmodel import LATENCY
from update_helpers import (
    Pool,
    ResultLog,
    check_commit_ack,
    check_every_latency,
    marked_action,
    renumber,
)

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

SLOTS = 3
SWAPPED = 0
WILDCARD_TREE = 1
WILDCARD_SPILL = 2
UNUSED = 3
SETS = ("mix-300-305", "mix-300-306")
SMALL_SET = "fw6-small-303"
SMALL_RULES = 24
SPILL_ONLY_ENTRIES = 2
COMMITS = 24
SAME_CYCLE_KEYS = 3


@pyuvm.test()
class CornerCases(SkBaseTest):
    """Commits in the cycle of a key of their profile, fully wildcarded rules in a tree
    and in the spill bank, keys on split thresholds and at ports 0 and 65535, and IPv4
    and IPv6 keys mixed."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        trees = self.parameters["TREES"]
        half = rules // 2
        bounds = {}
        for pipeline in range(trees):
            for region in range(3):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])

        # profile 0 with tree 0 swapped between two sets
        first = rulegen.generate(SETS[0], id_space=half)
        second = rulegen.generate(SETS[1], id_space=half)
        second = [(rule.replace(rule_id=rule.rule_id + half), action) for rule, action in second]
        profile = build_profile(
            first,
            geometry,
            [bounds[(pipeline, 0)] for pipeline in range(trees)],
            [0] * trees,
            spill_limit=self.parameters["SPILL"] - SPILL_ONLY_ENTRIES,
        )
        swap = build_tree(
            partition(second, trees)[0], geometry.leaf_size, geometry, bounds[(0, 1)], region=1
        )
        for image in profile.trees:
            await control.write_image(image)
            await control.arm(SWAPPED, image.pipeline, image.descriptor)
        await control.write_image(swap)
        spill = profile.spill + swap.unplaced
        for entry, (rule, action) in enumerate(spill):
            await control.load_spill(entry, SWAPPED, SpillEntry(rule, action))
        await control.commit_ok(SWAPPED, (1 << trees) - 1, spill=True)

        # profile 1 with a fully wildcarded tree rule
        small = rulegen.generate(SMALL_SET, id_space=half, catch_all=False)[:SMALL_RULES]
        wildcard = (Rule(priority=0xFFFF, rule_id=rules - 1), marked_action(VERDICT_PERMIT, 0xCAFE))
        small = renumber(small, range(half, half + len(small))) + [wildcard]
        small_image = build_tree(small, geometry.leaf_size, geometry, bounds[(0, 2)], region=2)
        assert not small_image.unplaced, "the small tree dropped a rule"
        await control.write_image(small_image)
        await control.arm(WILDCARD_TREE, 0, small_image.descriptor)
        await control.commit_ok(WILDCARD_TREE, 0b1)

        # profile 2 with spill entries only
        specific = small[0][0].replace(priority=1, rule_id=rules - 2)
        entries = [
            SpillEntry(
                Rule(priority=100, rule_id=rules - 3), marked_action(VERDICT_QUEUE, 0xBEE, queue=7)
            ),
            SpillEntry(specific, marked_action(VERDICT_QUEUE, 0xB0B, queue=9)),
        ]
        assert len(entries) == SPILL_ONLY_ENTRIES
        base = self.parameters["SPILL"] - len(entries)
        assert base >= len(spill), "spill entries of the profiles overlap"
        for offset, entry in enumerate(entries):
            await control.load_spill(base + offset, WILDCARD_SPILL, entry)
        await control.commit_ok(WILDCARD_SPILL, 0, spill=True)

        # keys
        images = profile.trees + [swap]
        keys = rulegen.key_mix(first + second, images, 800, f"{self.seed}/mix", SWAPPED)
        keys += rulegen.threshold_keys(
            images, first + second, 300, f"{self.seed}/threshold", SWAPPED
        )
        keys += rulegen.boundary_keys(first + second, 300, f"{self.seed}/boundary", SWAPPED)
        keys += [
            key.replace(
                src_port=self.rng.choice((0, PORT_MAX)), dst_port=self.rng.choice((0, PORT_MAX))
            )
            for key in rulegen.hit_keys(first + second, 200, f"{self.seed}/ports", SWAPPED)
        ]
        candidates = rulegen.hit_keys(
            profile.trees[0].rules + swap.rules, 600, f"{self.seed}/swap", SWAPPED
        )
        keys += 3 * [
            key
            for key in candidates
            if linear_search(profile.trees[0].rules, key) != linear_search(swap.rules, key)
        ]
        keys += rulegen.key_mix(small, [small_image], 200, f"{self.seed}/small", WILDCARD_TREE)
        keys += rulegen.random_keys(100, f"{self.seed}/spill", WILDCARD_SPILL)
        keys += rulegen.hit_keys([specific], 50, f"{self.seed}/specific", WILDCARD_SPILL)
        keys += rulegen.random_keys(50, f"{self.seed}/unused", UNUSED)
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await wait_cycles(self.dut, 200)

        # tree 0 of profile 0 swapped back and forth at every phase of the slot counter
        current = {0: profile.trees[0], 1: swap}
        region = 0
        points = []
        for index in range(COMMITS):
            region ^= 1
            await control.arm(SWAPPED, 0, current[region].descriptor)
            await wait_cycles(self.dut, index % 8)
            record = await control.commit_ok(SWAPPED, 0b1)
            check_commit_ack(record)
            points.append(record.b_cycle)
            await wait_cycles(self.dut, LATENCY + 12)

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        model = self.reference.model
        switching = {-1: 0, 0: 0}
        for point in points:
            for offset in switching:
                for _, key, _, _ in log.between(point + offset, point + offset + 1, SWAPPED):
                    if model.classify(key, point - 1) != model.classify(key, point):
                        switching[offset] += 1
                        coverage.sample_commit_key_offset(offset)
        self.logger.info(f"keys at the commit points whose result changed: {switching}")
        assert (
            switching[0] >= SAME_CYCLE_KEYS
        ), f"too few keys accepted at a commit point switched: {switching}"
        assert switching[-1], "no key accepted just before a commit point kept the old result"

        start = self.coverage_start
        coverage.require_bins(
            "sk.corner", ["full_wildcard", "split_threshold", "port_0", "port_65535"], start
        )
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], start)
        coverage.require_bins("sk.result.kind", ["hit", "spill_hit", "miss"], start)
