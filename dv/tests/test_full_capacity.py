from collections import Counter

import pyuvm
from skmodel import rulegen
from skmodel.builder import build_tree
from skmodel.fields import (
    LEVEL_LEAF,
    SPLIT_LEVELS,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
    CutWord,
    SplitNode,
)
from skmodel.geometry import Bounds, even_bounds
from skmodel.refmodel import LATENCY
from update_helpers import (
    Pool,
    check_commit_ack,
    check_every_latency,
    first_offer,
    small_rules,
    write_image,
)

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control

PROFILE = 0
LIVE_REGION = 0
SHADOW_REGION = 1
SHADOW_RULES = 4096
# the live rules take the first twelve sets, so the shadow rules are new ones
SHADOW_OFFSET = 12
OUTSTANDING = 4
BEFORE = 600
AFTER = 600
CYCLE_LIMIT = 300_000


def leaf_pointers(image):
    """Distinct (first slot, count) of every leaf that the image's pointers name."""
    pointers = [image.descriptor.pointer]
    for (target, _), value in image.memory.items():
        if target in (TARGET_CUT0, TARGET_CUT1):
            pointers.append(CutWord.from_int(value).pointer)
        elif TARGET_SPLIT0 <= target < TARGET_SPLIT0 + SPLIT_LEVELS:
            pointers.extend(SplitNode.from_int(value).children)
    return {(pointer.address, pointer.count) for pointer in pointers if pointer.level == LEVEL_LEAF}


def with_leaf_rows(bounds, first, last):
    ranges = dict(bounds.ranges)
    ranges[TARGET_LEAF] = (first, last)
    return Bounds(ranges)


@pyuvm.test()
class FullCapacity(SkBaseTest):
    """A live tree holding the whole rule capacity with leaves of every fill, then a
    4,096-rule shadow tree written into the free leaf rows and committed under traffic."""

    async def body(self):
        control = Control(self.env)
        self.env.watchdog.limit = CYCLE_LIMIT
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        leaf_size = self.parameters["LEAF_SIZE"]
        assert self.parameters["TREES"] == 1, "the whole rule capacity goes into one tree"
        leaf_rows = geometry.depth(TARGET_LEAF)

        # live tree over every rule ID, leaving at least the shadow tree's slots free
        reserve = -(-SHADOW_RULES // leaf_size)
        half = even_bounds(geometry, 0, LIVE_REGION, 2)
        live_pairs = small_rules(rules, rules, range(rules))
        live = build_tree(
            live_pairs,
            leaf_size,
            geometry,
            with_leaf_rows(half, 0, leaf_rows - reserve - 1),
            region=LIVE_REGION,
        )
        assert not live.unplaced, f"{len(live.unplaced)} of {rules} live rules left out"
        assert {rule.rule_id for rule, _ in live.rules} == set(range(rules))
        live_leaves = leaf_pointers(live)
        live_slots = sum(count for _, count in live_leaves)
        live_end = max(first + count for first, count in live_leaves)
        live_fill = Counter(count for _, count in live_leaves)
        assert set(live_fill) == set(
            range(1, leaf_size + 1)
        ), f"live leaves by fill {dict(sorted(live_fill.items()))}, expected every fill"

        # shadow tree in the leaf rows that the live tree left
        used_rows = -(-live_end // leaf_size)
        live_bounds = with_leaf_rows(half, 0, used_rows - 1)
        shadow_bounds = with_leaf_rows(
            even_bounds(geometry, 0, SHADOW_REGION, 2), used_rows, leaf_rows - 1
        )
        shadow_ids = self.rng.sample(range(rules), SHADOW_RULES)
        shadow_pairs = small_rules(SHADOW_RULES, rules, shadow_ids, offset=SHADOW_OFFSET)
        shadow = build_tree(
            shadow_pairs, leaf_size, geometry, shadow_bounds, region=SHADOW_REGION
        )
        assert not shadow.unplaced, f"{len(shadow.unplaced)} shadow rules left out"
        shadow_leaves = leaf_pointers(shadow)
        shadow_slots = sum(count for _, count in shadow_leaves)
        shadow_fill = Counter(count for _, count in shadow_leaves)
        assert all(
            used_rows * leaf_size <= first and first + count <= geometry.leaf_slots
            for first, count in shadow_leaves
        ), "a shadow leaf lies outside the free leaf rows"
        assert live_slots + shadow_slots <= geometry.leaf_slots, (
            f"{live_slots} live and {shadow_slots} shadow slots pass the "
            f"{geometry.leaf_slots} slots of the pipeline"
        )
        print(
            f"live_rules={rules} live_slots={live_slots} live_leaves={len(live_leaves)} "
            f"live_fill={dict(sorted(live_fill.items()))} shadow_rules={SHADOW_RULES} "
            f"shadow_slots={shadow_slots} shadow_fill={dict(sorted(shadow_fill.items()))} "
            f"leaf_slots={geometry.leaf_slots}",
            flush=True,
        )

        # live tree through the image port, no traffic yet
        await control.set_bounds(0, LIVE_REGION, live_bounds)
        await control.set_bounds(0, SHADOW_REGION, shadow_bounds)
        await write_image(self.env, live, OUTSTANDING)
        await control.arm(PROFILE, 0, live.descriptor)
        await control.commit_ok(PROFILE, 0b1)

        # keys before, across and after the shadow commit
        keys = rulegen.hit_keys(live_pairs, 1200, f"{self.seed}/live", PROFILE)
        keys += rulegen.hit_keys(shadow_pairs, 1200, f"{self.seed}/shadow", PROFILE)
        keys += rulegen.random_keys(100, f"{self.seed}/random", PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw, chunk=64)
        await wait_cycles(self.dut, BEFORE)
        count = len(self.env.image.bursts)
        await write_image(self.env, shadow, OUTSTANDING)
        start = first_offer(self.env.image.bursts[count])
        await control.arm(PROFILE, 0, shadow.descriptor)
        record = await control.commit_ok(PROFILE, 0b1)
        check_commit_ack(record)
        point = record.b_cycle
        await wait_cycles(self.dut, AFTER)
        end = cycle_now()
        await traffic.stop()
        await self.drain()

        check_every_latency(self.env.scoreboard)
        accepted = self.env.scoreboard.accepted
        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        before = sum(1 for accept in accepted if accept.cycle < start)
        across = sum(1 for accept in accepted if start <= accept.cycle < point)
        after = sum(1 for accept in accepted if accept.cycle >= point)
        assert before and across and after, f"keys before {before}, across {across}, after {after}"
        assert switching_keys(
            self.reference, accepted, point, LATENCY
        ), "no key near the commit point saw the shadow tree"
        print(
            f"keys_before={before} keys_across={across} keys_after={after} "
            f"rewrite_cycles={point - start} latency={min(self.env.scoreboard.latencies)}",
            flush=True,
        )
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], self.coverage_start)
