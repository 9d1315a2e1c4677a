from collections import Counter

import pyuvm
from lanes_helpers import BeatTraffic, check_lane_counters
from route_helpers import NextHopCheck, miss_keys, searcher
from route_helpers import hit_keys as route_hit_keys
from skmodel import rulegen

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

ROUTING = 0
ROUTE_ONLY = 1
PLAIN = 2
TABLE_V4 = 0
TABLE_V6 = 1
# profile: (IPv4 table, IPv6 table)
SELECTS = {ROUTING: (TABLE_V4, TABLE_V6), ROUTE_ONLY: (TABLE_V4, None)}
NEXT_HOPS = {ROUTING: 0xD100, ROUTE_ONLY: 0xD101, PLAIN: 0xD102}
FAIL_NEXT_HOP = 0xFA12
ACL_SET = "acl-small-61"
ROUTES_V4 = 240
ROUTES_V6 = 160
PHASE = 500
UPDATE_SEED = 7


@pyuvm.test()
class LanesRoute(SkBaseTest):
    """Route lookup in both lanes: an IPv4 and an IPv6 table without default routes,
    a profile with both beside its rule tree, a profile with routes only for IPv4
    and a profile that does not route. Keys of both families, hits
    and misses, go in both lanes at full load, and the IPv4 table is updated and
    route-committed under traffic. Every result is checked against the model, and
    every next hop against a plain longest-prefix search of the key's family
    (2 trees)."""

    async def body(self):
        assert self.lanes == 2, "the test is set for two lanes"
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        last = self.parameters["TREES"] - 1
        assert last == 1, "the test is set for two tree pipelines"

        # one copy of a rule tree in pipeline 0 for each profile that has one
        pairs = rulegen.generate(ACL_SET, id_space=rules)
        trees = {}
        for region, profile in enumerate((ROUTING, PLAIN)):
            bounds = control.region_bounds(0, region, 3)
            await control.set_bounds(0, region, bounds)
            trees[profile] = await control.load_tree(pairs, 0, region, bounds)

        # route tables in the last pipeline, one region spare for the update
        tables = {
            TABLE_V4: rulegen.route_set(
                self.seed, "ipv4", ROUTES_V4, default_route=False, id_space=rules
            ),
            TABLE_V6: rulegen.route_set(
                self.seed, "ipv6", ROUTES_V6, default_route=False, id_space=rules,
                first_id=ROUTES_V4,
            ),
        }
        update = rulegen.route_set(
            self.seed + UPDATE_SEED, "ipv4", ROUTES_V4, id_space=rules, first_id=1000
        )
        route_bounds = [control.region_bounds(last, region, 3) for region in range(3)]
        for region in range(3):
            await control.set_bounds(last, region, route_bounds[region])
        self.versions = {}
        for table, entries in tables.items():
            image = await control.load_route_table(entries, table, route_bounds[table])
            await control.arm_route(table, image.descriptor)
            record = await control.commit_route_ok(table)
            family = "ipv4" if table == TABLE_V4 else "ipv6"
            self.versions[table] = [(record.b_cycle, searcher(entries, family))]

        for profile, hop in NEXT_HOPS.items():
            await control.default_next_hop(profile, hop)
        await control.fail_next_hop(FAIL_NEXT_HOP)
        for profile, (v4, v6) in SELECTS.items():
            await control.route_select(profile, v4, v6)
        for profile in (ROUTING, PLAIN):
            await control.arm(profile, 0, trees[profile].descriptor)
            await control.commit_ok(profile, 0b1)
        await control.commit_ok(ROUTE_ONLY, 0, spill=True)

        check = NextHopCheck(self.env.scoreboard, self.routes)
        lanes_seen = Counter()
        self.env.scoreboard.listeners.append(
            lambda accept, beat, expected, actual: lanes_seen.update(
                [(accept.lane, "ipv4" if accept.key.ipv4 else "ipv6", expected["route_hit"])]
            )
        )

        keys = []
        for profile in (ROUTING, ROUTE_ONLY, PLAIN):
            for family, table in (("ipv4", TABLE_V4), ("ipv6", TABLE_V6)):
                entries = tables[table]
                keys += route_hit_keys(entries, 150, f"{self.seed}/{profile}", profile, family)
                keys += miss_keys(entries, 60, f"{self.seed}/{profile}/m", profile, family)
                keys += route_hit_keys(update, 60, f"{self.seed}/{profile}/u", profile, "ipv4")
        keys += rulegen.hit_keys(pairs, 200, self.seed, ROUTING)
        keys += [
            key.replace(profile=self.rng.randrange(self.parameters["PROFILES"], 64))
            for key in rulegen.random_keys(40, f"{self.seed}/bad")
        ]

        def make_beats(count):
            return [[self.rng.choice(keys), self.rng.choice(keys)] for _ in range(count)]

        traffic = BeatTraffic(self, make_beats).start()
        await wait_cycles(self.dut, PHASE)

        # hitless update of the IPv4 table under traffic
        image = await control.load_route_table(update, 2, route_bounds[2])
        await control.arm_route(TABLE_V4, image.descriptor)
        record = await control.commit_route_ok(TABLE_V4)
        self.versions[TABLE_V4].append((record.b_cycle, searcher(update, "ipv4")))
        await wait_cycles(self.dut, PHASE)
        await traffic.stop()
        await self.drain()

        await check_lane_counters(self, control)
        check.verify({
            (ROUTING, "ipv4", "hit"): 50,
            (ROUTING, "ipv4", "miss"): 20,
            (ROUTING, "ipv6", "hit"): 50,
            (ROUTING, "ipv6", "miss"): 20,
            (ROUTE_ONLY, "ipv4", "hit"): 50,
            (ROUTE_ONLY, "ipv6", "miss"): 50,
            (PLAIN, "ipv4", "miss"): 50,
        })
        missing = [
            (lane, family, hit)
            for lane in (0, 1)
            for family in ("ipv4", "ipv6")
            for hit in (0, 1)
            if lanes_seen[(lane, family, hit)] < 20
        ]
        assert not missing, f"too few route results of these lanes and families: {missing}"
        start = self.coverage_start
        coverage.require_bins(
            "sk.route.result",
            ["route_hit_ipv4", "route_hit_ipv6", "route_miss_ipv4", "route_miss_ipv6"],
            start,
        )
        coverage.require_bins("sk.lanes.pattern", ["both"], start)

    def routes(self, key, cycle):
        """(longest-prefix search or None, default next hop) of a key, from the
        test's own record of selects and route commits."""
        profile = key.profile
        if profile >= self.parameters["PROFILES"]:
            return None, FAIL_NEXT_HOP
        table = SELECTS.get(profile, (None, None))[0 if key.ipv4 else 1]
        if table is None:
            return None, NEXT_HOPS[profile]
        search = None
        for start, version in self.versions[table]:
            if start <= cycle:
                search = version
        return search, NEXT_HOPS[profile]
