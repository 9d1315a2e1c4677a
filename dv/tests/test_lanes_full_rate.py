import pyuvm
from lanes_helpers import check_lane_counters
from skmodel import rulegen
from skmodel.builder import build_tree, partition
from skmodel.refmodel import LATENCY
from update_helpers import (
    BIG_SETS,
    Pool,
    check_commit_ack,
    check_every_latency,
    first_offer,
    small_rules,
    write_image,
)

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults, switching_keys
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
OTHER_PROFILE = 1
FIXED_TREES = 3
REWRITTEN = 3
BASE_SET = "mix-medium-321"
REWRITE_RULES = 4096
OUTSTANDING = 4
SETTLE = 200
CYCLE_LIMIT = 500_000


@pyuvm.test()
class LanesFullRate(SkBaseTest):
    """Throughput target of two keys per beat: mixed IPv4 and IPv6 keys in both lanes
    of seven beats in every eight cycles (14 keys), with four tree pipelines, while a
    4,096-rule tree image is written through the image port and committed. It
    measures the beats and keys taken over the rewrite and its commit, the drops
    (keys without a result), and the latency of every result beat, which must be
    exactly L = 40."""

    async def body(self):
        assert self.lanes == 2, "the target is set for two lanes"
        control = Control(self.env)
        self.env.watchdog.limit = CYCLE_LIMIT
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        trees = self.parameters["TREES"]
        assert trees == 4, "the target is set for four tree pipelines"
        bounds = {}
        for pipeline in range(trees):
            for region in (0, 1):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, 2)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])

        # fixed trees take the low half of the rule IDs
        half = rules // 2
        size = REWRITE_RULES
        base = rulegen.generate(BASE_SET, id_space=half)
        old = small_rules(
            size // 4, rules, range(half, half + size // 4), offset=len(BIG_SETS) // 2
        )
        new = small_rules(size, rules, range(half + size // 4, half + size // 4 + size))
        for pipeline, group in enumerate(partition(base, FIXED_TREES)):
            image = await control.load_tree(group, pipeline, 0, bounds[(pipeline, 0)])
            await control.arm(PROFILE, pipeline, image.descriptor)
        old_image = await control.load_tree(old, REWRITTEN, 0, bounds[(REWRITTEN, 0)])
        await control.arm(PROFILE, REWRITTEN, old_image.descriptor)
        await control.commit_ok(PROFILE, (1 << trees) - 1)
        new_image = build_tree(
            new, geometry.leaf_size, geometry, bounds[(REWRITTEN, 1)], region=1, pipeline=REWRITTEN
        )
        assert not new_image.unplaced, (
            f"{len(new_image.unplaced)} of {size} rules left out of the rewritten tree"
        )

        keys = rulegen.hit_keys(base, 600, f"{self.seed}/base", PROFILE)
        keys += rulegen.hit_keys(old, 400, f"{self.seed}/old", PROFILE)
        keys += rulegen.hit_keys(new, 1200, f"{self.seed}/new", PROFILE)
        keys += rulegen.random_keys(200, f"{self.seed}/random", PROFILE)
        keys += rulegen.random_keys(100, f"{self.seed}/other", OTHER_PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw, chunk=64)
        await wait_cycles(self.dut, SETTLE)

        # the rewrite and its commit
        count = len(self.env.image.bursts)
        await write_image(self.env, new_image, OUTSTANDING)
        start = first_offer(self.env.image.bursts[count])
        await control.arm(PROFILE, REWRITTEN, new_image.descriptor)
        record = await control.commit_ok(PROFILE, 1 << REWRITTEN)
        check_commit_ack(record)
        point = record.b_cycle
        await wait_cycles(self.dut, 3 * LATENCY + SETTLE)
        await traffic.stop()
        await self.drain()

        # every key has its result, in order and at exactly L
        scoreboard = self.env.scoreboard
        check_every_latency(scoreboard)
        beats = self.env.keys.monitor.accepted
        received = self.env.results.monitor.received
        keys_taken = len(scoreboard.lane_accepts)
        drops = keys_taken - scoreboard.checked
        assert not scoreboard.empty_beats and keys_taken == 2 * beats, (
            f"{beats} beats carried {keys_taken} keys, expected two in each"
        )
        cycles = self.env.keys.monitor.cycles
        window = [cycle for cycle in cycles if start <= cycle <= point]
        faults = full_rate_faults(cycles, start, point + SETTLE)
        print(
            f"lanes_rewrite_beats={len(window)} lanes_rewrite_keys={2 * len(window)} "
            f"rewrite_cycles={point - start} "
            f"keys_per_cycle={2 * len(window) / max(1, point - start):.4f} "
            f"drops={drops} result_beats={received} "
            f"latency={sorted(scoreboard.latencies)}",
            flush=True,
        )
        assert drops == 0 and received == beats, f"{drops} keys without a result"
        assert not faults, (
            f"{len(faults)} windows of eight cycles without seven beats, first {faults[0]}"
        )
        assert switching_keys(self.reference, scoreboard.lane_accepts, point, LATENCY), (
            "no key near the commit point saw the rewritten tree"
        )
        await check_lane_counters(self, control)
        self.logger.info(
            f"rewritten tree of {size} rules: {len(self.env.image.bursts) - count} bursts, "
            f"{new_image.stats}"
        )
        start_cov = self.coverage_start
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], start_cov)
        coverage.require_bins("sk.key.window", [7], start_cov)
        coverage.require_bins("sk.lanes.pattern", ["both"], start_cov)
