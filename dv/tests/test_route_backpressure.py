import pyuvm
from route_helpers import (
    MappedSearch,
    NextHopCheck,
    check_route_counters,
    family_tables,
    full_rate,
    load_table,
    mapped_form,
    route_region,
)
from skmodel import rulegen
from skmodel.builder import build_profile
from skmodel.fields import SpillEntry
from skmodel.geometry import even_bounds
from skmodel.refmodel import LATENCY

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.result_agent import always_ready, random_ready, stalled_between

IPV4_TABLE = 0
IPV6_TABLE = 1
ROUTED = 0
UNROUTED = 1
DEFAULT_HOPS = {ROUTED: 0x0B00, UNROUTED: 0x0B01}
FAIL_HOP = 0x0BAD
ROUTES = 400
SLOTS = 4
ACL_SETS = {ROUTED: "mix-small-51", UNROUTED: "mix-small-52"}
POOL = 500
BAD_KEYS = 20
# (cycles, ready pattern or None for a stall of that length) in order
PHASES = (
    (100, "ready"),
    (600, 0.5),
    (45, None),
    (150, "ready"),
    (400, 0.8),
    (12, None),
    (60, "ready"),
    (250, None),
    (300, "ready"),
    (400, 0.3),
    (100, "ready"),
)
# results whose route fields differ from the ones before them, so that a slip of
# the sideband against its result would show
CHANGES_LEAST = 0.5


@pyuvm.test()
class RouteBackpressure(SkBaseTest):
    """Routed keys at the full admission rate against random back-pressure and
    stalls of 12, 45 and 250 cycles: TDATA and TUSER of every result in order,
    and exact latency for every key whose result found the port ready."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        trees = self.parameters["TREES"]
        profiles = self.parameters["PROFILES"]
        assert trees >= 2, "the routed profile keeps its rule tree out of the last pipeline"

        # route tables
        tables = family_tables(self.seed, ROUTES, rules, IPV4_TABLE, IPV6_TABLE)
        for table, entries in tables.items():
            bounds = await route_region(control, table, table, SLOTS)
            await load_table(control, table, entries, table, bounds)

        # rule trees: the routed profile in pipeline 0, the other one over every pipeline
        acl = {profile: rulegen.generate(ACL_SETS[profile], id_space=rules) for profile in ACL_SETS}
        bounds = {}
        for region in (SLOTS - 2, SLOTS - 1):
            for pipeline in range(trees):
                bounds[(pipeline, region)] = even_bounds(geometry, pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])
        region = SLOTS - 1
        routed = await control.load_tree(acl[ROUTED], 0, region, bounds[(0, region)])
        await control.arm(ROUTED, 0, routed.descriptor)
        region = SLOTS - 2
        unrouted = build_profile(
            acl[UNROUTED],
            geometry,
            [bounds[(pipeline, region)] for pipeline in range(trees)],
            [region] * trees,
            spill_limit=self.parameters["SPILL"],
        )
        for pipeline, tree in enumerate(unrouted.trees):
            await control.write_image(tree)
            await control.arm(UNROUTED, pipeline, tree.descriptor)
        for entry, (rule, action) in enumerate(unrouted.spill):
            await control.load_spill(entry, UNROUTED, SpillEntry(rule, action))

        await control.fail_next_hop(FAIL_HOP)
        await control.route_select(ROUTED, ipv4_table=IPV4_TABLE, ipv6_table=IPV6_TABLE)
        for profile, hop in DEFAULT_HOPS.items():
            await control.default_next_hop(profile, hop)
        await control.commit_ok(ROUTED, 0b1)
        await control.commit_ok(UNROUTED, (1 << trees) - 1, spill=True)

        searches = {1: MappedSearch(tables[IPV4_TABLE]), 0: MappedSearch(tables[IPV6_TABLE])}

        def routes(key, cycle):
            if key.profile == ROUTED:
                return searches[key.ipv4], DEFAULT_HOPS[ROUTED]
            if key.profile == UNROUTED:
                return None, DEFAULT_HOPS[UNROUTED]
            return None

        check = NextHopCheck(self.env.scoreboard, routes)
        sidebands = []
        self.env.scoreboard.listeners.append(
            lambda accept, beat, expected, actual: sidebands.append(
                (expected["route_hit"], expected["route_id"], expected["next_hop"])
            )
        )

        seed = self.seed
        pool = rulegen.route_keys(tables[IPV4_TABLE], POOL, f"{seed}/4", ROUTED, "ipv4")
        pool += rulegen.route_keys(tables[IPV6_TABLE], POOL, f"{seed}/6", ROUTED, "ipv6")
        pool += mapped_form(
            rulegen.route_keys(tables[IPV4_TABLE], POOL // 4, f"{seed}/m", ROUTED, "ipv4")
        )
        pool += rulegen.hit_keys(acl[ROUTED], POOL // 4, f"{seed}/acl", ROUTED)
        pool += rulegen.key_mix(acl[UNROUTED], unrouted.trees, POOL // 2, f"{seed}/other", UNROUTED)
        for index, key in enumerate(rulegen.random_keys(BAD_KEYS, f"{seed}/bad")):
            pool.append(key.replace(profile=profiles + index % (64 - profiles)))

        await full_rate(self, lambda: self.rng.choice(pool), self.stalls(), check=False)
        self.env.results.ready.pattern = always_ready
        await self.drain()

        scoreboard = self.env.scoreboard
        assert scoreboard.checked == len(scoreboard.accepted), "a result is missing"
        assert scoreboard.exact_latency > POOL, f"only {scoreboard.exact_latency} results at L"
        changes = sum(1 for before, after in zip(sidebands, sidebands[1:]) if before != after)
        assert changes >= CHANGES_LEAST * len(sidebands), (
            f"route fields changed between neighbouring results only {changes} times in "
            f"{len(sidebands)}"
        )
        check.verify({(ROUTED, "ipv4", "hit"): 200, (ROUTED, "ipv6", "hit"): 200})
        await check_route_counters(control, scoreboard)

        start = self.coverage_start
        stalls = [(1, 1), (2, 7), (8, 39), (40, 199), (200, 1 << 30)]
        coverage.require_bins("sk.result.stall", stalls, start)
        coverage.require_bins("sk.result.latency", ["exact", "after_stall"], start)
        coverage.require_bins("sk.route.result", coverage.ROUTE_RESULTS, start)

    async def stalls(self):
        ready = self.env.results.ready
        for index, (cycles, pattern) in enumerate(PHASES):
            start = cycle_now() + 2
            if pattern is None:
                ready.pattern = stalled_between(start, start + cycles - 1)
            elif pattern == "ready":
                ready.pattern = always_ready
            else:
                ready.pattern = random_ready(pattern, f"{self.seed}/{index}")
            await wait_cycles(self.dut, cycles)
        ready.pattern = always_ready
        await wait_cycles(self.dut, 2 * LATENCY)
