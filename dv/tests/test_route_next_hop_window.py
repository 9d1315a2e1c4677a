import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import NEXT_HOP_MAX
from skmodel.refmodel import LATENCY
from route_update_helpers import RouteLog, Schedule, Sideband, offsets_seen, select_word, switching
from update_helpers import (
    COMMIT_GAP,
    Pool,
    check_after_commit,
    check_commit_ack,
    check_every_latency,
)

from env import coverage
from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 1
OTHER_PROFILE = 2
IPV4_TABLE = 0
IPV6_TABLE = 1
ROUTES = 250
ACL_SET = "acl-small-171"
# (IPv4 table, IPv6 table) of the route selects that the commits go through
SELECTS = (
    (IPV4_TABLE, IPV6_TABLE),
    (IPV4_TABLE, None),
    (None, IPV6_TABLE),
    (IPV6_TABLE, IPV4_TABLE),
    (None, None),
)
COMMITS = 20
PAIRS = 6
FAIL_ROUNDS = 8
FAIL_WRITES = 5
OFFSETS = (-2, -1, 0, 1)
FAIL_OFFSETS = (-1, 0, 1)


@pyuvm.test()
class RouteNextHopWindow(SkBaseTest):
    """Default next hops and route selects go live at the commit point of their
    profile, also for two commits of one profile as close as the control port
    allows, and FAIL_NEXT_HOP at the B of its write, also for writes in
    consecutive cycles."""

    async def body(self):
        self.control = control = Control(self.env)
        self.log = RouteLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]
        last = self.parameters["TREES"] - 1
        assert last > 0, "the rule tree of the profile needs a pipeline of its own"

        # a rule tree in pipeline 0, an IPv4 table without and an IPv6 table with a default route
        acl_bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, acl_bounds)
        acl = rulegen.generate(ACL_SET, id_space=rules // 2, catch_all=False)
        acl_image = await control.load_tree(acl, 0, 0, acl_bounds)
        route_bounds = [control.region_bounds(last, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(last, region, route_bounds[region])
        self.ipv4 = rulegen.route_set(
            f"{self.seed}/v4", "ipv4", ROUTES, default_route=False, host_routes=True,
            id_space=rules, first_id=rules // 2,
        )
        self.ipv6 = rulegen.route_set(
            f"{self.seed}/v6", "ipv6", ROUTES, default_route=True, host_routes=True,
            id_space=rules, first_id=rules // 2 + ROUTES,
        )
        for table, entries, region in ((IPV4_TABLE, self.ipv4, 0), (IPV6_TABLE, self.ipv6, 1)):
            image = await control.load_route_table(entries, region, route_bounds[region])
            await control.arm_route(table, image.descriptor)
            await control.commit_route_ok(table)
        await control.arm(PROFILE, 0, acl_image.descriptor)
        await control.route_select(OTHER_PROFILE, IPV4_TABLE, None)
        await control.commit_ok(OTHER_PROFILE, 0, spill=True)
        self.defaults = Schedule(0, 0)
        self.selects = Schedule(0, (None, None))
        await control.commit_ok(PROFILE, 0b1)

        keys = self.route_keys(PROFILE) + self.route_keys(OTHER_PROFILE)[:200]
        keys += rulegen.hit_keys(acl, 150, f"{self.seed}/acl", PROFILE)
        self.pool = Pool(self.rng, keys)
        traffic = self.start_traffic(self.pool.draw, chunk=8)
        await wait_cycles(self.dut, 60)

        self.points = []
        await self.single_commits()
        pair_points = await self.commit_pairs()
        fail_writes = await self.fail_next_hops()

        await wait_cycles(self.dut, LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        self.check_defaults()
        self.check_window(self.points, "commit")
        self.check_pairs(pair_points)
        self.check_fail_next_hops(fail_writes)
        coverage.require_bins("sk.commit.key_offset", list(OFFSETS), self.coverage_start)

    def route_keys(self, profile):
        seed = f"{self.seed}/{profile}"
        keys = rulegen.route_keys(self.ipv4, 250, f"{seed}/v4", profile, "ipv4")
        keys += rulegen.route_keys(self.ipv6, 250, f"{seed}/v6", profile, "ipv6")
        keys += rulegen.random_keys(150, f"{seed}/random", profile)
        return keys

    async def stage(self, index):
        hop = 0x100 + index
        select = SELECTS[index % len(SELECTS)]
        await self.control.default_next_hop(PROFILE, hop)
        await self.control.route_select(PROFILE, *select)
        return hop, select

    async def single_commits(self):
        control = self.control
        for index in range(COMMITS):
            hop, select = await self.stage(index)

            # the staged values wait for their own profile
            if index % 4 == 1:
                await control.default_next_hop(OTHER_PROFILE, 0x2000 + index)
                await wait_cycles(self.dut, self.rng.randrange(10, 30))
                await control.commit_ok(OTHER_PROFILE, 0, spill=True)

            await wait_cycles(self.dut, self.rng.randrange(8))
            record = await control.commit_ok(PROFILE, 0, spill=True)
            check_commit_ack(record)
            self.defaults.add(record.b_cycle, hop)
            self.selects.add(record.b_cycle, select)
            self.points.append(record.b_cycle)
            self.logger.info(
                f"commit {index} at cycle {record.b_cycle}: select {select}, next hop {hop:#x}"
            )
            await wait_cycles(self.dut, self.rng.randrange(30, 70))

    async def commit_pairs(self):
        """Two commits of the profile with the staging of the second between them,
        all written back to back."""
        control = self.control
        pairs = []
        for round_index in range(PAIRS):
            writes = []
            staged = []
            for part in range(2):
                index = COMMITS + 2 * round_index + part
                hop = 0x100 + index
                select = SELECTS[(round_index + 2 * part) % len(SELECTS)]
                writes += [
                    (regs.DEFAULT_NEXT_HOP(PROFILE), hop),
                    (regs.ROUTE_SELECT(PROFILE), select_word(*select)),
                    (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0, 1)),
                ]
                staged.append((hop, select))
            records = await control.burst_writes(writes)
            assert all(
                record.resp == OKAY for record in records
            ), f"pair {round_index}: responses {[record.resp for record in records]}"
            first, second = records[2], records[5]
            for record in (first, second):
                check_commit_ack(record)
            check_after_commit(first, records[3:])
            assert second.b_cycle - first.b_cycle >= COMMIT_GAP
            for record, (hop, select) in zip((first, second), staged):
                self.defaults.add(record.b_cycle, hop)
                self.selects.add(record.b_cycle, select)
                self.points.append(record.b_cycle)
            pairs.append((first.b_cycle, second.b_cycle))
            apart = second.b_cycle - first.b_cycle
            self.logger.info(f"pair {round_index}: commit points {apart} cycles apart")
            await wait_cycles(self.dut, self.rng.randrange(40, 80))
        return pairs

    async def fail_next_hops(self):
        """FAIL_NEXT_HOP and FAIL_ACTION written back to back with bad keys flowing."""
        control = self.control
        profiles = self.parameters["PROFILES"]
        bad = []
        for profile in (profiles, profiles + 1, 63):
            bad += rulegen.random_keys(100, f"{self.seed}/bad/{profile}", profile)
        self.pool.keys = bad + self.pool.keys[: len(bad)]
        await wait_cycles(self.dut, LATENCY)
        self.fails = Schedule(0, 0)
        records = []
        for round_index in range(FAIL_ROUNDS):
            writes = []
            for index in range(FAIL_WRITES):
                hop = 0xF000 | round_index << 4 | index
                writes.append((regs.FAIL_NEXT_HOP, hop))
                if index == 2:
                    writes.append((regs.FAIL_ACTION, 0x3 | (round_index & 0x3F) << 2))
            burst = await control.burst_writes(writes)
            assert all(record.resp == OKAY for record in burst), "FAIL_NEXT_HOP write refused"
            for record in burst:
                if record.address == regs.FAIL_NEXT_HOP:
                    self.fails.add(record.b_cycle, record.data & NEXT_HOP_MAX)
                    records.append(record)
            await wait_cycles(self.dut, self.rng.randrange(20, 50))
        steps = [
            later.aw_cycle - earlier.aw_cycle
            for earlier, later in zip(records, records[1:])
            if later.aw_cycle - earlier.aw_cycle < 4
        ]
        assert 1 in steps, f"no two FAIL_NEXT_HOP writes taken in consecutive cycles: {steps}"
        return records

    def check_defaults(self):
        """Keys of the profile without a route hit carry the default of the last
        commit point at or before their acceptance, and their family's select
        decides whether a route can hit at all."""
        checked = 0
        for cycle, key, _, tuser in self.log.between(profile=PROFILE):
            side = Sideband.from_int(tuser)
            select = self.selects.at(cycle)
            table = select[0] if key.ipv4 else select[1]
            if table is None:
                assert not side.route_hit, (
                    f"key accepted in cycle {cycle} hit a route with no table for its family"
                )
            if not side.route_hit:
                wanted = self.defaults.at(cycle)
                assert (side.next_hop, side.route_id) == (wanted, 0), (
                    f"route miss accepted in cycle {cycle}: next hop {side.next_hop:#x} route ID "
                    f"{side.route_id}, expected the default {wanted:#x}"
                )
                checked += 1
        assert checked, "no route miss was checked"

    def check_window(self, points, name):
        """Keys whose route result changes across a commit point, at every offset."""
        reference = self.reference
        entries = self.log.between(profile=PROFILE)
        seen = offsets_seen(
            entries, points, OFFSETS, lambda entry, point: switching(reference, entry[1], point)
        )
        counts = {offset: len(found) for offset, found in seen.items()}
        self.logger.info(f"{name} points with a changing key by offset: {counts}")
        for offset, found in seen.items():
            assert found, f"no key whose route result changes at offset {offset} of a {name} point"
            coverage.sample_commit_key_offset(offset)

    def check_pairs(self, pairs):
        """Keys accepted between two close commits see the first one only."""
        model = self.reference.model
        between = 0
        for first, second in pairs:
            for cycle, key, _, _ in self.log.between(first, second, PROFILE):
                middle = model.expected_tuser(key, cycle)
                outside = (model.expected_tuser(key, first - 1), model.expected_tuser(key, second))
                if middle not in outside:
                    between += 1
        self.logger.info(f"{between} keys between close commits saw the first one alone")
        assert between, "no key between two close commits told the three versions apart"

    def check_fail_next_hops(self, records):
        """Bad keys carry the fail next hop of the last B at or before their acceptance."""
        checked = 0
        for cycle, key, _, tuser in self.log.between():
            if key.profile < self.parameters["PROFILES"]:
                continue
            wanted = self.fails.at(cycle)
            assert tuser == wanted, (
                f"bad key accepted in cycle {cycle}: sideband {tuser:#x}, expected next hop "
                f"{wanted:#x} and nothing else"
            )
            checked += 1
        assert checked, "no bad key was checked"

        entries = self.log.between(records[0].b_cycle - 2)
        points = [record.b_cycle for record in records]
        seen = offsets_seen(
            entries,
            points,
            FAIL_OFFSETS,
            lambda entry, point: entry[1].profile >= self.parameters["PROFILES"]
            and self.fails.at(point - 1) != self.fails.at(point),
        )
        counts = {offset: len(found) for offset, found in seen.items()}
        self.logger.info(f"FAIL_NEXT_HOP writes with a bad key by offset: {counts}")
        for offset, found in seen.items():
            assert found, f"no bad key at offset {offset} of a FAIL_NEXT_HOP write"
