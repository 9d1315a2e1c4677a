from collections import Counter

import pyuvm
from route_helpers import (
    NextHopCheck,
    check_route_counters,
    directed_routes,
    hit_keys,
    load_table,
    mapped_form,
    merge_routes,
    miss_keys,
    route_region,
    searcher,
    send_full_rate,
)
from skmodel import rulegen
from skmodel.builder import build_profile
from skmodel.fields import Key, SpillEntry
from skmodel.geometry import even_bounds

from env import coverage
from env.base_test import SkBaseTest
from env.control import Control

IPV4_TABLE = 0
IPV6_TABLE = 1
# profile 0 routes both families, profile 1 only IPv6, profile 2 none
BOTH = 0
IPV6_ONLY = 1
UNROUTED = 2
DEFAULT_HOPS = {BOTH: 0x0D00, IPV6_ONLY: 0x0D01, UNROUTED: 0x0D02}
FAIL_HOP = 0x0FA1
ACL_SETS = {BOTH: "fw-small-31", IPV6_ONLY: "acl6-small-32", UNROUTED: "mix-small-33"}
SLOTS = 4
ROUTES = 300

TEN = 0x0A000000
DOCUMENTATION = 0xC0000201
MAPPED = 0xFFFF << 32
# the failing case of the design review: ::/0 to hop 7 beside 10.0.0.0/8 to hop 4
IPV4_DIRECTED = ((TEN, 8, 4),)
IPV6_DIRECTED = (
    (0, 0, 7),
    (0, 8, 8),
    (MAPPED | TEN, 104, 0x68),
)

HITS = 250
MISSES = 150
OTHER_KEYS = 100
ACL_KEYS = 60
BAD_KEYS = 30
STATISTICS_ROUTES = 3
LEAST = {
    (BOTH, "ipv4", "hit"): 150,
    (BOTH, "ipv4", "miss"): 100,
    (BOTH, "ipv6", "hit"): 400,
    (IPV6_ONLY, "ipv4", "miss"): 80,
    (IPV6_ONLY, "ipv6", "hit"): 80,
    (UNROUTED, "ipv4", "miss"): 40,
    (UNROUTED, "ipv6", "miss"): 40,
}


@pyuvm.test()
class RouteFamilies(SkBaseTest):
    """An IPv4 table without a default route and an IPv6 table with ::/0 and short
    prefixes, selected by one profile: IPv4 keys that match no IPv4 route get the
    profile's default next hop, IPv6 keys inside ::ffff:0:0/96 take the IPv6
    table, and every next hop agrees with a longest-prefix search of the key's
    own family."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        profiles = self.parameters["PROFILES"]
        trees = self.parameters["TREES"]
        assert trees >= 2, "the routing profiles keep their rule trees out of the last pipeline"
        assert profiles > UNROUTED + 1, "bad keys need a profile number past the last"

        # route tables in regions 0 and 1 of the last pipeline
        documentation = Key(dst_addr=DOCUMENTATION, ipv4=1)
        generated = rulegen.route_set(
            self.seed, "ipv4", ROUTES, default_route=False, host_routes=True,
            id_space=rules, first_id=0,
        )
        table4 = merge_routes(
            [pair for pair in generated if not pair[0].matches(documentation)],
            directed_routes("ipv4", IPV4_DIRECTED, ROUTES),
        )
        table6 = merge_routes(
            rulegen.route_set(
                self.seed, "ipv6", ROUTES, default_route=True, host_routes=True,
                id_space=rules, first_id=2 * ROUTES,
            ),
            directed_routes("ipv6", IPV6_DIRECTED, 3 * ROUTES),
        )
        assert all(rule.dst_len > 96 for rule, _ in table4), "the IPv4 table holds a default route"
        for table, entries, region in ((IPV4_TABLE, table4, 0), (IPV6_TABLE, table6, 1)):
            bounds = await route_region(control, region, region, SLOTS)
            await load_table(control, table, entries, region, bounds)

        # rule trees: the routing profiles in pipeline 0, the other one everywhere
        acl = {}
        for profile in (BOTH, IPV6_ONLY):
            bounds = even_bounds(geometry, 0, profile, SLOTS)
            await control.set_bounds(0, profile, bounds)
            acl[profile] = rulegen.generate(ACL_SETS[profile], id_space=rules, catch_all=False)
            image = await control.load_tree(acl[profile], 0, profile, bounds)
            await control.arm(profile, 0, image.descriptor)
        region = UNROUTED
        bounds = [even_bounds(geometry, pipeline, region, SLOTS) for pipeline in range(trees)]
        for pipeline in range(trees):
            await control.set_bounds(pipeline, region, bounds[pipeline])
        acl[UNROUTED] = rulegen.generate(ACL_SETS[UNROUTED], id_space=rules)
        unrouted = build_profile(
            acl[UNROUTED], geometry, bounds, [region] * trees, spill_limit=self.parameters["SPILL"]
        )
        for pipeline, tree in enumerate(unrouted.trees):
            await control.write_image(tree)
            await control.arm(UNROUTED, pipeline, tree.descriptor)
        for entry, (rule, action) in enumerate(unrouted.spill):
            await control.load_spill(entry, UNROUTED, SpillEntry(rule, action))

        # route selects and next hops, made current by each profile's commit
        await control.fail_next_hop(FAIL_HOP)
        await control.route_select(BOTH, ipv4_table=IPV4_TABLE, ipv6_table=IPV6_TABLE)
        await control.route_select(IPV6_ONLY, ipv6_table=IPV6_TABLE)
        for profile, hop in DEFAULT_HOPS.items():
            await control.default_next_hop(profile, hop)
        await control.commit_ok(BOTH, 0b1)
        await control.commit_ok(IPV6_ONLY, 0b1)
        await control.commit_ok(UNROUTED, (1 << trees) - 1, spill=True)

        searches = {
            (BOTH, 1): searcher(table4, "ipv4"),
            (BOTH, 0): searcher(table6, "ipv6"),
            (IPV6_ONLY, 0): searcher(table6, "ipv6"),
        }

        def routes(key, cycle):
            if key.profile not in DEFAULT_HOPS:
                return None
            return searches.get((key.profile, key.ipv4)), DEFAULT_HOPS[key.profile]

        check = NextHopCheck(self.env.scoreboard, routes)

        keys = self.route_keys(table4, table6, acl, unrouted, profiles)
        self.rng.shuffle(keys)
        await send_full_rate(self, keys)
        await self.drain()

        self.logger.info(f"next hops checked by longest prefix: {dict(check.counts)}")
        check.verify(LEAST)
        mapped = [
            accept
            for accept in self.env.scoreboard.accepted
            if accept.key.profile == BOTH and not accept.key.ipv4
            and accept.key.dst_addr >> 32 == MAPPED >> 32
        ]
        assert len(mapped) >= HITS, f"only {len(mapped)} IPv6 keys inside ::ffff:0:0/96"
        await check_route_counters(control, self.env.scoreboard)
        await self.check_statistics()

        start = self.coverage_start
        # the IPv6 table holds ::/0, so its misses are left to the other route tests
        coverage.require_bins(
            "sk.route.result", ["route_hit_ipv4", "route_hit_ipv6", "route_miss_ipv4"], start
        )
        coverage.require_bins("sk.route.walk", ["cuts_only", "splits"], start)
        coverage.require_bins("sk.result.kind", ["hit", "spill_hit", "miss", "err_bad_key"], start)

    async def check_statistics(self):
        """The route IDs that won most often, and never as rule IDs, count nothing."""
        winners = Counter()
        rule_ids = set()
        for accept in self.env.scoreboard.accepted:
            result = self.reference.model.classify(accept.key, accept.cycle)
            if result.route_hit:
                winners[result.route_id] += 1
            if result.hit:
                rule_ids.add(result.rule_id)
        routes = [route_id for route_id, _ in winners.most_common() if route_id not in rule_ids]
        assert len(routes) >= STATISTICS_ROUTES, "too few route IDs that no rule hit"
        for route_id in routes[:STATISTICS_ROUTES]:
            expected = self.reference.model.statistics.snapshot(route_id)
            actual = await self.control.snapshot(route_id)
            assert actual == expected, (
                f"statistics of ID {route_id}, a route winner {winners[route_id]} times, "
                f"{actual}, expected {expected}"
            )

    def route_keys(self, table4, table6, acl, unrouted, profiles):
        seed = self.seed
        keys = hit_keys(table4, HITS, f"{seed}/hit4", BOTH, "ipv4")
        keys += miss_keys(table4, MISSES, f"{seed}/miss4", BOTH, "ipv4")
        keys += rulegen.route_keys(table6, HITS, f"{seed}/six", BOTH, "ipv6")

        # the same IPv4 destinations sent as IPv6 keys, which the IPv6 table must answer
        keys += mapped_form(hit_keys(table4, HITS // 2, f"{seed}/hit4m", BOTH, "ipv4"))
        keys += mapped_form(miss_keys(table4, HITS // 2, f"{seed}/miss4m", BOTH, "ipv4"))
        directed = Key(dst_addr=DOCUMENTATION, ipv4=1, profile=BOTH, tag=0x0192)
        keys += [directed, directed.replace(ipv4=0, dst_addr=MAPPED | TEN | 0x010203, tag=0x0A01)]

        keys += rulegen.route_keys(table4, OTHER_KEYS, f"{seed}/v6only4", IPV6_ONLY, "ipv4")
        keys += rulegen.route_keys(table6, OTHER_KEYS, f"{seed}/v6only6", IPV6_ONLY, "ipv6")
        keys += rulegen.route_keys(table4, OTHER_KEYS // 2, f"{seed}/none4", UNROUTED, "ipv4")
        keys += rulegen.route_keys(table6, OTHER_KEYS // 2, f"{seed}/none6", UNROUTED, "ipv6")

        for profile in (BOTH, IPV6_ONLY):
            keys += rulegen.hit_keys(acl[profile], ACL_KEYS, f"{seed}/acl{profile}", profile)
        keys += rulegen.key_mix(
            acl[UNROUTED], unrouted.trees, 2 * ACL_KEYS, f"{seed}/acl", UNROUTED
        )
        for index, key in enumerate(rulegen.random_keys(BAD_KEYS, f"{seed}/bad")):
            keys.append(key.replace(profile=profiles + index % (64 - profiles)))
        return keys
