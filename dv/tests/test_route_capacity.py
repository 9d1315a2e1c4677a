import bisect

import pyuvm
from route_helpers import (
    MappedSearch,
    NextHopCheck,
    check_full_rate,
    hit_keys,
    load_table,
    mapped_form,
    packed_routes,
    route_region,
)
from skmodel.fields import TARGET_LEAF
from skmodel.refmodel import LATENCY

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

TABLE = 0
PROFILE = 0
DEFAULT_HOP = 0x0C0C
# entries of one table that can be updated hitlessly, from the route capacity
# table of the interface specification, by (TREES, RULES)
CAPACITY = {
    (4, 32768): 8192,
    (4, 4096): 1024,
    (1, 32768): 32768,
    (2, 32768): 16384,
    (3, 32768): 8192,
    (1, 1024): 1024,
    (1, 2048): 2048,
    (2, 2048): 1024,
    (4, 1024): 256,
}
POOL = 600
SETTLE = 300
# past this many entries the keys run at a fraction of the full rate while the
# second table is written, because every key costs a search of the whole table
LARGE = 2048
SLOW_RATE = 0.05


@pyuvm.test()
class RouteCapacity(SkBaseTest):
    """A route table that fills the route capacity of the configuration, then a
    second full table written into the other half of the last pipeline while keys
    run, and a route commit that swaps them."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        trees = self.parameters["TREES"]
        capacity = CAPACITY[(trees, self.parameters["RULES"])]
        leaf_size = self.parameters["LEAF_SIZE"]

        # two regions, each half of every memory of the last pipeline
        bounds = [await route_region(control, region, region, 2) for region in (0, 1)]
        slots = bounds[0].rows(TARGET_LEAF) * leaf_size
        assert slots == capacity, f"half the last pipeline holds {slots} slots, capacity {capacity}"

        # an IPv4 table, then an IPv6 table with the same route IDs
        tables = [
            packed_routes("ipv4", capacity, leaf_size, f"{self.seed}/a"),
            packed_routes("ipv6", capacity, leaf_size, f"{self.seed}/b"),
        ]
        start = cycle_now()
        first, record = await load_table(control, TABLE, tables[0], 0, bounds[0])
        elapsed = cycle_now() - start
        self.logger.info(f"first table of {capacity} routes written in {elapsed} cycles")
        self.check_fill(first, capacity)
        await control.route_select(PROFILE, ipv4_table=TABLE, ipv6_table=TABLE)
        await control.default_next_hop(PROFILE, DEFAULT_HOP)
        await control.commit_ok(PROFILE, 0, spill=True)

        searches = [MappedSearch(entries) for entries in tables]
        points = [record.b_cycle]

        def routes(key, cycle):
            return searches[bisect.bisect_right(points, cycle) - 1], DEFAULT_HOP

        check = NextHopCheck(self.env.scoreboard, routes)
        seed = self.seed
        pool = hit_keys(tables[0], POOL, f"{seed}/4", PROFILE, "ipv4")
        pool += mapped_form(hit_keys(tables[0], POOL // 4, f"{seed}/m", PROFILE, "ipv4"))
        pool += hit_keys(tables[1], POOL, f"{seed}/6", PROFILE, "ipv6")

        # second table under traffic, then the route commit at the full rate
        large = capacity > LARGE
        if large:
            self.env.keys.driver.set_rate(SLOW_RATE, seed)
        first_key = len(self.env.keys.monitor.cycles)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        start = cycle_now()
        second = await control.load_route_table(tables[1], 1, bounds[1])
        elapsed = cycle_now() - start
        self.logger.info(f"second table written under traffic in {elapsed} cycles")
        self.check_fill(second, capacity)
        self.env.keys.driver.set_rate(1.0, seed)
        await wait_cycles(self.dut, 2 * LATENCY)
        if large:
            first_key = len(self.env.keys.monitor.cycles)
        await control.arm_route(TABLE, second.descriptor)
        record = await control.commit_route_ok(TABLE)
        points.append(record.b_cycle)
        await wait_cycles(self.dut, SETTLE)
        await traffic.stop()
        check_full_rate(self, first_key)
        await self.drain()

        self.check_switch(record.b_cycle)
        check.verify({(PROFILE, "ipv4", "hit"): 50, (PROFILE, "ipv6", "hit"): 50})
        coverage.require_bins("sk.route.commit", ["okay"], self.coverage_start)
        coverage.require_bins(
            "sk.route.result", ["route_hit_ipv4", "route_hit_ipv6", "route_miss_ipv4"],
            self.coverage_start,
        )

    def check_fill(self, image, capacity):
        assert not image.unplaced, f"{len(image.unplaced)} routes left out of the table"
        assert len(image.rules) == capacity, f"{len(image.rules)} routes placed of {capacity}"
        used = len([row for target, row in image.memory if target == TARGET_LEAF])
        assert used == capacity, f"the table takes {used} leaf slots, capacity {capacity}"

    def check_switch(self, point):
        """Keys on either side of the commit point hit the table they should."""
        model = self.reference.model
        before = after = 0
        for accept in self.env.scoreboard.accepted:
            route = model.route_search(accept.key, accept.cycle)
            if route is None:
                continue
            if accept.cycle < point and accept.key.ipv4:
                before += 1
            elif accept.cycle >= point and not accept.key.ipv4:
                after += 1
        assert before > 50 and after > 50, (
            f"{before} keys hit the first table before the commit point and {after} the second "
            "after it"
        )
