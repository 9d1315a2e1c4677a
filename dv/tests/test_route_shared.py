import bisect

import pyuvm
from route_helpers import (
    MappedSearch,
    NextHopCheck,
    check_route_counters,
    full_rate,
    hit_keys,
    load_table,
    mapped_form,
    other_hops,
    route_region,
)
from skmodel import lpm, rulegen
from skmodel.refmodel import LATENCY

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

SHARED = 2
OTHER = 3
# (IPv4 table, IPv6 table) of each profile: every profile selects the shared
# table through one family
SELECTS = {0: (SHARED, None), 1: (SHARED, OTHER), 2: (None, SHARED), 3: (OTHER, SHARED)}
DEFAULT_HOPS = {profile: 0x0E00 | profile for profile in SELECTS}
SLOTS = 4
ROUTES = 150
OFFSETS = (-2, -1, 0, 1)
MAX_COMMITS = 48
POOL = 400
# one key in this many walks the other table, which no commit changes
OTHER_SHARE = 10


@pyuvm.test()
class RouteShared(SkBaseTest):
    """One route table selected by four profiles, two through their IPv4 select
    and two through their IPv6 select, swapped by route commits under traffic at
    seven keys in eight cycles. Keys of every selecting profile accepted two
    cycles before, one before, in and after each commit point see the old table
    before it and the new table from it on."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        assert self.parameters["PROFILES"] >= len(SELECTS), "four selecting profiles are needed"

        # both versions of the shared table hold the same prefixes with other next hops
        ipv4 = rulegen.route_set(
            self.seed, "ipv4", ROUTES, default_route=False, id_space=rules, first_id=0
        )
        ipv6 = rulegen.route_set(
            self.seed, "ipv6", ROUTES, default_route=False, id_space=rules, first_id=ROUTES
        )
        first = ipv4 + ipv6
        versions = [first, other_hops(first, f"{self.seed}/hops")]
        other = rulegen.route_set(
            self.seed, "ipv6", ROUTES, default_route=True, id_space=rules, first_id=2 * ROUTES
        )
        self.images = []
        for region, entries in enumerate(versions):
            bounds = await route_region(control, region, region, SLOTS)
            self.images.append(await control.load_route_table(entries, region, bounds))
        await control.arm_route(SHARED, self.images[0].descriptor)
        record = await control.commit_route_ok(SHARED)
        bounds = await route_region(control, 2, 2, SLOTS)
        await load_table(control, OTHER, other, 2, bounds)

        for profile, (ipv4_table, ipv6_table) in SELECTS.items():
            await control.route_select(profile, ipv4_table=ipv4_table, ipv6_table=ipv6_table)
            await control.default_next_hop(profile, DEFAULT_HOPS[profile])
            await control.commit_ok(profile, 0, spill=True)

        # longest-prefix searches of each version and of the other table
        self.searches = [MappedSearch(entries) for entries in versions]
        other_search = MappedSearch(other)
        self.points = [record.b_cycle]
        self.current = [0]

        def routes(key, cycle):
            table = SELECTS[key.profile][0 if key.ipv4 else 1]
            if table is None:
                return None, DEFAULT_HOPS[key.profile]
            if table == OTHER:
                return other_search, DEFAULT_HOPS[key.profile]
            version = self.current[bisect.bisect_right(self.points, cycle) - 1]
            return self.searches[version], DEFAULT_HOPS[key.profile]

        check = NextHopCheck(self.env.scoreboard, routes)

        # keys that hit the shared table, so every one tells its versions apart
        switching = []
        steady = []
        for profile, (ipv4_table, ipv6_table) in SELECTS.items():
            seed = f"{self.seed}/{profile}"
            if ipv4_table == SHARED:
                switching += hit_keys(ipv4, POOL, f"{seed}/4", profile, "ipv4")
            else:
                steady += rulegen.route_keys(ipv4, POOL // 4, f"{seed}/4", profile, "ipv4")
            if ipv6_table == SHARED:
                switching += hit_keys(ipv6, POOL // 2, f"{seed}/6", profile, "ipv6")
                switching += mapped_form(hit_keys(ipv4, POOL // 2, f"{seed}/m", profile, "ipv4"))
            else:
                steady += rulegen.route_keys(other, POOL // 4, f"{seed}/6", profile, "ipv6")

        def draw():
            if self.rng.randrange(OTHER_SHARE) == 0:
                return self.rng.choice(steady)
            return self.rng.choice(switching)

        seen = await full_rate(self, draw, self.commits(), settle=LATENCY)
        await self.drain()

        self.logger.info(f"{len(self.points) - 1} route commits under traffic")
        missing = [
            (profile, offset)
            for profile in SELECTS
            for offset in OFFSETS
            if (profile, offset) not in seen
        ]
        assert not missing, (
            f"no key of the shared table accepted at these (profile, offset) pairs around "
            f"{len(self.points) - 1} commit points: {missing}"
        )
        wanted = {}
        for profile, (ipv4_table, _) in SELECTS.items():
            wanted[(profile, "ipv4" if ipv4_table == SHARED else "ipv6", "hit")] = POOL // 4
        check.verify(wanted)
        await check_route_counters(control, self.env.scoreboard)
        coverage.require_bins("sk.route.commit", ["okay"], self.coverage_start)

    async def commits(self):
        """Route commits that swap the shared table until keys of every selecting
        profile met every offset from a commit point; returns the pairs met."""
        seen = set()
        for index in range(1, MAX_COMMITS + 1):
            version = index % 2
            await self.control.arm_route(SHARED, self.images[version].descriptor)
            await wait_cycles(self.dut, self.rng.randrange(8))
            record = await self.control.commit_route_ok(SHARED)
            self.points.append(record.b_cycle)
            self.current.append(version)

            # the retired region drains before the next commit names it
            await wait_cycles(self.dut, LATENCY + 8)
            seen |= self.offsets_met(record.b_cycle)
            if len(seen) == len(SELECTS) * len(OFFSETS):
                break
        return seen

    def offsets_met(self, point):
        met = set()
        for accept in reversed(self.env.scoreboard.accepted):
            offset = accept.cycle - point
            if offset < OFFSETS[0]:
                break
            key = accept.key
            if offset in OFFSETS and SELECTS[key.profile][0 if key.ipv4 else 1] == SHARED:
                family, address = lpm.key_address(key)
                before = self.searches[self.current[-2]].lookup(family, address)
                after = self.searches[self.current[-1]].lookup(family, address)
                if before != after:
                    met.add((key.profile, offset))
        return met
