import time

import pyuvm
from skmodel import lpm, regs, rulegen
from skmodel.builder import build_profile, build_tree, is_wide
from skmodel.fields import TARGET_ACTION, Descriptor, SpillEntry
from skmodel.geometry import TREE_TARGETS, Bounds, even_bounds

from env import coverage
from env.axi_agents import SLVERR
from env.base_test import SkBaseTest, full_rate_faults, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control

# Leaf rows of each region of the last pipeline, the other memories in proportion.
# The pipeline's 2,048 slots hold three tables, the update of the IPv4 table and a
# rule tree at once, so every table is sized to its region with its copies laid out.
ROUTE_REGION_ROWS = (72, 40, 76, 28, 40)
ACTION_PARTS = 8

# table: family, prefixes, default route, region of the last pipeline, first route ID
TABLES = {
    0: ("ipv4", 420, False, 0, 0),
    1: ("ipv6", 250, False, 1, 500),
    2: ("ipv6", 150, True, 4, 800),
}
UPDATE_TABLE = 0
UPDATE = ("ipv4", 400, True, 2, 1000)
ACL_REGION = 3
UNARMED_TABLE = 3

# profile 2 does not route and keeps a tree in each pipeline, profile 3 has routes only
SELECTS = {0: (0, 1), 1: (0, None), 3: (None, 2)}
# table whose prefixes give the keys of a family that a profile has no table for
KEY_SOURCES = {"ipv4": 0, "ipv6": 1}
ACL_SETS = {0: "acl-small-5", 1: "acl6-small-3", 2: "acl-400-2"}
NEXT_HOPS = {0: 0xD000, 1: 0xD001, 2: 0xD002, 3: 0xD003}
FAIL_NEXT_HOP = 0xFA11
SPILL_LIMIT = 4

# keys of the first phase by profile: ACL keys, keys of each family
ACL_KEYS = {0: 150, 1: 100, 2: 150}
ROUTE_KEYS = {0: (600, 500), 1: (400, 150), 2: (60, 60), 3: (150, 450)}
BAD_KEYS = 50
POOL_KEYS = 400
ROUTE_HITS = 2000
BOUNDARY_KEYS = 1000
AFTER_COMMIT = 400
# a key within this many cycles of the route commit point counts as beside it
COMMIT_WINDOW = 8


def region_bounds(geometry, region):
    """Bounds of one region of the last pipeline, sized by ROUTE_REGION_ROWS."""
    total = sum(ROUTE_REGION_ROWS)
    first = sum(ROUTE_REGION_ROWS[:region])
    last = first + ROUTE_REGION_ROWS[region]
    ranges = {}
    for target in TREE_TARGETS:
        depth = geometry.depth(target)
        ranges[target] = (depth * first // total, depth * last // total - 1)
    pipeline = geometry.trees - 1
    ranges[TARGET_ACTION] = even_bounds(geometry, pipeline, region, ACTION_PARTS).range(TARGET_ACTION)
    return Bounds(ranges)


class HopCheck:
    """Checks the route result of every key against a plain longest-prefix
    search of the table current at its acceptance, from the test's own record
    of selects, next hops and route commits."""

    def __init__(self, scoreboard, profiles):
        self.profiles = profiles
        self.tables = {}
        self.checked = 0
        self.hits = 0
        self.failures = 0
        self.errors = []
        scoreboard.listeners.append(self.add)

    def table(self, table, cycle, pairs, family):
        self.tables.setdefault(table, []).append((cycle, lpm.LongestPrefix(lpm.from_routes(pairs, family))))

    def search(self, table, cycle):
        found = None
        for start, search in self.tables[table]:
            if start <= cycle:
                found = search
        assert found is not None, f"no version of table {table} at cycle {cycle}"
        return found

    def add(self, accept, beat, expected, actual):
        key = accept.key
        if key.profile >= self.profiles:
            wanted = (0, FAIL_NEXT_HOP)
        else:
            table = SELECTS.get(key.profile, (None, None))[0 if key.ipv4 else 1]
            hop = None
            if table is not None:
                hop = self.search(table, accept.cycle).lookup(*lpm.key_address(key))
            wanted = (0, NEXT_HOPS[key.profile]) if hop is None else (1, hop)
        found = (actual["route_hit"], actual["next_hop"])
        self.checked += 1
        self.hits += wanted[0]
        if found == wanted:
            return
        self.failures += 1
        if len(self.errors) < 20:
            self.errors.append(
                f"key accepted in cycle {accept.cycle}, profile {key.profile}, ipv4 {key.ipv4}, "
                f"destination {key.dst_addr:#x}: route_hit and next_hop {found}, "
                f"longest prefix gives {wanted}"
            )


@pyuvm.test()
class RouteLookup(SkBaseTest):
    """Forwarding tables of both families beside ACL trees, mixed keys at full load,
    a hitless table update under traffic, every next hop checked against a plain
    longest-prefix search."""

    async def body(self):
        started = time.monotonic()
        self.armed = set()
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        profiles = self.parameters["PROFILES"]
        last = geometry.trees - 1
        assert last == 1, "the test is laid out for two tree pipelines"
        config1 = await control.read(regs.CONFIG1)
        assert config1 == geometry.config1(), f"CONFIG1 {config1:#x}, expected {geometry.config1():#x}"
        hops = HopCheck(self.env.scoreboard, profiles)

        # regions: one per ACL profile in pipeline 0, tables and a tree in the last pipeline
        for profile in ACL_SETS:
            await control.set_bounds(0, profile, even_bounds(geometry, 0, profile, ACTION_PARTS // 2))
        for region in range(len(ROUTE_REGION_ROWS)):
            await control.set_bounds(last, region, region_bounds(geometry, region))

        # route tables
        tables = {}
        for table, (family, count, default, region, first_id) in TABLES.items():
            pairs = rulegen.route_set(
                self.seed + table, family, count, default_route=default, host_routes=True,
                id_space=geometry.rules, first_id=first_id,
            )
            image = await control.load_route_table(pairs, region, region_bounds(geometry, region))
            await control.arm_route(table, image.descriptor)
            record = await control.commit_route_ok(table)
            hops.table(table, record.b_cycle, pairs, family)
            tables[table] = pairs
        await self.refusals(control)

        # ACL trees and spill entries, then selects, default next hops and commits
        await control.fail_next_hop(FAIL_NEXT_HOP)
        entry = 0
        acl = {}
        for profile, name in ACL_SETS.items():
            acl[profile] = rulegen.generate(name, id_space=geometry.rules)
            trees, spill = self.acl_images(profile, acl[profile], geometry)
            for pipeline, image in trees.items():
                await control.write_image(image)
                await control.arm(profile, pipeline, image.descriptor)
            for rule, action in spill:
                await control.load_spill(entry, profile, SpillEntry(rule, action))
                entry += 1
            acl[profile] = (acl[profile], list(trees.values()))
        for profile in range(profiles):
            tables_of = SELECTS.get(profile, (None, None))
            await control.route_select(profile, *tables_of)
            await control.default_next_hop(profile, NEXT_HOPS[profile])
        await self.route_conflict(control)
        for profile in range(profiles):
            mask = sum(1 << pipeline for pipeline in range(geometry.trees) if (profile, pipeline) in self.armed)
            await control.commit_ok(profile, mask, spill=True)

        # phase one: every profile and both families at full load
        keys = self.first_keys(acl, tables, profiles)
        first = len(self.env.keys.monitor.cycles)
        await self.send_keys([(key, key.to_int()) for key in keys])
        cycles = self.env.keys.monitor.cycles[first:]
        faults = full_rate_faults(cycles, cycles[0], cycles[-1])
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"

        # phase two: a hitless update of the shared IPv4 table under traffic
        family, count, default, region, first_id = UPDATE
        update = rulegen.route_set(
            self.seed + 10, family, count, default_route=default, host_routes=True,
            id_space=geometry.rules, first_id=first_id,
        )
        pool = [key for key in keys if key.profile in (0, 1) or self.rng.random() < 0.2]
        for profile in (0, 1):
            pool += rulegen.route_keys(update, POOL_KEYS, f"{self.seed}/update{profile}", profile, family)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, 100)
        start = cycle_now()
        image = await control.load_route_table(update, region, region_bounds(geometry, region))
        await control.arm_route(UPDATE_TABLE, image.descriptor)
        record = await control.commit_route_ok(UPDATE_TABLE)
        point = record.b_cycle
        hops.table(UPDATE_TABLE, point, update, family)
        await wait_cycles(self.dut, AFTER_COMMIT)
        end = cycle_now()
        await traffic.stop()
        await self.drain()

        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        beside = [
            accept for accept in self.env.scoreboard.accepted
            if abs(accept.cycle - point) <= COMMIT_WINDOW and accept.key.profile in (0, 1)
        ]
        offsets = {accept.cycle - point for accept in beside} & {-2, -1, 0, 1}
        assert len(offsets) >= 3, f"keys of the selecting profiles only at {sorted(offsets)} around T"
        assert switching_keys(self.reference, beside, point, COMMIT_WINDOW), (
            "no key beside the route commit changed its route result"
        )
        state, pending = await control.region_state(last, TABLES[UPDATE_TABLE][3])
        assert (state, pending) == (0, 0), f"retired table region reads state {state}, {pending} rows"

        await self.check_counters(control)
        assert not hops.failures, (
            f"{hops.failures} next hops differ from the longest-prefix search, first: {hops.errors[0]}"
        )
        assert hops.checked == self.env.scoreboard.checked, "a result missed the longest-prefix check"
        boundary = self.boundary_keys(tables, update)
        self.logger.info(
            f"{hops.checked} route results checked against the longest-prefix search, {hops.hits} "
            f"route hits, {boundary} keys on a prefix boundary, route commit at cycle {point}, "
            f"{time.monotonic() - started:.0f} s"
        )
        assert boundary >= BOUNDARY_KEYS, f"only {boundary} keys on a prefix boundary"
        assert hops.hits >= ROUTE_HITS, f"only {hops.hits} route hits"

        since = self.coverage_start
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], since)
        coverage.require_bins("sk.key.window", [7], since)
        coverage.require_bins("sk.result.kind", ["hit", "spill_hit", "miss", "err_bad_key"], since)
        coverage.require_bins("sk.route.result", coverage.ROUTE_RESULTS, since)
        coverage.require_bins("sk.route.walk", ["cuts_only", "splits"], since)
        coverage.require_bins("sk.route.commit", ["okay", "bad_table", "not_armed"], since)
        coverage.require_bins("sk.commit.route_conflict", ["refused"], since)

    def acl_images(self, profile, pairs, geometry):
        """Trees by pipeline and spill entries of one profile. A profile that routes
        keeps one tree in pipeline 0 and puts its widest rules in the spill bank."""
        if profile in SELECTS:
            spill = [pair for pair in pairs if is_wide(pair[0])]
            bounds = even_bounds(geometry, 0, profile, ACTION_PARTS // 2)
            tree = build_tree(
                [pair for pair in pairs if pair not in spill], geometry.leaf_size, geometry, bounds,
                region=profile, pipeline=0,
            )
            trees = {0: tree}
            spill += tree.unplaced
        else:
            bounds = [even_bounds(geometry, 0, profile, ACTION_PARTS // 2), region_bounds(geometry, ACL_REGION)]
            built = build_profile(pairs, geometry, bounds, [profile, ACL_REGION])
            trees = dict(enumerate(built.trees))
            spill = built.spill
        assert len(spill) <= SPILL_LIMIT, f"profile {profile} leaves {len(spill)} rules for the spill bank"
        self.armed |= {(profile, pipeline) for pipeline in trees}
        return trees, spill

    async def refusals(self, control):
        """Route writes and commits that the block must refuse."""
        tables = self.parameters["ROUTE_TABLES"]
        code = await control.commit_route(tables)
        assert code == regs.COMMIT_BAD_TABLE, f"route commit of table {tables} left code {code}"
        code = await control.commit_route(UNARMED_TABLE)
        assert code == regs.COMMIT_NOT_ARMED, f"route commit of an unarmed table left code {code}"
        await control.arm_route(tables, Descriptor(), expect=SLVERR)
        await control.route_select(0, ipv4_table=tables, expect=SLVERR)
        await control.route_select(self.parameters["PROFILES"], expect=SLVERR)
        await control.default_next_hop(self.parameters["PROFILES"], 1, expect=SLVERR)

    async def route_conflict(self, control):
        """A profile with a tree in the last pipeline cannot take a route select."""
        await control.route_select(2, ipv4_table=0)
        record = await control.commit(2, 0b11, spill=True)
        code = await control.commit_status_code(record)
        assert code == regs.COMMIT_ROUTE_CONFLICT, f"commit with a route select and a last tree left {code}"
        await control.route_select(2)

    def first_keys(self, acl, tables, profiles):
        seed = self.seed
        keys = []
        for profile, count in ACL_KEYS.items():
            pairs, images = acl[profile]
            keys += rulegen.key_mix(pairs, images, count, f"{seed}/acl{profile}", profile)
        for profile, counts in ROUTE_KEYS.items():
            selected = SELECTS.get(profile, (None, None))
            for family, table, count in zip(("ipv4", "ipv6"), selected, counts):
                source = tables[KEY_SOURCES[family] if table is None else table]
                keys += rulegen.route_keys(source, count, f"{seed}/route{profile}", profile, family)
        for key in rulegen.random_keys(BAD_KEYS, f"{seed}/bad"):
            keys.append(key.replace(profile=self.rng.randrange(profiles, 64)))
        self.rng.shuffle(keys)
        return keys

    def boundary_keys(self, tables, update):
        """Keys whose destination is the first or last address of a prefix of its
        family, or one outside either end."""
        points = {"ipv4": set(), "ipv6": set()}
        sets = [(TABLES[table][0], pairs) for table, pairs in tables.items()] + [(UPDATE[0], update)]
        for family, pairs in sets:
            width = 32 if family == "ipv4" else 128
            for prefix, length, _, _ in lpm.from_routes(pairs, family):
                high = prefix | ((1 << (width - length)) - 1)
                points[family].update((prefix, high, prefix - 1, high + 1))
        return sum(
            1
            for accept in self.env.scoreboard.accepted
            if lpm.key_address(accept.key)[1] in points[lpm.key_address(accept.key)[0]]
        )

    async def check_counters(self, control):
        kinds = self.env.scoreboard.kinds
        wanted = {
            regs.COUNT_KEYS: self.env.scoreboard.checked,
            regs.COUNT_RESULTS: kinds["results"],
            regs.COUNT_HITS: kinds["hit"],
            regs.COUNT_SPILL_HITS: kinds["spill_hit"],
            regs.COUNT_MISSES: kinds["miss"],
            regs.COUNT_BAD_KEYS: kinds["bad_key"],
            regs.COUNT_ROUTE_HITS: kinds["route_hit"],
            regs.COUNT_ROUTE_MISSES: kinds["route_miss"],
            regs.COUNT_GREEN: kinds["green"],
            regs.COUNT_YELLOW: kinds["yellow"],
            regs.COUNT_RED: kinds["red"],
        }
        for index, value in wanted.items():
            actual = await control.counter(index)
            assert actual == value, f"COUNTER[{index}] is {actual}, expected {value}"
