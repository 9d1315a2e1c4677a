import pyuvm
from skmodel import regs, rulegen
from skmodel.refmodel import LATENCY
from route_update_helpers import (
    RouteLog,
    Schedule,
    Sideband,
    entry_winner,
    offsets_seen,
    select_word,
    switching,
)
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

PROFILE = 0
SHARING_PROFILE = 2
SLOTS = 4
ROUTES = 220
ROUNDS = 24
OFFSETS = (-2, -1, 0, 1)
ORDERS = ("profile_first", "route_first")
# IPv4 table 0 alternates between regions 0 and 1, the IPv6 table 1 stays in region 2
IPV6_REGION = 2


@pyuvm.test()
class RouteCommitOrder(SkBaseTest):
    """A profile commit and a route commit of a table that the profile selects,
    written back to back in either order: each takes effect at its own commit
    point, with keys of the profile accepted around both. The route descriptor
    written right behind them arms the next update only."""

    async def body(self):
        self.control = control = Control(self.env)
        self.log = RouteLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]
        last = self.parameters["TREES"] - 1

        bounds = [control.region_bounds(last, region, SLOTS) for region in range(3)]
        for region in range(3):
            await control.set_bounds(last, region, bounds[region])
        versions = [
            rulegen.route_set(
                f"{self.seed}/v4/{index}", "ipv4", ROUTES, default_route=index == 1,
                host_routes=True, id_space=rules, first_id=index * ROUTES,
            )
            for index in range(2)
        ]
        ipv6 = rulegen.route_set(
            f"{self.seed}/v6", "ipv6", ROUTES, default_route=False, host_routes=True,
            id_space=rules, first_id=2 * ROUTES,
        )
        images = [
            await control.load_route_table(versions[region], region, bounds[region])
            for region in range(2)
        ]
        ipv6_image = await control.load_route_table(ipv6, IPV6_REGION, bounds[IPV6_REGION])
        await control.arm_route(0, images[0].descriptor)
        table0 = Schedule(0, [])
        record = await control.commit_route_ok(0)
        table0.add(record.b_cycle, versions[0])
        await control.arm_route(1, ipv6_image.descriptor)
        await control.commit_route_ok(1)
        self.tables = {0: table0, 1: Schedule(0, ipv6)}

        await control.route_select(SHARING_PROFILE, 0, None)
        await control.commit_ok(SHARING_PROFILE, 0, spill=True)
        defaults = Schedule(0, 0)
        selects = Schedule(0, (None, None))
        await control.route_select(PROFILE, 0, 1)
        await control.default_next_hop(PROFILE, 0x300)
        record = await control.commit_ok(PROFILE, 0, spill=True)
        defaults.add(record.b_cycle, 0x300)
        selects.add(record.b_cycle, (0, 1))

        # mostly keys of the profile, so that every cycle around a commit point holds one
        keys = []
        for profile, share in ((PROFILE, 4), (SHARING_PROFILE, 1)):
            for index, entries in enumerate(versions):
                keys += rulegen.route_keys(
                    entries, 100 * share, f"{self.seed}/{profile}/{index}", profile, "ipv4"
                )
            keys += rulegen.route_keys(
                ipv6, 75 * share, f"{self.seed}/{profile}/v6", profile, "ipv6"
            )
            keys += rulegen.random_keys(50 * share, f"{self.seed}/{profile}/random", profile)
        traffic = self.start_traffic(Pool(self.rng, keys).draw, chunk=8)
        await wait_cycles(self.dut, 60)

        points = {order: {"profile": [], "route": []} for order in ORDERS}
        gaps = []
        active = 0
        await control.arm_route(0, images[1].descriptor)
        for index in range(ROUNDS):
            order = ORDERS[index % 2]
            target = active ^ 1
            hop = 0x301 + index
            select = (0, 1) if index % 4 < 2 else (0, None)
            profile_commit = (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0, 1))
            route_commit = (regs.COMMIT, regs.COMMIT_ROUTE_WORD(0))
            commits = [profile_commit, route_commit]
            if order == "route_first":
                commits.reverse()
            # the table is armed for the next round right behind the commits
            low, high = images[active].descriptor.data_words()
            writes = [
                (regs.DEFAULT_NEXT_HOP(PROFILE), hop),
                (regs.ROUTE_SELECT(PROFILE), select_word(*select)),
                *commits,
                (regs.DESC_DATA0, low),
                (regs.DESC_DATA1, high),
                (regs.DESC_WRITE, regs.DESC_WRITE_ROUTE_WORD(0)),
            ]
            await wait_cycles(self.dut, self.rng.randrange(8))
            records = await control.burst_writes(writes)
            assert all(
                record.resp == OKAY for record in records
            ), f"round {index}: responses {[record.resp for record in records]}"
            first, second = records[2], records[3]
            check_commit_ack(first)
            check_commit_ack(second)
            check_after_commit(first, records[3:])
            check_after_commit(second, records[4:])
            gaps.append(second.b_cycle - first.b_cycle)
            profile_record, route_record = (
                (first, second) if order == "profile_first" else (second, first)
            )
            defaults.add(profile_record.b_cycle, hop)
            selects.add(profile_record.b_cycle, select)
            table0.add(route_record.b_cycle, versions[target])
            points[order]["profile"].append(profile_record.b_cycle)
            points[order]["route"].append(route_record.b_cycle)
            active = target
            # the region retired here is named by the next round
            await wait_cycles(self.dut, LATENCY + 8 + self.rng.randrange(16))

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        self.logger.info(f"commit points of a pair apart by {sorted(set(gaps))} cycles")
        assert min(gaps) >= COMMIT_GAP

        self.check_sideband(PROFILE, defaults, selects)
        self.check_sideband(SHARING_PROFILE, Schedule(0, 0), Schedule(0, (0, None)))
        self.check_offsets(points)
        self.check_between(points)
        coverage.require_bins("sk.commit.key_offset", list(OFFSETS), self.coverage_start)

    def check_sideband(self, profile, defaults, selects):
        """Every route result of the profile by plain search over the table
        version and the profile version of its acceptance cycle."""
        checked = 0
        for cycle, key, _, tuser in self.log.between(profile=profile):
            select = selects.at(cycle)
            table = select[0] if key.ipv4 else select[1]
            best = None if table is None else entry_winner(self.tables[table].at(cycle), key)
            if best is None:
                wanted = Sideband(defaults.at(cycle), 0, 0, 0)
            else:
                wanted = Sideband(best[1], best[0].rule_id, 1, 0)
            actual = Sideband.from_int(tuser)
            assert actual == wanted, (
                f"profile {profile} key accepted in cycle {cycle}: {actual}, expected {wanted}"
            )
            checked += 1
        assert checked, f"no result of profile {profile} was checked"

    def check_offsets(self, points):
        reference = self.reference
        entries = self.log.between(profile=PROFILE)
        for order in ORDERS:
            for kind, found in points[order].items():
                seen = offsets_seen(
                    entries,
                    found,
                    OFFSETS,
                    lambda entry, point: switching(reference, entry[1], point),
                )
                counts = {offset: len(cycles) for offset, cycles in seen.items()}
                self.logger.info(f"{order}, {kind} commit: points with a changing key {counts}")
                for offset, cycles in seen.items():
                    assert cycles, (
                        f"{order}: no key of the profile whose route result changes at offset "
                        f"{offset} of the {kind} commit"
                    )
                    coverage.sample_commit_key_offset(offset)

    def check_between(self, points):
        """Keys accepted between the two commit points see the first commit only."""
        model = self.reference.model
        for order in ORDERS:
            pairs = zip(points[order]["profile"], points[order]["route"])
            between = 0
            for profile_point, route_point in pairs:
                first, second = sorted((profile_point, route_point))
                for cycle, key, _, _ in self.log.between(first, second, PROFILE):
                    middle = model.expected_tuser(key, cycle)
                    if middle not in (
                        model.expected_tuser(key, first - 1),
                        model.expected_tuser(key, second),
                    ):
                        between += 1
            self.logger.info(f"{order}: {between} keys between the commit points saw one of them")
            assert between, f"{order}: no key between the two commit points told them apart"
