import pyuvm
from skmodel import rulegen
from skmodel.builder import linear_search

from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SET = "acl-small-111"
HOT_RULES = 3
SNAPSHOTS = 5


@pyuvm.test()
class StatsBackToBack(SkBaseTest):
    """Hits on one rule in every admitted cycle, with snapshot-and-clear commands taken
    while they run, lose and double-count nothing."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        bounds = self.control.region_bounds(0, 0, 2)
        await self.control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = await self.control.load_tree(pairs, 0, 0, bounds)
        await self.control.arm(0, 0, image.descriptor)
        await self.control.commit_ok(0, 0b1)

        # keys whose winner is one of a few hot rules
        winners = {}
        for key in rulegen.hit_keys(pairs, 3000, self.seed):
            rule, _ = linear_search(image.rules, key)
            winners.setdefault(rule.rule_id, []).append(key)
        hot = sorted(winners, key=lambda rule_id: -len(winners[rule_id]))[:HOT_RULES]
        one = winners[hot[0]]
        await self.send_keys([(key, key.to_int()) for key in self.rng.choices(one, k=400)])
        await self.drain()
        await self.compare(hot[0], self.expected(hot[0]))

        # snapshots taken while hits run on the same rules
        pool = [key for rule_id in hot for key in winners[rule_id]]
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        taken = {rule_id: [0, 0] for rule_id in hot}
        for index in range(SNAPSHOTS):
            await wait_cycles(self.dut, 150)
            for rule_id in hot:
                packets, octets, _, _ = await self.control.snapshot(rule_id)
                taken[rule_id][0] += packets
                taken[rule_id][1] += octets
        await traffic.stop()
        await self.drain()
        for rule_id in hot:
            packets, octets, _, _ = await self.control.snapshot(rule_id)
            total = self.expected(rule_id)
            assert (
                taken[rule_id][0] + packets == total[0]
            ), f"rule {rule_id}: {taken[rule_id][0] + packets} packets in snapshots, {total[0]} hits"
            assert taken[rule_id][1] + octets == total[1], f"rule {rule_id}: byte counts differ"

    def expected(self, rule_id):
        return self.reference.model.statistics.snapshot(rule_id)

    async def compare(self, rule_id, expected):
        actual = await self.control.snapshot(rule_id)
        assert actual == expected, f"rule {rule_id}: snapshot {actual}, expected {expected}"
