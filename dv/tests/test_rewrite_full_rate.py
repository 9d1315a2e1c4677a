import pyuvm
from lanes_helpers import check_lane_counters
from skmodel import rulegen
from skmodel.builder import build_tree
from skmodel.refmodel import LATENCY
from update_helpers import check_commit_ack, check_every_latency, write_image

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control

# a live tree that fits its region whole, without catch-all rules, so keys outside it miss
LIVE_SET = "mix-small-1"
# a 4,096-rule set from three generated sets, renumbered into one ID range
REWRITE_SETS = (("acl-large-1", 0), ("acl6-large-2", 3000), ("mix-large-3", 6000))
REWRITE_RULES = 4096
OUTSTANDING = 4
SETTLE = 100
AFTER_COMMIT = 400


@pyuvm.test()
class RewriteFullRate(SkBaseTest):
    """Mixed IPv4 and IPv6 keys in every lane at seven beats in every eight cycles while
    a 4,096-rule tree image is written through the image port and committed: no beat
    refused a slot, no key without its result, and every result exactly L cycles
    after its key."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        rules = self.parameters["RULES"]
        live = rulegen.generate(LIVE_SET, id_space=rules, catch_all=False)
        geometry = self.reference.geometry
        image = build_tree(live, geometry.leaf_size, geometry, bounds[0], region=0, pipeline=0)
        assert not image.unplaced, f"{len(image.unplaced)} live rules did not fit the tree"
        await write_image(self.env, image, OUTSTANDING)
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
        rewrite = build_tree(pairs, geometry.leaf_size, geometry, bounds[1], region=1, pipeline=0)
        assert not rewrite.unplaced, f"{len(rewrite.unplaced)} rules did not fit the tree"

        pool = rulegen.hit_keys(live, 600, self.seed) + rulegen.hit_keys(pairs, 600, self.seed + 1)
        pool += rulegen.random_keys(300, self.seed + 2)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, SETTLE)

        # the rewrite and its commit
        start = cycle_now()
        await write_image(self.env, rewrite, OUTSTANDING)
        await control.arm(0, 0, rewrite.descriptor)
        record = await control.commit_ok(0, 0b1)
        check_commit_ack(record)
        await wait_cycles(self.dut, AFTER_COMMIT)
        end = cycle_now()
        await traffic.stop()
        await self.drain()

        # every key of every beat has its result, in order and at exactly L
        scoreboard = self.env.scoreboard
        check_every_latency(scoreboard)
        beats = self.env.keys.monitor.accepted
        received = self.env.results.monitor.received
        keys = len(scoreboard.lane_accepts)
        drops = keys - scoreboard.checked
        assert not scoreboard.empty_beats and keys == self.lanes * beats, (
            f"{beats} beats carried {keys} keys, expected {self.lanes} in each"
        )
        window = [cycle for cycle in self.env.keys.monitor.cycles if start <= cycle <= end]
        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        print(
            f"rewrite_beats={len(window)} rewrite_keys={self.lanes * len(window)} "
            f"rewrite_cycles={end - start} drops={drops} result_beats={received} "
            f"latency={sorted(scoreboard.latencies)}",
            flush=True,
        )
        assert drops == 0 and received == beats, f"{drops} keys without a result"
        assert not faults, (
            f"{len(faults)} windows of eight cycles without seven beats, first {faults[0]}"
        )
        assert switching_keys(self.reference, scoreboard.lane_accepts, record.b_cycle, LATENCY), (
            "no key near the commit point saw the rewritten tree"
        )
        await check_lane_counters(self, control)
        self.logger.info(f"{end - start} cycles at full load across the rewrite and its commit")
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], self.coverage_start)
        coverage.require_bins("sk.key.window", [7], self.coverage_start)
        if self.lanes > 1:
            coverage.require_bins("sk.lanes.pattern", ["both"], self.coverage_start)
